// =============================================================================
// cpd_ctl_out.sv : AXI4-Stream record output
// =============================================================================

module cpd_ctl_out
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_srst,
    // Record queue
    input  logic                           i_head_valid,
    input  queue_entry_t                   i_head,
    output logic                           o_pop,
    // Decoder results
    input  logic                           i_res_valid,
    input  dec_result_t                    i_res,
    output logic                           o_res_ready,
    // Decision buffers
    output logic                           o_rd_en,
    output logic                           o_rd_buf,
    output logic         [  DB_ADDR_W-1:0] o_rd_addr,
    input  logic         [AXIS_DATA_W-1:0] i_rd_data,
    output logic                           o_release,
    output logic                           o_release_idx,
    output logic         [      DBUFS-1:0] o_hold,
    // AXI4-Stream
    output logic                           o_axis_tvalid,
    input  logic                           i_axis_tready,
    output logic         [AXIS_DATA_W-1:0] o_axis_tdata,
    output logic                           o_axis_tlast,
    output logic                           o_axis_tuser,
    // Status and counts
    output logic                           o_busy,
    output logic                           o_cnt_decoded,
    output logic                           o_cnt_crc_passed,
    output logic                           o_cnt_crc_failed,
    output logic         [     ITER_W-1:0] o_cnt_iterations
);

  // ---------------------------------------------------------------------------
  // Record start
  // ---------------------------------------------------------------------------
  logic                           data_active_r;
  logic                           rd_buf_r;
  logic         [  DB_ADDR_W-1:0] rd_addr_r;
  logic         [  DB_ADDR_W-1:0] rd_final_r;
  logic         [      DBUFS-1:0] hold_r;

  logic         [OUT_LEVEL_W-1:0] fifo_level_r;
  logic         [OUT_LEVEL_W-1:0] inflight;
  logic                           credit;
  logic                           start;
  logic                           start_cw;
  logic                           issue;
  logic                           issue_last;
  status_beat_t                   status;
  logic         [  DB_ADDR_W-1:0] final_addr;

  // One slot of the read pipeline per cycle carries either the status beat of
  // a new record or one data read, so beats leave in issue order.
  assign credit = (fifo_level_r + inflight) < OUT_LEVEL_W'(OUT_FIFO_DEPTH);
  assign start    = credit && !data_active_r && !i_srst && i_head_valid
                    && (!i_head.is_cw || i_res_valid);
  assign start_cw = start && i_head.is_cw;
  assign issue = credit && data_active_r;
  assign issue_last = issue && (rd_addr_r == rd_final_r);

  always_comb begin
    unique case (i_res.rate)
      RATE_1_3: final_addr = DATA_BEATS_1_3 - 1'b1;
      RATE_1_2: final_addr = DATA_BEATS_1_2 - 1'b1;
      default:  final_addr = DATA_BEATS_2_3 - 1'b1;
    endcase
  end

  always_comb begin
    status           = '0;
    status.rec_type  = i_head.rec.rec_type;
    status.overflow  = i_head.overflow;
    status.m_code    = i_head.rec.m_code;
    status.rate      = i_head.rec.rate;
    status.cw_num    = i_head.rec.cw_num;
    status.burst_num = i_head.rec.burst_num[7:0];
    if (i_head.is_cw) begin
      status.rec_type   = REC_CODEWORD;
      status.crc_ok     = i_res.crc_ok;
      status.early_stop = i_res.early_stop;
      status.iterations = i_res.iterations;
      status.m_code     = i_res.m_code;
      status.rate       = i_res.rate;
      status.cw_num     = i_res.cw_num;
      status.burst_num  = i_res.burst_num[7:0];
      status.ns         = i_res.ns;
      status.nb         = i_res.nb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_active_r <= 1'b0;
      rd_buf_r      <= 1'b0;
      rd_addr_r     <= '0;
      rd_final_r    <= '0;
    end else begin
      if (start_cw) begin
        data_active_r <= 1'b1;
        rd_buf_r      <= i_res.dbuf;
        rd_addr_r     <= '0;
        rd_final_r    <= final_addr;
      end else if (issue) begin
        rd_addr_r <= rd_addr_r + 1'b1;
        if (issue_last) begin
          data_active_r <= 1'b0;
        end
      end
    end
  end

  assign o_pop       = start;
  assign o_res_ready = start_cw;
  assign o_rd_en     = issue;
  assign o_rd_buf    = rd_buf_r;
  assign o_rd_addr   = rd_addr_r;

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  logic      [DB_RD_LAT-1:0] pipe_valid_r;
  out_beat_t [DB_RD_LAT-1:0] pipe_beat_r;
  out_beat_t                 inject;

  always_comb begin
    inject         = '0;
    inject.data    = status;
    inject.user    = 1'b1;
    inject.last    = !i_head.is_cw;
    inject.buf_idx = rd_buf_r;
    if (issue) begin
      inject.data        = '0;
      inject.user        = 1'b0;
      inject.last        = issue_last;
      inject.release_buf = issue_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[DB_RD_LAT-2:0], start || issue};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_beat_r <= {pipe_beat_r[DB_RD_LAT-2:0], inject};
  end

  always_comb begin
    inflight = '0;
    for (int s = 0; s < DB_RD_LAT; s++) begin
      inflight = inflight + OUT_LEVEL_W'(pipe_valid_r[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat FIFO
  // ---------------------------------------------------------------------------
  out_beat_t [OUT_FIFO_DEPTH-1:0] fifo_r;
  logic      [OUT_FIFO_PTR_W-1:0] fifo_rd_r;
  logic      [OUT_FIFO_PTR_W-1:0] fifo_wr_r;
  out_beat_t                      arrive;
  out_beat_t                      head;
  logic                           fifo_push;
  logic                           fifo_pop;

  always_comb begin
    arrive = pipe_beat_r[DB_RD_LAT-1];
    if (!arrive.user) begin
      arrive.data = i_rd_data;
    end
  end

  assign fifo_push = pipe_valid_r[DB_RD_LAT-1];
  assign head      = fifo_r[fifo_rd_r];
  assign fifo_pop  = o_axis_tvalid && i_axis_tready;

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_r[fifo_wr_r] <= arrive;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_rd_r    <= '0;
      fifo_wr_r    <= '0;
      fifo_level_r <= '0;
    end else begin
      fifo_rd_r    <= fifo_rd_r + OUT_FIFO_PTR_W'(fifo_pop);
      fifo_wr_r    <= fifo_wr_r + OUT_FIFO_PTR_W'(fifo_push);
      fifo_level_r <= fifo_level_r + OUT_LEVEL_W'(fifo_push) - OUT_LEVEL_W'(fifo_pop);
    end
  end

  assign o_axis_tvalid = i_rst_n && (fifo_level_r != '0);
  assign o_axis_tdata  = head.data;

  // The beat storage has no reset, so the sideband is held low without a beat
  assign o_axis_tlast  = o_axis_tvalid && head.last;
  assign o_axis_tuser  = o_axis_tvalid && head.user;

  // ---------------------------------------------------------------------------
  // Buffer release
  // ---------------------------------------------------------------------------
  // The decision buffer stays held from the record start until its last beat
  // has left, which lets it outlive a soft reset.
  logic release_r;
  logic release_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r        <= '0;
      release_r     <= 1'b0;
      release_idx_r <= 1'b0;
    end else begin
      release_r <= fifo_pop && head.release_buf;
      if (fifo_pop) begin
        release_idx_r <= head.buf_idx;
      end
      for (int b = 0; b < DBUFS; b++) begin
        if (start_cw && (i_res.dbuf == 1'(b))) begin
          hold_r[b] <= 1'b1;
        end else if (release_r && (release_idx_r == 1'(b))) begin
          hold_r[b] <= 1'b0;
        end
      end
    end
  end

  assign o_release     = release_r;
  assign o_release_idx = release_idx_r;
  assign o_hold        = hold_r;
  assign o_busy        = data_active_r || (inflight != '0) || (fifo_level_r != '0);

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_decoded    <= 1'b0;
      o_cnt_crc_passed <= 1'b0;
      o_cnt_crc_failed <= 1'b0;
      o_cnt_iterations <= '0;
    end else begin
      o_cnt_decoded    <= start_cw;
      o_cnt_crc_passed <= start_cw && i_res.crc_ok;
      o_cnt_crc_failed <= start_cw && !i_res.crc_ok;
      o_cnt_iterations <= start_cw ? i_res.iterations : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Single-expression properties, also proved by make formal
  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_axis_tvalid && !i_axis_tready
  ) || o_axis_tvalid);
  a_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_axis_tvalid && !i_axis_tready
  ) || ({o_axis_tdata, o_axis_tlast, o_axis_tuser} == $past(
      {o_axis_tdata, o_axis_tlast, o_axis_tuser}
  )));
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fifo_level_r + inflight) <= OUT_LEVEL_W'(OUT_FIFO_DEPTH));
  a_result_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !start_cw || ((i_res.burst_num == i_head.rec.burst_num)
                  && (i_res.cw_num == i_head.rec.cw_num)));
  a_hold_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !release_r || hold_r[release_idx_r]);
  a_buffer_free_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !start_cw || !hold_r[i_res.dbuf]);
  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_rd_en || (rd_addr_r < DATA_BEATS_2_3));
  a_no_start_in_srst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_srst && start));
`endif

endmodule
