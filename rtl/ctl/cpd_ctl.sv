// =============================================================================
// cpd_ctl.sv : burst control, registers, records and stream output
// =============================================================================

module cpd_ctl
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
#(
    parameter int EN_ACQ = 1,
    parameter int MAX_M  = 128
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // AXI4-Lite
    input  logic                             i_axil_awvalid,
    output logic                             o_axil_awready,
    input  logic        [   AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic        [               2:0] i_axil_awprot,
    input  logic                             i_axil_wvalid,
    output logic                             o_axil_wready,
    input  logic        [   AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic        [ AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                             o_axil_bvalid,
    input  logic                             i_axil_bready,
    output logic        [               1:0] o_axil_bresp,
    input  logic                             i_axil_arvalid,
    output logic                             o_axil_arready,
    input  logic        [   AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic        [               2:0] i_axil_arprot,
    output logic                             o_axil_rvalid,
    input  logic                             i_axil_rready,
    output logic        [   AXIL_DATA_W-1:0] o_axil_rdata,
    output logic        [               1:0] o_axil_rresp,
    // AXI4-Stream
    output logic                             o_axis_tvalid,
    input  logic                             i_axis_tready,
    output logic        [   AXIS_DATA_W-1:0] o_axis_tdata,
    output logic                             o_axis_tlast,
    output logic                             o_axis_tuser,
    // Soft reset and time base
    output logic                             o_srst,
    output logic                             o_srst_nxt,
    output logic        [    TIMEBASE_W-1:0] o_timebase,
    // cpd_ingest
    input  logic        [               3:0] i_evt_count,
    input  logic        [               3:0] i_win_err_count,
    // cpd_track
    output logic                             o_ft_en,
    output logic        [    TIMEBASE_W-1:0] o_ft_rate,
    output logic        [    TIMEBASE_W-1:0] o_ft_phase,
    output logic        [    TIMEBASE_W-1:0] o_ft_start,
    output logic                             o_ft_arm,
    output logic        [  LOOP_SHIFT_W-1:0] o_loop_kp,
    output logic        [  LOOP_SHIFT_W-1:0] o_loop_ki,
    output logic        [    LOCK_THR_W-1:0] o_lock_thr,
    output logic        [    LOS_SYMS_W-1:0] o_los_syms,
    output logic        [   LOS_LEVEL_W-1:0] o_los_level,
    output logic                             o_burst_stop,
    input  logic                             i_frame_start,
    input  field_e                           i_field,
    input  logic                             i_lock,
    input  logic                             i_los,
    // cpd_acq
    output logic        [ ACQ_DET_MIN_W-1:0] o_det_min,
    output logic        [     ACQ_MUL_W-1:0] o_det_bg_mul,
    output logic        [     ACQ_MUL_W-1:0] o_sync_floor,
    output logic        [     ACQ_MUL_W-1:0] o_sync_bg_mul,
    output logic        [ACQ_SYNC_WIN_W-1:0] o_sync_window,
    input  logic                             i_acq_preset,
    input  logic                             i_new_preamble,
    input  logic                             i_sync_found,
    input  logic                             i_sync_miss,
    // cpd_cwbuf
    output logic                             o_fm_en,
    output mode_t                            o_fm_mode,
    output logic                             o_abort,
    input  logic                             i_hdr_done,
    input  logic                             i_hdr_ok,
    input  logic                             i_hdr_corrected,
    input  mode_t                            i_hdr_mode,
    input  logic        [   BURST_NUM_W-1:0] i_hdr_burst_num,
    input  logic                             i_cw_accept,
    input  logic        [   BURST_NUM_W-1:0] i_cw_burst_num,
    input  logic        [    CW_COUNT_W-1:0] i_cw_num,
    input  logic                             i_drop,
    input  logic        [    CW_COUNT_W-1:0] i_drop_cw_num,
    input  logic                             i_burst_done,
    input  logic        [    CW_COUNT_W-1:0] i_cw_index,
    input  hb_state_e   [  HALF_BUFFERS-1:0] i_hb_state,
    // cpd_seq
    output logic                             o_es_en,
    output logic        [        ITER_W-1:0] o_iter_max,
    input  logic                             i_res_valid,
    input  dec_result_t                      i_res,
    output logic                             o_res_ready,
    input  logic                             i_dec_busy,
    // cpd_dbuf
    output logic                             o_out_rd_en,
    output logic                             o_out_rd_buf,
    output logic        [     DB_ADDR_W-1:0] o_out_rd_addr,
    input  logic        [   AXIS_DATA_W-1:0] i_out_rd_data,
    output logic                             o_dbuf_release,
    output logic                             o_dbuf_release_idx,
    output logic        [         DBUFS-1:0] o_dbuf_hold
);

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------
  logic                     wr_en;
  logic [  AXIL_ADDR_W-1:0] wr_addr;
  logic [  AXIL_DATA_W-1:0] wr_data;
  logic [AXIL_DATA_W/8-1:0] wr_strb;
  logic                     wr_err;
  logic                     rd_en;
  logic [  AXIL_ADDR_W-1:0] rd_addr;
  logic [  AXIL_DATA_W-1:0] rd_data;
  logic                     rd_err;

  cpd_ctl_axil u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_wr_en       (wr_en),
      .o_wr_addr     (wr_addr),
      .o_wr_data     (wr_data),
      .o_wr_strb     (wr_strb),
      .i_wr_err      (wr_err),
      .o_rd_en       (rd_en),
      .o_rd_addr     (rd_addr),
      .i_rd_data     (rd_data),
      .i_rd_err      (rd_err)
  );

  // ---------------------------------------------------------------------------
  // Registers, time base and soft reset
  // ---------------------------------------------------------------------------
  logic                             srst;
  logic                             srst_start;
  logic                             enable;
  logic                             ft_en;
  logic         [   TIMEBASE_W-1:0] timebase;
  burst_state_e                     state;
  logic         [  BURST_NUM_W-1:0] burst_num;
  logic                             out_busy;
  logic         [QUEUE_LEVEL_W-1:0] queue_level;
  logic                             event_lost;
  logic                             cnt_clear;
  cnt_inc_t                         cnt_inc;
  cnt_value_t                       cnt_value;

  cpd_ctl_regs #(
      .EN_ACQ(EN_ACQ),
      .MAX_M (MAX_M)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (wr_en),
      .i_wr_addr     (wr_addr),
      .i_wr_data     (wr_data),
      .i_wr_strb     (wr_strb),
      .o_wr_err      (wr_err),
      .i_rd_en       (rd_en),
      .i_rd_addr     (rd_addr),
      .o_rd_data     (rd_data),
      .o_rd_err      (rd_err),
      .i_srst        (srst),
      .i_state       (state),
      .i_lock        (i_lock),
      .i_out_busy    (out_busy),
      .i_hb_state    (i_hb_state),
      .i_queue_level (queue_level),
      .i_timebase    (timebase),
      .i_burst_num   (burst_num),
      .i_frame_start (i_frame_start),
      .i_rec_overflow(event_lost),
      .i_count       (cnt_value),
      .o_enable      (enable),
      .o_srst_start  (srst_start),
      .o_ft_en       (ft_en),
      .o_fm_en       (o_fm_en),
      .o_fm_mode     (o_fm_mode),
      .o_es_en       (o_es_en),
      .o_iter_max    (o_iter_max),
      .o_ft_rate     (o_ft_rate),
      .o_ft_phase    (o_ft_phase),
      .o_ft_start    (o_ft_start),
      .o_ft_arm      (o_ft_arm),
      .o_loop_kp     (o_loop_kp),
      .o_loop_ki     (o_loop_ki),
      .o_lock_thr    (o_lock_thr),
      .o_los_syms    (o_los_syms),
      .o_los_level   (o_los_level),
      .o_det_min     (o_det_min),
      .o_det_bg_mul  (o_det_bg_mul),
      .o_sync_floor  (o_sync_floor),
      .o_sync_bg_mul (o_sync_bg_mul),
      .o_sync_window (o_sync_window),
      .o_cnt_clear   (cnt_clear)
  );

  cpd_ctl_timebase u_timebase (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_timebase(timebase)
  );

  cpd_ctl_srst u_srst (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (srst_start),
      .o_srst    (srst),
      .o_srst_nxt(o_srst_nxt)
  );

  assign o_srst     = srst;
  assign o_timebase = timebase;
  assign o_ft_en    = ft_en;

  // ---------------------------------------------------------------------------
  // Burst state machine
  // ---------------------------------------------------------------------------
  logic                       event_valid;
  event_rec_t                 event_rec;
  logic                       cnt_burst;
  logic                       cnt_hdr_corrected;
  logic                       cnt_hdr_failed;
  logic                       cnt_truncated;
  logic                       cnt_burst_dropped;
  logic       [CNT_INC_W-1:0] cnt_cw_dropped;
  logic                       search;

  assign search = (EN_ACQ != 0) && !ft_en;

  cpd_ctl_burst u_burst (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_srst             (srst),
      .i_enable           (enable),
      .i_search           (search),
      .i_frame_start      (i_frame_start),
      .i_field            (i_field),
      .i_los              (i_los),
      .o_burst_stop       (o_burst_stop),
      .i_acq_preset       (i_acq_preset),
      .i_new_preamble     (i_new_preamble),
      .i_sync_miss        (i_sync_miss),
      .i_hdr_done         (i_hdr_done),
      .i_hdr_ok           (i_hdr_ok),
      .i_hdr_corrected    (i_hdr_corrected),
      .i_hdr_mode         (i_hdr_mode),
      .i_hdr_burst_num    (i_hdr_burst_num),
      .i_drop             (i_drop),
      .i_drop_cw_num      (i_drop_cw_num),
      .i_burst_done       (i_burst_done),
      .i_cw_index         (i_cw_index),
      .o_abort            (o_abort),
      .o_event_valid      (event_valid),
      .o_event            (event_rec),
      .o_cnt_burst        (cnt_burst),
      .o_cnt_hdr_corrected(cnt_hdr_corrected),
      .o_cnt_hdr_failed   (cnt_hdr_failed),
      .o_cnt_truncated    (cnt_truncated),
      .o_cnt_burst_dropped(cnt_burst_dropped),
      .o_cnt_cw_dropped   (cnt_cw_dropped),
      .o_state            (state),
      .o_burst_num        (burst_num)
  );

  // ---------------------------------------------------------------------------
  // Record queue and output
  // ---------------------------------------------------------------------------
  logic                         head_valid;
  queue_entry_t                 head;
  logic                         pop;
  logic         [CNT_INC_W-1:0] discarded;
  logic                         cnt_decoded;
  logic                         cnt_crc_passed;
  logic                         cnt_crc_failed;
  logic         [   ITER_W-1:0] cnt_iterations;

  cpd_ctl_queue u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_srst        (srst),
      .i_cw_accept   (i_cw_accept),
      .i_cw_burst_num(i_cw_burst_num),
      .i_cw_num      (i_cw_num),
      .i_event_valid (event_valid),
      .i_event       (event_rec),
      .o_head_valid  (head_valid),
      .o_head        (head),
      .i_pop         (pop),
      .o_level       (queue_level),
      .o_event_lost  (event_lost),
      .o_discarded   (discarded)
  );

  cpd_ctl_out u_out (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_srst          (srst),
      .i_head_valid    (head_valid),
      .i_head          (head),
      .o_pop           (pop),
      .i_res_valid     (i_res_valid),
      .i_res           (i_res),
      .o_res_ready     (o_res_ready),
      .o_rd_en         (o_out_rd_en),
      .o_rd_buf        (o_out_rd_buf),
      .o_rd_addr       (o_out_rd_addr),
      .i_rd_data       (i_out_rd_data),
      .o_release       (o_dbuf_release),
      .o_release_idx   (o_dbuf_release_idx),
      .o_hold          (o_dbuf_hold),
      .o_axis_tvalid   (o_axis_tvalid),
      .i_axis_tready   (i_axis_tready),
      .o_axis_tdata    (o_axis_tdata),
      .o_axis_tlast    (o_axis_tlast),
      .o_axis_tuser    (o_axis_tuser),
      .o_busy          (out_busy),
      .o_cnt_decoded   (cnt_decoded),
      .o_cnt_crc_passed(cnt_crc_passed),
      .o_cnt_crc_failed(cnt_crc_failed),
      .o_cnt_iterations(cnt_iterations)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic cw_accepted;

  assign cw_accepted = i_cw_accept && !srst;

  always_comb begin
    cnt_inc                     = '0;
    cnt_inc[CNT_EVENTS]         = CNT_INC_W'(i_evt_count) + CNT_INC_W'(i_win_err_count);
    cnt_inc[CNT_WIN_ERRORS]     = CNT_INC_W'(i_win_err_count);
    cnt_inc[CNT_BURSTS]         = CNT_INC_W'(cnt_burst);
    cnt_inc[CNT_SYNCS]          = CNT_INC_W'(i_sync_found);
    cnt_inc[CNT_SYNC_MISSES]    = CNT_INC_W'(i_sync_miss);
    cnt_inc[CNT_HDR_CORRECTED]  = CNT_INC_W'(cnt_hdr_corrected);
    cnt_inc[CNT_HDR_FAILED]     = CNT_INC_W'(cnt_hdr_failed);
    cnt_inc[CNT_CW_ACCEPTED]    = CNT_INC_W'(cw_accepted);
    cnt_inc[CNT_CW_DECODED]     = CNT_INC_W'(cnt_decoded);
    cnt_inc[CNT_CRC_PASSED]     = CNT_INC_W'(cnt_crc_passed);
    cnt_inc[CNT_CRC_FAILED]     = CNT_INC_W'(cnt_crc_failed);
    cnt_inc[CNT_ITERATIONS]     = CNT_INC_W'(cnt_iterations);
    cnt_inc[CNT_CW_DROPPED]     = cnt_cw_dropped;
    cnt_inc[CNT_BURSTS_DROPPED] = CNT_INC_W'(cnt_burst_dropped);
    cnt_inc[CNT_TRUNCATED]      = CNT_INC_W'(cnt_truncated);
    cnt_inc[CNT_REC_OVERFLOW]   = CNT_INC_W'(event_lost);
    cnt_inc[CNT_CW_DISCARDED]   = discarded;
    cnt_inc[CNT_DEC_BUSY]       = CNT_INC_W'(i_dec_busy);
  end

  cpd_ctl_counters u_counters (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(cnt_clear),
      .i_inc  (cnt_inc),
      .o_value(cnt_value)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every codeword accepted since the last reset is either on its way out,
  // still queued, or counted as discarded.
  int unsigned accepted_total;
  int unsigned started_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst) begin
      accepted_total <= 0;
      started_total  <= 0;
    end else begin
      accepted_total <= accepted_total + 32'(i_cw_accept);
      started_total  <= started_total + 32'(o_res_ready);
    end
  end

  a_exactly_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    accepted_total == started_total + 32'(u_queue.cw_level_r));
  // Tags of the codewords accepted and not yet started, and of the records
  // started and not yet sent. Records start and leave in acceptance order,
  // and a soft reset drops only the codewords not yet started.
  typedef logic [BURST_NUM_W+CW_COUNT_W-1:0] tag_t;

  tag_t         waiting_q      [$];
  tag_t         sending_q      [$];
  /* verilator lint_off UNUSEDSIGNAL */
  status_beat_t status_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         status_sent;
  logic         start_in_order;
  logic         sent_in_order;

  assign status_out = status_beat_t'(o_axis_tdata);
  assign status_sent = o_axis_tvalid && i_axis_tready && o_axis_tuser
                       && (status_out.rec_type == REC_CODEWORD);

  always_comb begin
    start_in_order = (waiting_q.size() != 0) && (waiting_q[0] == {i_res.burst_num, i_res.cw_num});
    sent_in_order  = (sending_q.size() != 0)
                     && (sending_q[0][CW_COUNT_W+7:0] == {status_out.burst_num, status_out.cw_num});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_q.delete();
      sending_q.delete();
    end else begin
      if (status_sent && (sending_q.size() != 0)) sending_q.pop_front();
      if (o_res_ready && (waiting_q.size() != 0)) sending_q.push_back(waiting_q.pop_front());
      if (srst) waiting_q.delete();
      else if (i_cw_accept) waiting_q.push_back({i_cw_burst_num, i_cw_num});
    end
  end

  a_start_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_res_ready || start_in_order);
  a_send_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !status_sent || sent_in_order);

  a_result_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_res_ready |-> (i_res_valid && head.is_cw));
  a_no_result_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_res_valid && !o_res_ready) |=> (i_res_valid || srst || $past(
      srst
  )));
`endif

endmodule
