// =============================================================================
// cpd_cover.sv : test plan cover points of the top level
// =============================================================================

module cpd_cover
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
();

  // ---------------------------------------------------------------------------
  // Probes
  // ---------------------------------------------------------------------------
  logic                            clk;
  logic                            rst_n;
  logic                            srst;
  logic         [    FE_LANES-1:0] fe_valid;
  logic                            tvalid;
  logic                            tready;
  logic                            tlast;
  logic                            tuser;
  logic         [ AXIS_DATA_W-1:0] tdata;
  logic                            res_fire;
  dec_result_t                     res;
  logic                            hdr_done;
  logic                            hdr_ok;
  logic                            hdr_corrected;
  mode_t                           hdr_mode;
  logic                            burst_done;
  logic                            drop;
  logic         [  CW_COUNT_W-1:0] drop_cw_num;
  hb_state_e    [HALF_BUFFERS-1:0] hb_state;
  burst_state_e                    burst_state;
  logic                            abandon;
  logic                            ends_early;
  logic         [             3:0] seq_state;
  logic                            seq_fin_pend;
  logic                            seq_res_valid;
  logic         [             3:0] nco_done;
  logic                            lock;

  assign clk           = cpd_tb_top.clk;
  assign rst_n         = cpd_tb_top.rst_n;
  assign srst          = cpd_tb_top.u_dut.srst;
  assign fe_valid      = cpd_tb_top.fe_valid;
  assign tvalid        = cpd_tb_top.tvalid;
  assign tready        = cpd_tb_top.tready;
  assign tlast         = cpd_tb_top.tlast;
  assign tuser         = cpd_tb_top.tuser;
  assign tdata         = cpd_tb_top.tdata;
  assign res_fire      = cpd_tb_top.u_dut.res_valid && cpd_tb_top.u_dut.res_ready;
  assign res           = cpd_tb_top.u_dut.res;
  assign hdr_done      = cpd_tb_top.u_dut.hdr_done;
  assign hdr_ok        = cpd_tb_top.u_dut.hdr_ok;
  assign hdr_corrected = cpd_tb_top.u_dut.hdr_corrected;
  assign hdr_mode      = cpd_tb_top.u_dut.hdr_mode;
  assign burst_done    = cpd_tb_top.u_dut.burst_done;
  assign drop          = cpd_tb_top.u_dut.drop;
  assign drop_cw_num   = cpd_tb_top.u_dut.drop_cw_num;
  assign hb_state      = cpd_tb_top.u_dut.hb_state;
  assign burst_state   = cpd_tb_top.u_dut.u_ctl.u_burst.state_r;
  assign abandon       = cpd_tb_top.u_dut.u_ctl.u_burst.abandon;
  assign ends_early    = cpd_tb_top.u_dut.u_ctl.u_burst.ends_early;
  assign seq_state     = cpd_tb_top.u_dut.u_seq.state_r;
  assign seq_fin_pend  = cpd_tb_top.u_dut.u_seq.fin_pend_r;
  assign seq_res_valid = cpd_tb_top.u_dut.u_seq.o_res_valid;
  assign nco_done      = cpd_tb_top.u_dut.nco_done;
  assign lock          = cpd_tb_top.u_dut.lock;

  // ---------------------------------------------------------------------------
  // Power-up state
  // ---------------------------------------------------------------------------
  cpd_assert_holdoff u_holdoff (.i_clk(clk));

  // ---------------------------------------------------------------------------
  // Output beat log
  // ---------------------------------------------------------------------------
  // +beats_log=<file> writes every accepted output beat, for the comparison of
  // runs from two initial-state seeds.
  int beats_fd = 0;

  initial begin
    string path;
    if ($value$plusargs("beats_log=%s", path)) beats_fd = $fopen(path, "w");
  end

  always @(posedge clk) begin
    if (beats_fd != 0 && rst_n && tvalid && tready)
      $fwrite(beats_fd, "%b %b %h\n", tlast, tuser, tdata);
  end

  final if (beats_fd != 0) $fclose(beats_fd);

  // ---------------------------------------------------------------------------
  // Mode and rate of each decoded codeword
  // ---------------------------------------------------------------------------
  cp_m16_r13 :
  cover property (@(posedge clk) res_fire && res.m_code == M_16 && res.rate == RATE_1_3);
  cp_m16_r12 :
  cover property (@(posedge clk) res_fire && res.m_code == M_16 && res.rate == RATE_1_2);
  cp_m16_r23 :
  cover property (@(posedge clk) res_fire && res.m_code == M_16 && res.rate == RATE_2_3);
  cp_m32_r13 :
  cover property (@(posedge clk) res_fire && res.m_code == M_32 && res.rate == RATE_1_3);
  cp_m32_r12 :
  cover property (@(posedge clk) res_fire && res.m_code == M_32 && res.rate == RATE_1_2);
  cp_m32_r23 :
  cover property (@(posedge clk) res_fire && res.m_code == M_32 && res.rate == RATE_2_3);
  cp_m64_r13 :
  cover property (@(posedge clk) res_fire && res.m_code == M_64 && res.rate == RATE_1_3);
  cp_m64_r12 :
  cover property (@(posedge clk) res_fire && res.m_code == M_64 && res.rate == RATE_1_2);
  cp_m64_r23 :
  cover property (@(posedge clk) res_fire && res.m_code == M_64 && res.rate == RATE_2_3);
  cp_m128_r13 :
  cover property (@(posedge clk) res_fire && res.m_code == M_128 && res.rate == RATE_1_3);
  cp_m128_r12 :
  cover property (@(posedge clk) res_fire && res.m_code == M_128 && res.rate == RATE_1_2);
  cp_m128_r23 :
  cover property (@(posedge clk) res_fire && res.m_code == M_128 && res.rate == RATE_2_3);

  // ---------------------------------------------------------------------------
  // Mode change with no gap
  // ---------------------------------------------------------------------------
  // Preamble, sync marker and header take 672 symbols of 20 slots, 1,680
  // cycles. A header decoded within 1,700 cycles of the end of the previous
  // burst followed it with no gap, a 256-slot gap adds 32 cycles.
  localparam int NoGapCycles = 1700;

  m_code_e last_m;
  logic    last_valid;
  int      since_done;
  logic    no_gap;

  always @(posedge clk) begin
    if (!rst_n || srst) begin
      last_valid <= 1'b0;
      since_done <= NoGapCycles + 1;
    end else begin
      if (burst_done) since_done <= 0;
      else if (since_done <= NoGapCycles) since_done <= since_done + 1;
      if (hdr_done && hdr_ok) begin
        if (last_valid && hdr_mode.m_code != last_m)
          $display(
              "COVER mode change %0d to %0d, %0d cycles after the previous burst",
              last_m,
              hdr_mode.m_code,
              since_done
          );
        last_m     <= hdr_mode.m_code;
        last_valid <= 1'b1;
      end
    end
  end

  assign no_gap = hdr_done && hdr_ok && last_valid && since_done <= NoGapCycles;

  cp_change_128_16 :
  cover property (@(posedge clk) no_gap && last_m == M_128 && hdr_mode.m_code == M_16);
  cp_change_16_128 :
  cover property (@(posedge clk) no_gap && last_m == M_16 && hdr_mode.m_code == M_128);
  cp_change_64_16 :
  cover property (@(posedge clk) no_gap && last_m == M_64 && hdr_mode.m_code == M_16);
  cp_change_16_64 :
  cover property (@(posedge clk) no_gap && last_m == M_16 && hdr_mode.m_code == M_64);

  // ---------------------------------------------------------------------------
  // Early stop at each iteration count
  // ---------------------------------------------------------------------------
  cp_stop_1 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 1);
  cp_stop_2 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 2);
  cp_stop_3 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 3);
  cp_stop_4 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 4);
  cp_stop_5 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 5);
  cp_stop_6 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 6);
  cp_stop_7 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 7);

  // ---------------------------------------------------------------------------
  // Header corrected and failed
  // ---------------------------------------------------------------------------
  cp_hdr_corrected :
  cover property (@(posedge clk) hdr_done && hdr_ok && hdr_corrected);
  cp_hdr_failed :
  cover property (@(posedge clk) hdr_done && !hdr_ok);

  // ---------------------------------------------------------------------------
  // Half-buffer state changes
  // ---------------------------------------------------------------------------
  cpd_cover_hb u_cover_hb (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_hb_state(hb_state)
  );

  // ---------------------------------------------------------------------------
  // Drop of a whole burst and truncation in each field
  // ---------------------------------------------------------------------------
  cp_drop_burst :
  cover property (@(posedge clk) rst_n && drop && drop_cw_num == '0);
  cp_trunc_header :
  cover property (@(posedge clk) abandon && burst_state == BST_HEADER);
  cp_trunc_pad :
  cover property (@(posedge clk) abandon && burst_state == BST_PAD);
  cp_trunc_payload :
  cover property (@(posedge clk) ends_early);

  // ---------------------------------------------------------------------------
  // Soft reset in each burst state and decode phase
  // ---------------------------------------------------------------------------
  logic srst_start;
  logic srst_last;

  always @(posedge clk) srst_last <= srst;

  assign srst_start = rst_n && srst && !srst_last;

  cp_srst_idle :
  cover property (@(posedge clk) srst_start && burst_state == BST_IDLE);
  cp_srst_search :
  cover property (@(posedge clk) srst_start && burst_state == BST_SEARCH);
  cp_srst_sync :
  cover property (@(posedge clk) srst_start && burst_state == BST_SYNC);
  cp_srst_header :
  cover property (@(posedge clk) srst_start && burst_state == BST_HEADER);
  cp_srst_pad :
  cover property (@(posedge clk) srst_start && burst_state == BST_PAD);
  cp_srst_payload :
  cover property (@(posedge clk) srst_start && burst_state == BST_PAYLOAD);
  cp_srst_dec_idle :
  cover property (@(posedge clk) srst_start && seq_state == 4'd0);
  cp_srst_dec_inner :
  cover property (@(posedge clk) srst_start && seq_state inside {4'd1, 4'd2});
  cp_srst_dec_outer :
  cover property (@(posedge clk) srst_start && seq_state inside {4'd3, 4'd4});
  // The final CRC pass runs after the sequencer has left for idle or the
  // next inner phase, and a result can wait in the queue for the output
  // stage, so both phases are also taken from their own flags.
  cp_srst_dec_crc :
  cover property (@(posedge clk) srst_start && (seq_state == 4'd5 || seq_fin_pend));
  cp_srst_dec_result :
  cover property (@(posedge clk) srst_start && (seq_state == 4'd6 || seq_res_valid));

  // ---------------------------------------------------------------------------
  // Event lanes and slips
  // ---------------------------------------------------------------------------
  cp_lanes_full :
  cover property (@(posedge clk) rst_n && &fe_valid);
  cp_slip_plus :
  cover property (@(posedge clk) rst_n && lock && nco_done == 4'd9);
  cp_slip_minus :
  cover property (@(posedge clk) rst_n && lock && nco_done == 4'd7);

  // ---------------------------------------------------------------------------
  // Backpressure length classes
  // ---------------------------------------------------------------------------
  // A stall is counted from the first cycle with o_axis_tvalid and no ready
  // up to the transfer that ends it.
  int   stall;
  logic stall_end;

  always @(posedge clk) begin
    if (!rst_n || !tvalid) stall <= 0;
    else if (!tready) stall <= stall + 1;
    else stall <= 0;
  end

  assign stall_end = rst_n && tvalid && tready;

  cp_stall_1_3 :
  cover property (@(posedge clk) stall_end && stall inside {[1 : 3]});
  cp_stall_4_63 :
  cover property (@(posedge clk) stall_end && stall inside {[4 : 63]});
  cp_stall_64_1023 :
  cover property (@(posedge clk) stall_end && stall inside {[64 : 1023]});
  cp_stall_1024 :
  cover property (@(posedge clk) stall_end && stall >= 1024);

endmodule
