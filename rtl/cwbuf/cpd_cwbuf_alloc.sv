// =============================================================================
// cpd_cwbuf_alloc.sv : half-buffer states, ring pointers and descriptors
// =============================================================================

module cpd_cwbuf_alloc
  import cpd_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_srst,
    // Fill side
    input  logic                             i_claim,
    input  logic                             i_claim_two,
    output logic                             o_claim_ok,
    output logic          [        HB_W-1:0] o_claim_hb,
    input  logic                             i_release,
    input  logic          [        HB_W-1:0] i_release_hb,
    input  logic                             i_release_two,
    input  logic                             i_done,
    input  logic          [        HB_W-1:0] i_done_hb,
    input  logic                             i_done_two,
    input  m_code_e                          i_done_m_code,
    input  rate_e                            i_done_rate,
    input  logic          [ BURST_NUM_W-1:0] i_done_burst_num,
    input  logic          [  CW_COUNT_W-1:0] i_done_cw_num,
    // Channel estimate
    input  logic                             i_est_valid,
    input  metric_table_t                    i_est_metric,
    input  logic          [       EST_W-1:0] i_est_ns,
    input  logic          [       EST_W-1:0] i_est_nb,
    // Decoder side
    output logic                             o_desc_valid,
    output cw_desc_t                         o_desc,
    input  logic                             i_desc_ready,
    input  logic                             i_hb_free,
    output logic          [        HB_W-1:0] o_rd_hb,
    output logic                             o_rd_two,
    // Status
    output hb_state_e     [HALF_BUFFERS-1:0] o_hb_state
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  hb_state_e [HALF_BUFFERS-1:0] state_r;
  hb_state_e [HALF_BUFFERS-1:0] state_nxt;
  logic      [HALF_BUFFERS-1:0] two_r;
  logic      [HALF_BUFFERS-1:0] two_nxt;
  logic      [        HB_W-1:0] alloc_ptr_r;
  logic      [        HB_W-1:0] alloc_ptr_nxt;
  logic      [        HB_W-1:0] desc_ptr_r;
  logic      [        HB_W-1:0] desc_ptr_nxt;
  logic      [        HB_W-1:0] free_ptr_r;
  logic      [        HB_W-1:0] free_ptr_nxt;
  logic                         pend_r;
  logic                         pend_nxt;
  cw_desc_t                     pend_desc_r;
  cw_desc_t                     desc_r        [HALF_BUFFERS];
  logic      [HALF_BUFFERS-1:0] freeing;
  logic                         take;

  assign take         = o_desc_valid && i_desc_ready;
  assign o_desc_valid = !i_srst && (state_r[desc_ptr_r] == HB_FULL);
  assign o_desc       = desc_r[desc_ptr_r];
  assign o_claim_hb   = alloc_ptr_r;
  assign o_hb_state   = state_r;

  always_comb begin
    freeing = '0;
    if (i_hb_free) begin
      freeing[free_ptr_r] = 1'b1;
      if (two_r[free_ptr_r]) freeing[free_ptr_r+1'b1] = 1'b1;
    end
  end

  // A half freed in this cycle can be claimed in it
  assign o_claim_ok = (state_r[alloc_ptr_r] == HB_FREE) || freeing[alloc_ptr_r];

  // ---------------------------------------------------------------------------
  // Transitions
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt     = state_r;
    two_nxt       = two_r;
    alloc_ptr_nxt = alloc_ptr_r;
    desc_ptr_nxt  = desc_ptr_r;
    free_ptr_nxt  = free_ptr_r;
    pend_nxt      = pend_r;

    // Decoder frees the oldest codeword
    if (i_hb_free) begin
      for (int hb = 0; hb < HALF_BUFFERS; hb++) begin
        if (freeing[hb]) state_nxt[hb] = HB_FREE;
      end
      free_ptr_nxt = free_ptr_r + (two_r[free_ptr_r] ? HB_W'(2) : HB_W'(1));
    end

    // Decoder takes the next codeword
    if (take) begin
      state_nxt[desc_ptr_r] = HB_DECODING;
      if (two_r[desc_ptr_r]) state_nxt[desc_ptr_r+1'b1] = HB_DECODING;
      desc_ptr_nxt = desc_ptr_r + (two_r[desc_ptr_r] ? HB_W'(2) : HB_W'(1));
    end

    // Estimate completes the received codeword
    if (i_est_valid && pend_r) begin
      state_nxt[pend_desc_r.hb] = HB_FULL;
      if (pend_desc_r.two_half) state_nxt[pend_desc_r.hb+1'b1] = HB_FULL;
      pend_nxt = 1'b0;
    end

    if (i_done) begin
      pend_nxt = 1'b1;
    end

    if (i_claim && o_claim_ok) begin
      state_nxt[alloc_ptr_r] = HB_FILLING;
      two_nxt[alloc_ptr_r]   = i_claim_two;
      alloc_ptr_nxt          = alloc_ptr_r + 1'b1;
    end

    // Partial codeword returns its halves to the ring
    if (i_release) begin
      state_nxt[i_release_hb] = HB_FREE;
      if (i_release_two) state_nxt[i_release_hb+1'b1] = HB_FREE;
      alloc_ptr_nxt = i_release_hb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      state_r     <= {HALF_BUFFERS{HB_FREE}};
      two_r       <= '0;
      alloc_ptr_r <= '0;
      desc_ptr_r  <= '0;
      free_ptr_r  <= '0;
      pend_r      <= 1'b0;
      o_rd_hb     <= '0;
      o_rd_two    <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      two_r       <= two_nxt;
      alloc_ptr_r <= alloc_ptr_nxt;
      desc_ptr_r  <= desc_ptr_nxt;
      free_ptr_r  <= free_ptr_nxt;
      pend_r      <= pend_nxt;
      if (take) begin
        o_rd_hb  <= desc_ptr_r;
        o_rd_two <= two_r[desc_ptr_r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_done) begin
      pend_desc_r.hb        <= i_done_hb;
      pend_desc_r.two_half  <= i_done_two;
      pend_desc_r.m_code    <= i_done_m_code;
      pend_desc_r.rate      <= i_done_rate;
      pend_desc_r.burst_num <= i_done_burst_num;
      pend_desc_r.cw_num    <= i_done_cw_num;
      pend_desc_r.metric    <= '0;
      pend_desc_r.ns        <= '0;
      pend_desc_r.nb        <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_est_valid && pend_r) begin
      desc_r[pend_desc_r.hb]        <= pend_desc_r;
      desc_r[pend_desc_r.hb].metric <= i_est_metric;
      desc_r[pend_desc_r.hb].ns     <= i_est_ns;
      desc_r[pend_desc_r.hb].nb     <= i_est_nb;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Single-expression properties, also proved by make formal. From the
  // oldest codeword on, the ring holds DECODING, FULL, FILLING and FREE
  // halves in that order, with the take and claim pointers at the borders.
  logic [2:0] decoding_count;
  logic [2:0] full_count;
  logic [2:0] filling_count;
  logic       ring_ok;
  logic       pairs_ok;

  always_comb begin
    decoding_count = '0;
    full_count     = '0;
    filling_count  = '0;
    for (int hb = 0; hb < HALF_BUFFERS; hb++) begin
      decoding_count = decoding_count + 3'(state_r[hb] == HB_DECODING);
      full_count     = full_count + 3'(state_r[hb] == HB_FULL);
      filling_count  = filling_count + 3'(state_r[hb] == HB_FILLING);
    end
  end

  always_comb begin
    ring_ok  = 1'b1;
    pairs_ok = 1'b1;
    for (int k = 0; k < HALF_BUFFERS; k++) begin
      hb_state_e expected;
      logic [HB_W-1:0] hb;
      hb = free_ptr_r + HB_W'(k);
      if (3'(k) < decoding_count) expected = HB_DECODING;
      else if (3'(k) < decoding_count + full_count) expected = HB_FULL;
      else if (3'(k) < decoding_count + full_count + filling_count) expected = HB_FILLING;
      else expected = HB_FREE;
      if (state_r[hb] != expected) ring_ok = 1'b0;
      if (two_r[hb] && (state_r[hb] == HB_FULL || state_r[hb] == HB_DECODING)
          && (state_r[hb+1'b1] != state_r[hb])) begin
        pairs_ok = 1'b0;
      end
    end
  end

  a_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) ring_ok);
  a_take_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    desc_ptr_r == free_ptr_r + HB_W'(decoding_count));
  a_claim_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    alloc_ptr_r == free_ptr_r + HB_W'(decoding_count + full_count + filling_count));
  a_pairs_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) pairs_ok);
  a_full_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    (full_count == '0) || o_desc_valid);
  a_free_decoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    !i_hb_free || (state_r[free_ptr_r] == HB_DECODING));
  a_release_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    !i_release || (state_r[i_release_hb] == HB_FILLING));
  a_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    !(i_claim && o_claim_ok) || (state_r[alloc_ptr_r] == HB_FREE || freeing[alloc_ptr_r]));
  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    (decoding_count == '0) || ((o_rd_hb == free_ptr_r) && (o_rd_two == two_r[free_ptr_r])));

`ifndef FORMAL
  a_done_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    i_done |-> !(pend_r && !i_est_valid));
  a_desc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_desc_valid && !i_desc_ready && !i_srst) |=> (o_desc_valid || i_srst));
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_desc_valid && !i_desc_ready && !i_srst) |=> (i_srst || $stable(
      o_desc
  )));
  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_desc_ready
  ) && !$isunknown(
      i_hb_free
  ));
`endif
`endif

endmodule
