// =============================================================================
// cpd_cwbuf_fill.sv : payload position, half-buffer claims and word writes
// =============================================================================

module cpd_cwbuf_fill
  import cpd_pkg::*;
#(
    parameter int MAX_M      = 128,
    parameter int RAM_ADDR_W = $clog2(cb_half_depth(MAX_M))
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_srst,
    // Framing flag sym_first is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t                         i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_abort,
    input  logic                          i_start,
    input  mode_t                         i_mode,
    input  logic    [    BURST_NUM_W-1:0] i_burst_num,
    // Allocator
    output logic                          o_claim,
    output logic                          o_claim_two,
    input  logic                          i_claim_ok,
    input  logic    [           HB_W-1:0] i_claim_hb,
    output logic                          o_release,
    output logic    [           HB_W-1:0] o_release_hb,
    output logic                          o_release_two,
    output logic                          o_done,
    output logic    [           HB_W-1:0] o_done_hb,
    output logic                          o_done_two,
    output m_code_e                       o_done_m_code,
    output rate_e                         o_done_rate,
    output logic    [    BURST_NUM_W-1:0] o_done_burst_num,
    output logic    [     CW_COUNT_W-1:0] o_done_cw_num,
    // RAM writes
    output logic                          o_wr_en,
    output logic    [           HB_W-1:0] o_wr_hb,
    output logic    [$clog2(ENGINES)-1:0] o_wr_ram,
    output logic    [     RAM_ADDR_W-1:0] o_wr_addr,
    output logic    [      CB_WORD_W-1:0] o_wr_data,
    // Burst progress
    output logic                          o_cw_accept,
    output logic    [    BURST_NUM_W-1:0] o_cw_burst_num,
    output logic    [     CW_COUNT_W-1:0] o_cw_num,
    output logic                          o_drop,
    output logic    [     CW_COUNT_W-1:0] o_drop_cw_num,
    output logic                          o_burst_done,
    output logic    [     CW_COUNT_W-1:0] o_cw_index,
    // Channel estimate
    output beat_t                         o_est_beat,
    output logic                          o_est_first,
    output logic                          o_est_last,
    output m_code_e                       o_est_m_code
);

  localparam int HALF_DEPTH = cb_half_depth(MAX_M);
  localparam int SEG_W = $clog2(ENGINES);
  localparam int SEG_BEAT_W = 12;
  localparam int QUARTER_W = CB_WORD_W / 4;

  typedef logic [SEG_BEAT_W-1:0] seg_beats_t;

  // Beats in a segment, the even and odd ones differing only at M=16
  function automatic seg_beats_t seg_beats(input m_code_e m_code, input logic odd);
    case (m_code)
      M_16:    return odd ? seg_beats_t'(524) : seg_beats_t'(526);
      M_32:    return seg_beats_t'(840);
      M_64:    return seg_beats_t'(1400);
      default: return seg_beats_t'(2400);
    endcase
  endfunction

  function automatic logic needs_two(input m_code_e m_code);
    return (MAX_M == 64) ? (m_code != M_16) : (m_code == M_64 || m_code == M_128);
  endfunction

  // ---------------------------------------------------------------------------
  // Payload position
  // ---------------------------------------------------------------------------
  logic                    active_r;
  logic                    dropping_r;
  logic                    live_r;
  logic                    second_r;
  mode_t                   mode_r;
  logic                    two_r;
  logic  [BURST_NUM_W-1:0] burst_r;
  logic  [ CW_COUNT_W-1:0] cw_r;
  logic  [      SEG_W-1:0] seg_r;
  logic  [ SEG_BEAT_W-1:0] seg_beat_r;
  logic  [ RAM_ADDR_W-1:0] word_addr_r;
  logic                    word_high_r;
  logic  [       HB_W-1:0] first_hb_r;
  logic  [       HB_W-1:0] second_hb_r;

  logic                    payload;
  logic  [            1:0] quarter;
  logic                    seg_last;
  logic                    cw_first;
  logic                    cw_last;
  logic                    burst_last;
  logic                    second_first;
  logic                    live_now;
  logic                    drop_now;
  logic                    stop_now;
  logic  [       HB_W-1:0] write_hb;

  // A start or an abort takes the cycle from a payload beat. The beat then
  // claims nothing, so the release covers exactly the halves already held,
  // and a second-half claim due in that beat is never left filling.
  assign stop_now     = i_abort || i_start;
  assign payload      = active_r && !stop_now && i_beat.valid && (i_beat.field == FIELD_PAYLOAD);
  assign quarter      = seg_beat_r[1:0];
  assign seg_last     = (seg_beat_r == seg_beats(mode_r.m_code, seg_r[0]) - 1'b1);
  assign cw_first     = (seg_r == '0) && (seg_beat_r == '0);
  assign cw_last      = (seg_r == SEG_W'(ENGINES - 1)) && seg_last;
  assign burst_last   = cw_last && (cw_r == mode_r.count_minus1);
  assign second_first = two_r && (seg_r == SEG_W'(ENGINES / 2)) && (seg_beat_r == '0);

  // Claims of the first half at the first beat and of the second at segment 8
  always_comb begin
    o_claim       = 1'b0;
    o_claim_two   = two_r;
    o_release     = 1'b0;
    o_release_hb  = first_hb_r;
    o_release_two = second_r;
    live_now      = live_r;
    drop_now      = 1'b0;
    if (payload && !dropping_r) begin
      if (cw_first) begin
        o_claim  = 1'b1;
        live_now = i_claim_ok;
        drop_now = !i_claim_ok;
      end else if (second_first && live_r) begin
        o_claim       = 1'b1;
        o_claim_two   = 1'b0;
        live_now      = i_claim_ok;
        drop_now      = !i_claim_ok;
        o_release     = !i_claim_ok;
        o_release_two = 1'b0;
      end
    end
    if ((i_abort || i_start) && live_r) begin
      o_release = 1'b1;
    end
  end

  assign write_hb = !(two_r && seg_r[SEG_W-1]) ? (cw_first ? i_claim_hb : first_hb_r)
                  : (second_first ? i_claim_hb : second_hb_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      active_r    <= 1'b0;
      dropping_r  <= 1'b0;
      live_r      <= 1'b0;
      second_r    <= 1'b0;
      cw_r        <= '0;
      seg_r       <= '0;
      seg_beat_r  <= '0;
      word_addr_r <= '0;
      word_high_r <= 1'b0;
      o_cw_index  <= '0;
    end else if (i_start || i_abort) begin
      active_r    <= i_start;
      dropping_r  <= 1'b0;
      live_r      <= 1'b0;
      second_r    <= 1'b0;
      cw_r        <= '0;
      seg_r       <= '0;
      seg_beat_r  <= '0;
      word_addr_r <= '0;
      word_high_r <= 1'b0;
      if (i_start) o_cw_index <= '0;
    end else if (payload) begin
      live_r     <= live_now && !cw_last;
      dropping_r <= (dropping_r || drop_now) && !burst_last;
      if (second_first && live_now) second_r <= 1'b1;
      if (cw_last) second_r <= 1'b0;

      seg_beat_r <= seg_beat_r + 1'b1;
      if (quarter == 2'd3) begin
        if (word_addr_r == RAM_ADDR_W'(HALF_DEPTH - 1)) begin
          word_addr_r <= '0;
          word_high_r <= 1'b1;
        end else begin
          word_addr_r <= word_addr_r + 1'b1;
        end
      end
      if (seg_last) begin
        seg_beat_r  <= '0;
        word_addr_r <= '0;
        word_high_r <= 1'b0;
        seg_r       <= seg_r + 1'b1;
      end
      if (cw_last) begin
        cw_r       <= cw_r + 1'b1;
        o_cw_index <= cw_r + 1'b1;
      end
      if (burst_last) begin
        active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mode_r  <= i_mode;
      two_r   <= needs_two(i_mode.m_code);
      burst_r <= i_burst_num;
    end
    if (o_claim && i_claim_ok) begin
      if (cw_first) first_hb_r <= i_claim_hb;
      else second_hb_r <= i_claim_hb;
    end
  end

  // ---------------------------------------------------------------------------
  // Word packing and writes
  // ---------------------------------------------------------------------------
  logic [3*QUARTER_W-1:0] word_r;
  logic                   write_beat;

  assign write_beat = payload && !dropping_r && live_now;

  always_ff @(posedge i_clk) begin
    if (write_beat) begin
      word_r[quarter*QUARTER_W+:QUARTER_W] <= i_beat.count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_wr_en <= 1'b0;
    end else begin
      o_wr_en <= write_beat && (quarter == 2'd3 || seg_last);
    end
  end

  // Unused quarters of a short last word are zero
  always_ff @(posedge i_clk) begin
    if (write_beat) begin
      o_wr_hb   <= write_hb;
      o_wr_ram  <= two_r ? {seg_r[SEG_W-2:0], word_high_r} : seg_r;
      o_wr_addr <= word_addr_r;
      case (quarter)
        2'd0:    o_wr_data <= {{(3 * QUARTER_W) {1'b0}}, i_beat.count};
        2'd1:    o_wr_data <= {{(2 * QUARTER_W) {1'b0}}, i_beat.count, word_r[QUARTER_W-1:0]};
        2'd2:    o_wr_data <= {{QUARTER_W{1'b0}}, i_beat.count, word_r[2*QUARTER_W-1:0]};
        default: o_wr_data <= {i_beat.count, word_r};
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Acceptance, drops and estimate beats
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_cw_accept      <= 1'b0;
      o_drop           <= 1'b0;
      o_burst_done     <= 1'b0;
      o_done           <= 1'b0;
      o_est_beat.valid <= 1'b0;
    end else begin
      o_cw_accept      <= write_beat && cw_last;
      o_done           <= write_beat && cw_last;
      o_drop           <= drop_now;
      o_burst_done     <= payload && burst_last;
      o_est_beat.valid <= write_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (payload) begin
      o_cw_num             <= cw_r;
      o_cw_burst_num       <= burst_r;
      o_drop_cw_num        <= cw_r;
      o_done_hb            <= first_hb_r;
      o_done_two           <= two_r;
      o_done_m_code        <= mode_r.m_code;
      o_done_rate          <= mode_r.rate;
      o_done_burst_num     <= burst_r;
      o_done_cw_num        <= cw_r;
      o_est_first          <= cw_first;
      o_est_last           <= cw_last;
      o_est_m_code         <= mode_r.m_code;
      o_est_beat.count     <= i_beat.count;
      o_est_beat.sym_first <= i_beat.sym_first;
      o_est_beat.sym_last  <= i_beat.sym_last;
      o_est_beat.field     <= i_beat.field;
      o_est_beat.guard_sum <= i_beat.guard_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Single-expression properties, also proved by make formal. The second
  // half is claimed only by a codeword that holds the half before it.
  a_second_claim_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    !(o_claim && !cw_first) || (two_r && live_r && (i_claim_hb == first_hb_r + 1'b1)));
  a_write_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) !write_beat || live_now);
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    !(o_release && o_claim && i_claim_ok));
  a_no_claim_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) !(o_claim && stop_now));
  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    !o_wr_en || (int'(o_wr_addr) < HALF_DEPTH));

`ifndef FORMAL
  // Input contract of cpd_ingest, not checked by the formal harness
  a_symbol_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    (payload && cw_first) |-> i_beat.sym_first);
`endif
`endif

endmodule
