// =============================================================================
// cpd_cwbuf_hdr.sv : burst header demodulation and decoding
// =============================================================================

module cpd_cwbuf_hdr
  import cpd_pkg::*;
#(
    parameter int MAX_M = 128
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_srst,
    // Framing flags other than the symbol ends are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t                   i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_abort,
    input  logic                    i_fm_en,
    input  mode_t                   i_fm_mode,
    output logic                    o_hdr_done,
    output logic                    o_hdr_ok,
    output logic                    o_hdr_corrected,
    output mode_t                   o_hdr_mode,
    output logic  [BURST_NUM_W-1:0] o_burst_num
);

  localparam int SYM_W = $clog2(HEADER_SYMS);
  localparam int REP_W = $clog2(HEADER_REPEAT);
  localparam int BIT_W = $clog2(HEADER_BITS);
  localparam int Z_W = COUNT_W + REP_W;
  localparam int INFO_W = 11;

  typedef logic [BIT_W-1:0] position_t;
  localparam position_t INFO_POS[INFO_W] = '{
      4'd3,
      4'd5,
      4'd6,
      4'd7,
      4'd9,
      4'd10,
      4'd11,
      4'd12,
      4'd13,
      4'd14,
      4'd15
  };

  // ---------------------------------------------------------------------------
  // Bit demodulation
  // ---------------------------------------------------------------------------
  logic                   header_beat;
  logic [      SYM_W-1:0] sym_count_r;
  logic [        Z_W-1:0] zero_sum_r;
  logic [        Z_W-1:0] one_sum_r;
  logic [        Z_W-1:0] zero_sum_nxt;
  logic [        Z_W-1:0] one_sum_nxt;
  logic [HEADER_BITS-1:0] bits_r;
  logic                   decide_r;

  assign header_beat  = i_beat.valid && (i_beat.field == FIELD_HEADER);
  assign zero_sum_nxt = zero_sum_r + (i_beat.sym_first ? Z_W'(i_beat.count[0]) : '0);
  assign one_sum_nxt  = one_sum_r + (i_beat.sym_last ? Z_W'(i_beat.count[0]) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      sym_count_r <= '0;
      zero_sum_r  <= '0;
      one_sum_r   <= '0;
      decide_r    <= 1'b0;
    end else begin
      decide_r <= 1'b0;

      // A forced start sends the next header straight after the abandoned
      // one, with no beat of another field between them, so the abort that
      // ends the old burst also restarts the symbol count.
      if (i_abort || (i_beat.valid && !header_beat)) begin
        sym_count_r <= '0;
        zero_sum_r  <= '0;
        one_sum_r   <= '0;
      end else if (header_beat) begin
        zero_sum_r <= zero_sum_nxt;
        one_sum_r  <= one_sum_nxt;
        if (i_beat.sym_last) begin
          sym_count_r <= sym_count_r + 1'b1;
          if (sym_count_r[REP_W-1:0] == '1) begin
            zero_sum_r <= '0;
            one_sum_r  <= '0;
          end
          decide_r <= (sym_count_r == '1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_beat && i_beat.sym_last && sym_count_r[REP_W-1:0] == '1) begin
      bits_r[sym_count_r[SYM_W-1:REP_W]] <= (one_sum_nxt > zero_sum_nxt);
    end
  end

  // ---------------------------------------------------------------------------
  // Extended Hamming decoding
  // ---------------------------------------------------------------------------
  logic  [      BIT_W-1:0] syndrome;
  logic                    parity;
  logic  [HEADER_BITS-1:0] fixed_bits;
  logic  [     INFO_W-1:0] info;
  mode_t                   decoded;
  logic                    uncorrectable;
  logic                    decoded_ok;
  logic                    forced_ok;

  always_comb begin
    syndrome = '0;
    for (int position = 1; position < HEADER_BITS; position++) begin
      if (bits_r[position]) syndrome = syndrome ^ BIT_W'(position);
    end
    parity        = ^bits_r;
    uncorrectable = !parity && (syndrome != '0);
    fixed_bits    = bits_r;
    if (parity) fixed_bits[syndrome] = !bits_r[syndrome];
    for (int index = 0; index < INFO_W; index++) begin
      info[index] = fixed_bits[INFO_POS[index]];
    end
    decoded.m_code       = m_code_e'(info[1:0]);
    decoded.rate         = rate_e'(info[3:2]);
    decoded.count_minus1 = info[10:4];
  end

  function automatic logic mode_usable(input m_code_e m_code, input rate_e rate);
    return (rate != RATE_RSV) && !(MAX_M == 64 && m_code == M_128);
  endfunction

  assign decoded_ok = !uncorrectable && mode_usable(decoded.m_code, decoded.rate);
  assign forced_ok  = mode_usable(i_fm_mode.m_code, i_fm_mode.rate);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_hdr_done <= 1'b0;
    end else begin
      o_hdr_done <= decide_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide_r) begin
      o_hdr_ok        <= i_fm_en ? forced_ok : decoded_ok;
      o_hdr_corrected <= !i_fm_en && parity;
      o_hdr_mode      <= i_fm_en ? i_fm_mode : decoded;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst numbers
  // ---------------------------------------------------------------------------
  logic [BURST_NUM_W-1:0] next_burst_r;

  // Only i_rst_n restarts the count, because a soft reset keeps counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_burst_r <= '0;
      o_burst_num  <= '0;
    end else if (decide_r && !i_srst) begin
      next_burst_r <= next_burst_r + 1'b1;
      o_burst_num  <= next_burst_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(o_hdr_done) || !o_hdr_done);

`ifndef FORMAL
  a_known_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_done |-> !$isunknown(o_hdr_ok));
`endif
`endif

endmodule
