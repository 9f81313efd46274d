// =============================================================================
// cpd_cwbuf_formal.sv : count buffer ownership harness
// =============================================================================

module cpd_cwbuf_formal
  import cpd_pkg::*;
#(
    parameter int MAX_M = 128
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic                                       i_srst_nxt,
    input beat_t                                      i_beat,
    input logic                                       i_fm_en,
    input mode_t                                      i_fm_mode,
    input logic                                       i_abort,
    input logic                                       i_desc_ready,
    input logic                                       i_hb_free,
    input logic          [ENGINES-1:0]                i_cb_rd_en,
    input logic          [ENGINES-1:0][CB_ADDR_W-1:0] i_cb_rd_addr,
    input logic                                       i_est_valid,
    input metric_table_t                              i_est_metric,
    input logic          [  EST_W-1:0]                i_est_ns,
    input logic          [  EST_W-1:0]                i_est_nb
);

  // Soft reset as the units see it, their copy of the free next state
  logic srst;

  assign srst = u_cwbuf.srst_r;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic     desc_valid;
  cw_desc_t desc;
  beat_t    est_beat;
  logic     est_last;

  cpd_cwbuf #(
      .MAX_M(MAX_M)
  ) u_cwbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_srst_nxt     (i_srst_nxt),
      .i_beat         (i_beat),
      .i_fm_en        (i_fm_en),
      .i_fm_mode      (i_fm_mode),
      .i_abort        (i_abort),
      .o_hdr_done     (),
      .o_hdr_ok       (),
      .o_hdr_corrected(),
      .o_hdr_mode     (),
      .o_mode_valid   (),
      .o_mode         (),
      .o_cw_accept    (),
      .o_cw_burst_num (),
      .o_cw_num       (),
      .o_drop         (),
      .o_drop_cw_num  (),
      .o_burst_done   (),
      .o_cw_index     (),
      .o_hb_state     (),
      .o_burst_num    (),
      .o_desc_valid   (desc_valid),
      .o_desc         (desc),
      .i_desc_ready   (i_desc_ready),
      .i_hb_free      (i_hb_free),
      .i_cb_rd_en     (i_cb_rd_en),
      .i_cb_rd_addr   (i_cb_rd_addr),
      .o_cb_rd_data   (),
      .o_est_beat     (est_beat),
      .o_est_first    (),
      .o_est_last     (est_last),
      .o_est_m_code   (),
      .i_est_valid    (i_est_valid),
      .i_est_metric   (i_est_metric),
      .i_est_ns       (i_est_ns),
      .i_est_nb       (i_est_nb)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Decoder and estimator contracts
  // ---------------------------------------------------------------------------
  // The decoder holds one codeword at a time, from its take to its free, and
  // reads counts only while it holds one. The estimate of a codeword arrives
  // before the next codeword completes.
  logic held_r;
  logic pending_r;
  logic take;
  logic cw_done;

  assign take    = desc_valid && i_desc_ready;
  assign cw_done = est_beat.valid && est_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst) begin
      held_r    <= 1'b0;
      pending_r <= 1'b0;
    end else begin
      if (take) held_r <= 1'b1;
      else if (i_hb_free) held_r <= 1'b0;
      if (cw_done) pending_r <= 1'b1;
      else if (i_est_valid) pending_r <= 1'b0;
    end
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!(i_desc_ready && held_r));
    assume (!i_hb_free || held_r);
    assume ((i_cb_rd_en == '0) || held_r);
    assume (!(cw_done && pending_r && !i_est_valid));
  end


  // ---------------------------------------------------------------------------
  // Helper invariants
  // ---------------------------------------------------------------------------
  // These tie the fill position to the half-buffer states, so that the
  // properties become inductive. Each is proved with the rest.
  // Beats in a segment: 263 or 262 symbols at M=16, and 1,050 bits at the other orders
  function automatic logic [11:0] segment_beats(input m_code_e m_code, input logic odd);
    case (m_code)
      M_16:    return odd ? 12'd524 : 12'd526;
      M_32:    return 12'd840;
      M_64:    return 12'd1400;
      default: return 12'd2400;
    endcase
  endfunction

  logic [HB_W-1:0] first_hb;
  logic [HB_W-1:0] second_hb;
  logic [HB_W-1:0] pend_hb;
  logic [HB_W-1:0] done_hb;
  logic [     2:0] live_halves;
  logic [     2:0] pend_halves;
  logic [     2:0] done_halves;
  logic            second_due;
  logic [HB_W-1:0] oldest_filling;

  assign first_hb = u_cwbuf.u_fill.first_hb_r;
  assign second_hb = u_cwbuf.u_fill.second_hb_r;
  assign pend_hb = u_cwbuf.u_alloc.pend_desc_r.hb;
  assign done_hb = u_cwbuf.u_fill.o_done_hb;
  assign live_halves = !u_cwbuf.u_fill.live_r ? 3'd0 : u_cwbuf.u_fill.second_r ? 3'd2 : 3'd1;
  assign pend_halves = !u_cwbuf.u_alloc.pend_r ? 3'd0
                     : u_cwbuf.u_alloc.pend_desc_r.two_half ? 3'd2 : 3'd1;
  assign done_halves = !u_cwbuf.u_fill.o_done ? 3'd0 : u_cwbuf.u_fill.o_done_two ? 3'd2 : 3'd1;
  assign oldest_filling = u_cwbuf.u_alloc.free_ptr_r
                        + HB_W'(u_cwbuf.u_alloc.decoding_count + u_cwbuf.u_alloc.full_count);
  assign second_due  = u_cwbuf.u_fill.two_r && u_cwbuf.u_fill.seg_r[3]
                     && !(u_cwbuf.u_fill.seg_r == 4'd8 && u_cwbuf.u_fill.seg_beat_r == '0);

  // Walk the codewords from the oldest: the second half of a pair is never
  // itself flagged as the first of a pair, and only the codeword being filled
  // may still lack its second half.
  logic walk_ok;

  always_comb begin
    logic [HB_W-1:0] pos;
    logic [     2:0] left;
    walk_ok = 1'b1;
    pos = u_cwbuf.u_alloc.free_ptr_r;
    left    = u_cwbuf.u_alloc.decoding_count + u_cwbuf.u_alloc.full_count
            + u_cwbuf.u_alloc.filling_count;
    for (int k = 0; k < HALF_BUFFERS; k++) begin
      if (left != '0) begin
        if (u_cwbuf.u_alloc.two_r[pos]) begin
          if (left == 3'd1) begin
            if (!(u_cwbuf.u_fill.live_r && pos == first_hb)) walk_ok = 1'b0;
            left = '0;
          end else begin
            if (u_cwbuf.u_alloc.two_r[pos+1'b1]) walk_ok = 1'b0;
            pos  = pos + 2'd2;
            left = left - 3'd2;
          end
        end else begin
          pos  = pos + 2'd1;
          left = left - 3'd1;
        end
      end
    end
  end

  a_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst) walk_ok);
  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    held_r == (u_cwbuf.u_alloc.decoding_count != '0));
  a_pending_mirror :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    (pending_r == u_cwbuf.u_alloc.pend_r) && (cw_done == u_cwbuf.u_fill.o_done));
  a_one_decoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    (u_cwbuf.u_alloc.decoding_count == '0) || (u_cwbuf.u_alloc.decoding_count
                                               == (u_cwbuf.u_alloc.two_r[u_cwbuf.u_alloc.free_ptr_r] ? 3'd2 : 3'd1)));
  a_filling_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    u_cwbuf.u_alloc.filling_count == live_halves + pend_halves + done_halves);
  a_live_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    !u_cwbuf.u_fill.live_r || (u_cwbuf.u_alloc.state_r[first_hb] == HB_FILLING
                               && u_cwbuf.u_alloc.alloc_ptr_r == first_hb + HB_W'(live_halves)));
  a_live_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    !u_cwbuf.u_fill.live_r || ((u_cwbuf.u_alloc.two_r[first_hb] == u_cwbuf.u_fill.two_r)
                               && (!u_cwbuf.u_fill.second_r || !u_cwbuf.u_alloc.two_r[second_hb])));
  a_live_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    !(u_cwbuf.u_fill.live_r && (u_cwbuf.u_fill.cw_first || u_cwbuf.u_fill.dropping_r
                                 || !u_cwbuf.u_fill.active_r)));
  a_live_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    !u_cwbuf.u_fill.second_r || (u_cwbuf.u_fill.live_r && second_hb == first_hb + 1'b1));
  a_second_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    u_cwbuf.u_fill.second_r == (u_cwbuf.u_fill.live_r && second_due));
  a_second_only_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    !u_cwbuf.u_fill.second_r || u_cwbuf.u_fill.two_r);
  a_pend_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    !u_cwbuf.u_alloc.pend_r || (u_cwbuf.u_alloc.state_r[pend_hb] == HB_FILLING
                                && u_cwbuf.u_alloc.two_r[pend_hb] == u_cwbuf.u_alloc.pend_desc_r.two_half));
  a_done_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    !u_cwbuf.u_fill.o_done || (u_cwbuf.u_alloc.state_r[done_hb] == HB_FILLING
                               && u_cwbuf.u_alloc.two_r[done_hb] == u_cwbuf.u_fill.o_done_two));
  a_pend_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    !u_cwbuf.u_alloc.pend_r || (pend_hb == oldest_filling));
  a_done_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    !u_cwbuf.u_fill.o_done || (done_hb == oldest_filling + HB_W'(pend_halves)));
  a_live_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    !u_cwbuf.u_fill.live_r || (first_hb == oldest_filling + HB_W'(pend_halves + done_halves)));
  a_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    u_cwbuf.u_fill.seg_beat_r < segment_beats(
      u_cwbuf.u_fill.mode_r.m_code, u_cwbuf.u_fill.seg_r[0]
  ));
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    int'(u_cwbuf.u_fill.word_addr_r) < cb_half_depth(
      MAX_M
  ));
  a_write_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst)
    !u_cwbuf.u_fill.o_wr_en
    || (u_cwbuf.u_alloc.state_r[u_cwbuf.u_fill.o_wr_hb] inside {HB_FILLING, HB_FREE}));

endmodule
