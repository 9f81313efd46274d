// =============================================================================
// cpd_fpc_drive.sv : drive stage of one axis, slew then clamp
// =============================================================================

module cpd_fpc_drive
  import cpd_fpc_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [DRIVE_W-1:0] i_target,
    input  fpc_limit_t                i_limit,
    input  logic        [ SLEW_W-1:0] i_slew,
    output logic signed [DRIVE_W-1:0] o_word,
    output logic                      o_over_hi,
    output logic                      o_under_lo
);

  localparam int BOUND_W = DRIVE_W + 2;

  logic                      start_r;
  logic                      slewed_r;
  logic signed [DRIVE_W-1:0] target_r;
  logic signed [BOUND_W-1:0] bound_lo_r;
  logic signed [BOUND_W-1:0] bound_hi_r;
  logic signed [DRIVE_W-1:0] lo_r;
  logic signed [DRIVE_W-1:0] hi_r;
  logic        [ SLEW_W-1:0] slew_r;

  logic signed [DRIVE_W-1:0] slew_word_r;
  logic                      over_r;
  logic                      under_r;

  // Word of the tick with the limits and slew bound it was formed under
  logic signed [DRIVE_W-1:0] word_r;
  logic signed [DRIVE_W-1:0] prev_r;
  logic signed [DRIVE_W-1:0] word_lo_r;
  logic signed [DRIVE_W-1:0] word_hi_r;
  logic        [ SLEW_W-1:0] word_slew_r;
  logic                      over_hi_r;
  logic                      under_lo_r;

  logic signed [BOUND_W-1:0] target_wide;
  logic signed [BOUND_W-1:0] slew_wide;
  logic signed [BOUND_W-1:0] raised;
  logic signed [BOUND_W-1:0] slewed;
  logic signed [DRIVE_W-1:0] raised_word;
  logic signed [DRIVE_W-1:0] clamped;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r  <= 1'b0;
      slewed_r <= 1'b0;
    end else begin
      start_r  <= i_valid;
      slewed_r <= start_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Target, slew window and the tick's limits
  // ---------------------------------------------------------------------------
  assign slew_wide = $signed({2'b00, i_slew});

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      target_r   <= i_target;
      bound_lo_r <= BOUND_W'(word_r) - slew_wide;
      bound_hi_r <= BOUND_W'(word_r) + slew_wide;
      lo_r       <= $signed(i_limit.lo);
      hi_r       <= $signed(i_limit.hi);
      slew_r     <= i_slew;
    end
  end

  // ---------------------------------------------------------------------------
  // Slew against the last word
  // ---------------------------------------------------------------------------
  // The slewed value lies between the target and the last word, so it always
  // fits a drive word.
  assign target_wide = BOUND_W'(target_r);
  assign raised      = (target_wide < bound_lo_r) ? bound_lo_r : target_wide;
  assign slewed      = (raised > bound_hi_r) ? bound_hi_r : raised;

  always_ff @(posedge i_clk) begin
    if (start_r) begin
      slew_word_r <= DRIVE_W'(slewed);
      over_r      <= target_r > hi_r;
      under_r     <= target_r < lo_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Clamp
  // ---------------------------------------------------------------------------
  assign raised_word = (slew_word_r < lo_r) ? lo_r : slew_word_r;
  assign clamped     = (raised_word > hi_r) ? hi_r : raised_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r      <= '0;
      prev_r      <= '0;
      word_lo_r   <= DRIVE_MIN;
      word_hi_r   <= DRIVE_MAX;
      word_slew_r <= '1;
      over_hi_r   <= 1'b0;
      under_lo_r  <= 1'b0;
    end else if (slewed_r) begin
      word_r      <= clamped;
      prev_r      <= word_r;
      word_lo_r   <= lo_r;
      word_hi_r   <= hi_r;
      word_slew_r <= slew_r;
      over_hi_r   <= over_r;
      under_lo_r  <= under_r;
    end
  end

  assign o_word     = word_r;
  assign o_over_hi  = over_hi_r;
  assign o_under_lo = under_lo_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic signed [DRIVE_W:0] step;
  logic        [DRIVE_W:0] step_abs;
  logic                    prev_outside;

  assign step         = (DRIVE_W + 1)'(word_r) - (DRIVE_W + 1)'(prev_r);
  assign step_abs     = step[DRIVE_W] ? -step : step;
  assign prev_outside = (prev_r < word_lo_r) || (prev_r > word_hi_r);

  // Single-expression properties, also for the formal proofs. Every word
  // lies within the limits of its own tick, or equals HI when LO > HI. It
  // moves at most SLEW from the word before, unless the clamp moved it onto
  // a limit from a last word outside the tick's limits.
  a_word_in_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (word_lo_r > word_hi_r) ? (word_r == word_hi_r) : (word_lo_r <= word_r && word_r <= word_hi_r));
  a_slew_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_abs <= (DRIVE_W + 1)'(word_slew_r))
    || (prev_outside && (word_r == word_lo_r || word_r == word_hi_r)));
  a_one_word_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && (start_r || slewed_r)));
`endif

endmodule
