// =============================================================================
// cpd_fpc_cover.sv : test plan cover points of the controller
// =============================================================================

module cpd_fpc_cover
  import cpd_fpc_pkg::*;
();

  // ---------------------------------------------------------------------------
  // Probes
  // ---------------------------------------------------------------------------
  // Only the ports and the nets of cpd_fpc_top are probed, so that the
  // cover points do not depend on how a unit is built.
  logic                        clk;
  logic                        rst_n;
  logic                        tick_valid;
  fpc_tick_t                   tick;
  logic                        overrun;
  logic                        busy;
  logic                        cent_valid;
  fpc_cent_t                   cent;
  logic                        plan_valid;
  fpc_plan_t                   plan;
  fpc_mode_e                   mode;
  logic                        hold_los;
  logic                        acq;
  logic                        los;
  logic                        scan_fail;
  logic                        drive_valid;
  fpc_drive_t                  drive;
  logic                        tlm_drop;
  logic                        srst_hold;
  logic                        pend_valid;
  logic                        req_valid;
  logic                        qd_valid;
  logic                        tlm_tvalid;
  logic                        tlm_tready;
  logic                        tlm_tlast;
  logic                        irq;
  logic                        wr_en;
  logic       [FPC_ADDR_W-1:0] wr_addr;
  logic       [FPC_DATA_W-1:0] wr_data;

  assign clk         = cpd_fpc_tb.clk;
  assign rst_n       = cpd_fpc_tb.rst_n;
  assign tick_valid  = cpd_fpc_tb.u_dut.tick_valid;
  assign tick        = cpd_fpc_tb.u_dut.tick;
  assign overrun     = cpd_fpc_tb.u_dut.overrun;
  assign busy        = cpd_fpc_tb.u_dut.busy;
  assign cent_valid  = cpd_fpc_tb.u_dut.cent_valid;
  assign cent        = cpd_fpc_tb.u_dut.cent;
  assign plan_valid  = cpd_fpc_tb.u_dut.plan_valid;
  assign plan        = cpd_fpc_tb.u_dut.plan;
  assign mode        = cpd_fpc_tb.u_dut.mode;
  assign hold_los    = cpd_fpc_tb.u_dut.hold_los;
  assign acq         = cpd_fpc_tb.u_dut.acq;
  assign los         = cpd_fpc_tb.u_dut.los;
  assign scan_fail   = cpd_fpc_tb.u_dut.scan_fail;
  assign drive_valid = cpd_fpc_tb.u_dut.drive_valid;
  assign drive       = cpd_fpc_tb.u_dut.drive;
  assign tlm_drop    = cpd_fpc_tb.u_dut.tlm_drop;
  assign srst_hold   = cpd_fpc_tb.u_dut.srst_hold;
  assign pend_valid  = cpd_fpc_tb.u_dut.pend_valid;
  assign req_valid   = cpd_fpc_tb.u_dut.req_valid;
  assign qd_valid    = cpd_fpc_tb.qd_valid;
  assign tlm_tvalid  = cpd_fpc_tb.tlm_tvalid;
  assign tlm_tready  = cpd_fpc_tb.tlm_tready;
  assign tlm_tlast   = cpd_fpc_tb.tlm_tlast;
  assign irq         = cpd_fpc_tb.irq;

  // Writes as accepted on the port, in the cycle of the later handshake
  logic aw_taken;
  logic w_taken;
  logic [FPC_ADDR_W-1:0] aw_addr;
  logic [FPC_DATA_W-1:0] w_data;

  assign wr_en   = rst_n && (aw_taken || (cpd_fpc_tb.awvalid && cpd_fpc_tb.awready)) &&
                   (w_taken || (cpd_fpc_tb.wvalid && cpd_fpc_tb.wready));
  assign wr_addr = aw_taken ? aw_addr : cpd_fpc_tb.awaddr;
  assign wr_data = w_taken ? w_data : cpd_fpc_tb.wdata;

  always @(posedge clk) begin
    if (!rst_n || wr_en) begin
      aw_taken <= 1'b0;
      w_taken  <= 1'b0;
    end else begin
      if (cpd_fpc_tb.awvalid && cpd_fpc_tb.awready) begin
        aw_taken <= 1'b1;
        aw_addr  <= cpd_fpc_tb.awaddr;
      end
      if (cpd_fpc_tb.wvalid && cpd_fpc_tb.wready) begin
        w_taken <= 1'b1;
        w_data  <= cpd_fpc_tb.wdata;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ticks and centroid
  // ---------------------------------------------------------------------------
  c_tick_update :
  cover property (@(posedge clk) tick_valid && !tick.timeout);
  c_tick_timeout :
  cover property (@(posedge clk) tick_valid && tick.timeout);
  c_tick_dark :
  cover property (@(posedge clk) cent_valid && cent.dark && !cent.timeout);
  c_ratio_plus_one :
  cover property (@(posedge clk) cent_valid && cent.ex == 16'sh7FFF);
  c_ratio_minus_one :
  cover property (@(posedge clk) cent_valid && cent.ex == -16'sh8000);
  c_overrun :
  cover property (@(posedge clk) overrun);
  c_overrun_busy :
  cover property (@(posedge clk) overrun && busy);
  c_take_set :
  cover property (@(posedge clk) tick_valid && tick.take_set);
  // tick_valid is step 0 of the engine, the cycle after the tick
  c_commit_at_tick :
  cover property (@(posedge clk) tick_valid && $past(wr_en && wr_addr == FREG_CTRL && wr_data[0]));
  c_commit_pending_commit :
  cover property (@(posedge clk) pend_valid && wr_en && wr_addr == FREG_CTRL && wr_data[0]);
  c_request_at_tick :
  cover property (@(posedge clk) tick_valid && $past(wr_en && wr_addr == FREG_MODE));
  c_sample_first_cycle :
  cover property (@(posedge clk) $rose(rst_n) && qd_valid);

  // ---------------------------------------------------------------------------
  // Modes
  // ---------------------------------------------------------------------------
  c_mode_idle :
  cover property (@(posedge clk) plan_valid && plan.mode == MODE_IDLE);
  c_mode_open :
  cover property (@(posedge clk) plan_valid && plan.mode == MODE_OPEN);
  c_mode_scan :
  cover property (@(posedge clk) plan_valid && plan.mode == MODE_SCAN);
  c_mode_track :
  cover property (@(posedge clk) plan_valid && plan.mode == MODE_TRACK);
  c_mode_hold :
  cover property (@(posedge clk) plan_valid && plan.mode == MODE_HOLD);
  c_track_load :
  cover property (@(posedge clk) plan_valid && plan.load);
  c_acquired :
  cover property (@(posedge clk) acq);
  c_acquired_from_hold :
  cover property (@(posedge clk) acq && mode == MODE_HOLD);
  c_loss :
  cover property (@(posedge clk) los);
  c_hold_by_loss :
  cover property (@(posedge clk) mode == MODE_HOLD && hold_los);
  c_scan_fail :
  cover property (@(posedge clk) scan_fail);
  c_hold_to_scan :
  cover property (@(posedge clk) $past(mode) == MODE_HOLD && mode == MODE_SCAN);
  c_hold_to_idle :
  cover property (@(posedge clk) $past(mode) == MODE_HOLD && mode == MODE_IDLE);

  // ---------------------------------------------------------------------------
  // Drive stage and outputs
  // ---------------------------------------------------------------------------
  c_over_hi_x :
  cover property (@(posedge clk) drive_valid && drive.over_hi[0]);
  c_under_lo_x :
  cover property (@(posedge clk) drive_valid && drive.under_lo[0]);
  c_over_hi_y :
  cover property (@(posedge clk) drive_valid && drive.over_hi[1]);
  c_under_lo_y :
  cover property (@(posedge clk) drive_valid && drive.under_lo[1]);
  c_limit_open :
  cover property (@(posedge clk)
                                 drive_valid && plan.mode == MODE_OPEN &&
                                 |{drive.over_hi, drive.under_lo});
  c_limit_scan :
  cover property (@(posedge clk)
                                 drive_valid && plan.mode == MODE_SCAN &&
                                 |{drive.over_hi, drive.under_lo});
  c_limit_hold :
  cover property (@(posedge clk)
                                 drive_valid && plan.mode == MODE_HOLD &&
                                 |{drive.over_hi, drive.under_lo});
  c_limit_idle :
  cover property (@(posedge clk)
                                 drive_valid && plan.mode == MODE_IDLE &&
                                 |{drive.over_hi, drive.under_lo});
  c_tlm_drop :
  cover property (@(posedge clk) tlm_drop);
  c_tlm_stall :
  cover property (@(posedge clk) tlm_tvalid && !tlm_tready);
  c_tlm_stall_last :
  cover property (@(posedge clk) tlm_tvalid && tlm_tlast && !tlm_tready);
  c_irq :
  cover property (@(posedge clk) $rose(irq));

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  c_srst_busy :
  cover property (@(posedge clk) srst_hold && busy);
  c_srst_half_record :
  cover property (@(posedge clk) srst_hold && tlm_tvalid && tlm_tlast && !tlm_tready);
  c_reset_busy :
  cover property (@(posedge clk) !rst_n && $past(rst_n && busy));
  c_reset_half_record :
  cover property (@(posedge clk) !rst_n && $past(rst_n && tlm_tvalid && tlm_tlast));

endmodule
