// =============================================================================
// cpd_fpc_cent.sv : dark offsets, spot centroid and ratios
// =============================================================================

module cpd_fpc_cent
  import cpd_fpc_pkg::*;
  import cpd_fpc_seed_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  fpc_cfg_t  i_cfg,
    // tick from the front
    input  logic      i_tick_valid,
    input  fpc_tick_t i_tick,
    // centroid
    output logic      o_valid,
    output fpc_cent_t o_cent
);

  // ---------------------------------------------------------------------------
  // Step schedule
  // ---------------------------------------------------------------------------
  // The multiplier takes its operands at the end of a step and gives the
  // product three steps later.
  localparam int COUNT_W = 5;
  localparam int STEP_DARK = 1;
  localparam int STEP_PAIRS = 2;
  localparam int STEP_SIGMA = 3;
  localparam int STEP_NORM = 4;
  localparam int STEP_SEED = 5;
  localparam int STEP_NEWTON = 8;
  localparam int STEP_RECIP = 11;
  localparam int STEP_Y_IN = 12;
  localparam int STEP_X_OUT = 14;
  localparam int STEP_Y_OUT = 15;
  localparam int STEP_LAST = 16;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int PAIR_W = SUM_W + 1;
  localparam int LEAD_W = 5;
  localparam int RSHIFT_W = 6;
  localparam int MUL_A_W = 32;
  localparam int MUL_B_W = MANT_W + 1;
  localparam int MUL_SPLIT = 12;
  localparam int PART_W = MUL_A_W + MUL_B_W - MUL_SPLIT;
  localparam int PROD_W = MUL_A_W + MUL_B_W;
  localparam int NEWTON_W = 36;
  localparam int QUOT_W = RATIO_W + 4;

  localparam logic [RSHIFT_W-1:0] RSHIFT_BASE = RSHIFT_W'(SIGMA_W + 3);
  localparam logic signed [RATIO_W-1:0] RATIO_MAX = {1'b0, {(RATIO_W - 1) {1'b1}}};
  localparam logic signed [RATIO_W-1:0] RATIO_MIN = {1'b1, {(RATIO_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                                  run_r;
  logic        [ COUNT_W-1:0]            step_r;
  logic                                  valid_r;
  fpc_cent_t                             cent_r;

  logic                                  timeout_r;
  logic        [         3:0][SUM_W-1:0] sums_r;
  logic        [         3:0][SUM_W-1:0] quad_r;
  logic        [  PAIR_W-1:0]            sum_ad_r;
  logic        [  PAIR_W-1:0]            sum_bc_r;
  logic        [  PAIR_W-1:0]            sum_ab_r;
  logic        [  PAIR_W-1:0]            sum_cd_r;
  logic        [ SIGMA_W-1:0]            sigma_r;
  logic signed [  DIFF_W-1:0]            diff_x_r;
  logic signed [  DIFF_W-1:0]            diff_y_r;
  logic                                  dark_r;
  logic        [  LEAD_W-1:0]            lead_zeros_r;
  logic        [  MANT_W-1:0]            mant_r;
  logic        [  SEED_W-1:0]            seed_r;
  logic signed [  QUOT_W-1:0]            quot_x_r;
  logic signed [  QUOT_W-1:0]            quot_y_r;
  logic signed [ RATIO_W-1:0]            ratio_x_r;

  logic signed [ MUL_A_W-1:0]            mul_a_r;
  logic signed [ MUL_B_W-1:0]            mul_b_r;
  logic signed [  PART_W-1:0]            part_lo_r;
  logic signed [  PART_W-1:0]            part_hi_r;
  logic signed [  PROD_W-1:0]            product_r;

  logic        [         3:0][SUM_W-1:0] quad;
  logic        [  LEAD_W-1:0]            lead_zeros;
  logic        [  MANT_W-1:0]            mant;
  logic        [  SEED_W-1:0]            seed;
  logic        [  MANT_W-1:0]            newton;
  logic        [ RECIP_W-1:0]            recip;
  logic        [RSHIFT_W-1:0]            ratio_shift;
  logic signed [  QUOT_W-1:0]            quot;
  logic signed [ RATIO_W-1:0]            ratio_x;
  logic signed [ RATIO_W-1:0]            ratio_y;
  logic        [ STEP_LAST:0]            at_step;

  // ---------------------------------------------------------------------------
  // Step counter
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= 1'b0;
      step_r <= '0;
    end else if (i_tick_valid) begin
      run_r  <= 1'b1;
      step_r <= COUNT_W'(1);
    end else if (run_r) begin
      run_r  <= step_r != COUNT_W'(STEP_LAST);
      step_r <= step_r + COUNT_W'(1);
    end
  end

  always_comb begin
    for (int step = 0; step <= STEP_LAST; step++) begin
      at_step[step] = run_r && (step_r == COUNT_W'(step));
    end
  end

  // ---------------------------------------------------------------------------
  // Tick and dark offsets
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_tick_valid) begin
      timeout_r <= i_tick.timeout;
      sums_r    <= i_tick.sums;
    end
  end

  always_comb begin
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      quad[quadrant] = (sums_r[quadrant] > i_cfg.dark[quadrant]) ?
          sums_r[quadrant] - i_cfg.dark[quadrant] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_step[STEP_DARK]) quad_r <= quad;
  end

  // ---------------------------------------------------------------------------
  // Sum and differences
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (at_step[STEP_PAIRS]) begin
      sum_ad_r <= PAIR_W'(quad_r[0]) + PAIR_W'(quad_r[3]);
      sum_bc_r <= PAIR_W'(quad_r[1]) + PAIR_W'(quad_r[2]);
      sum_ab_r <= PAIR_W'(quad_r[0]) + PAIR_W'(quad_r[1]);
      sum_cd_r <= PAIR_W'(quad_r[2]) + PAIR_W'(quad_r[3]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_step[STEP_SIGMA]) begin
      sigma_r  <= SIGMA_W'(sum_ad_r) + SIGMA_W'(sum_bc_r);
      diff_x_r <= $signed(DIFF_W'(sum_ad_r)) - $signed(DIFF_W'(sum_bc_r));
      diff_y_r <= $signed(DIFF_W'(sum_ab_r)) - $signed(DIFF_W'(sum_cd_r));
    end
  end

  // ---------------------------------------------------------------------------
  // Dark decision and normalization
  // ---------------------------------------------------------------------------
  always_comb begin
    lead_zeros = LEAD_W'(SIGMA_W - 1);
    for (int bit_index = 0; bit_index < SIGMA_W; bit_index++) begin
      if (sigma_r[bit_index]) lead_zeros = LEAD_W'(SIGMA_W - 1 - bit_index);
    end
  end

  assign mant = MANT_W'((sigma_r << lead_zeros) >> (SIGMA_W - MANT_W));

  always_ff @(posedge i_clk) begin
    if (at_step[STEP_NORM]) begin
      dark_r       <= timeout_r || (sigma_r < i_cfg.sig_min);
      lead_zeros_r <= lead_zeros;
      mant_r       <= mant;
    end
  end

  // ---------------------------------------------------------------------------
  // Reciprocal
  // ---------------------------------------------------------------------------
  // r = (S * u + 2^14) >> 15 with u = (2^36 - m * S) >> 12, one Newton step
  // from the seed S. m * S lies below 2^36, so the difference never wraps.
  assign seed   = fpc_seed(mant_r[MANT_W-2-:SEED_IDX_W]);
  assign newton = MANT_W'((NEWTON_W'(0) - NEWTON_W'(product_r)) >> 12);
  assign recip  = RECIP_W'((NEWTON_W'(product_r) + NEWTON_W'(2 ** 14)) >> 15);

  always_ff @(posedge i_clk) begin
    if (at_step[STEP_SEED]) seed_r <= seed;
  end

  // ---------------------------------------------------------------------------
  // Multiplier
  // ---------------------------------------------------------------------------
  // Shared by m * S, S * u, X * r and Y * r in that order. The product is
  // split into two partial products across the first register stage.
  always_ff @(posedge i_clk) begin
    if (at_step[STEP_SEED]) begin
      mul_a_r <= MUL_A_W'(seed);
      mul_b_r <= MUL_B_W'(mant_r);
    end else if (at_step[STEP_NEWTON]) begin
      mul_a_r <= MUL_A_W'(seed_r);
      mul_b_r <= MUL_B_W'(newton);
    end else if (at_step[STEP_RECIP]) begin
      mul_a_r <= MUL_A_W'(diff_x_r);
      mul_b_r <= MUL_B_W'(recip);
    end else if (at_step[STEP_Y_IN]) begin
      mul_a_r <= MUL_A_W'(diff_y_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_r) begin
      part_lo_r <= PART_W'(mul_a_r) * PART_W'($signed({1'b0, mul_b_r[MUL_SPLIT-1:0]}));
      part_hi_r <= PART_W'(mul_a_r) * PART_W'($signed(mul_b_r[MUL_B_W-1:MUL_SPLIT]));
      product_r <= (PROD_W'(part_hi_r) <<< MUL_SPLIT) + PROD_W'(part_lo_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Ratios
  // ---------------------------------------------------------------------------
  // The rounding of (P + 2^(p+4)) >>> (p+5) is done as ((P >>> (p+4)) + 1)
  // >>> 1, which is equal and keeps the wide product out of an adder.
  assign ratio_shift = RSHIFT_BASE - RSHIFT_W'(lead_zeros_r);
  assign quot = QUOT_W'(product_r >>> ratio_shift);

  always_ff @(posedge i_clk) begin
    if (at_step[STEP_X_OUT]) quot_x_r <= quot;
    if (at_step[STEP_Y_OUT]) quot_y_r <= quot;
  end

  function automatic logic signed [RATIO_W-1:0] round_sat(input logic signed [QUOT_W-1:0] value);
    logic signed [QUOT_W-1:0] rounded;
    rounded = (value + QUOT_W'(1)) >>> 1;
    if (rounded > QUOT_W'(RATIO_MAX)) return RATIO_MAX;
    if (rounded < QUOT_W'(RATIO_MIN)) return RATIO_MIN;
    return RATIO_W'(rounded);
  endfunction

  assign ratio_x = round_sat(quot_x_r);
  assign ratio_y = round_sat(quot_y_r);

  always_ff @(posedge i_clk) begin
    if (at_step[STEP_Y_OUT]) ratio_x_r <= ratio_x;
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      cent_r  <= '0;
    end else begin
      valid_r <= at_step[STEP_LAST];
      if (at_step[STEP_LAST]) begin
        cent_r.timeout <= timeout_r;
        cent_r.dark    <= dark_r;
        cent_r.sigma   <= timeout_r ? '0 : sigma_r;
        cent_r.ex      <= dark_r ? '0 : ratio_x_r;
        cent_r.ey      <= dark_r ? '0 : ratio_y;
      end
    end
  end

  assign o_valid = valid_r;
  assign o_cent  = cent_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Single-expression properties, also provable by SymbiYosys
  a_tick_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_tick_valid || !run_r);
  a_valid_at_last_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || $past(at_step[STEP_LAST]));
  a_step_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !run_r || (step_r != '0 && step_r <= COUNT_W'(STEP_LAST)));
  a_timeout_dark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_cent.timeout || (o_cent.dark && o_cent.sigma == '0));
  a_dark_no_ratio :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_cent.dark || (o_cent.ex == '0 && o_cent.ey == '0));
  a_light_sigma_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_valid || o_cent.dark || o_cent.sigma >= SIGMA_W'(SIG_MIN_MIN));
  a_sign_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_valid || !((o_cent.ex > 0 && diff_x_r <= 0) || (o_cent.ex < 0 && diff_x_r >= 0)));
  a_sign_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_valid || !((o_cent.ey > 0 && diff_y_r <= 0) || (o_cent.ey < 0 && diff_y_r >= 0)));
  // X = -sum gives -32,768, or -32,767 where the reciprocal lies just below
  // 2^43 / m, as it does for a sum that is a power of two.
  logic signed [DIFF_W-1:0] sigma_signed;
  assign sigma_signed = $signed(DIFF_W'(sigma_r));

  a_full_scale_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_valid || o_cent.dark || diff_x_r != sigma_signed || o_cent.ex == RATIO_MAX);
  a_full_scale_neg_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_valid || o_cent.dark || diff_x_r != -sigma_signed || o_cent.ex <= RATIO_MIN + 1);
  a_full_scale_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_valid || o_cent.dark || diff_y_r != sigma_signed || o_cent.ey == RATIO_MAX);
  a_full_scale_neg_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_valid || o_cent.dark || diff_y_r != -sigma_signed || o_cent.ey <= RATIO_MIN + 1);

  // One result for each tick, at its step
  a_valid_per_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tick_valid |-> ##(STEP_LAST + 1) o_valid);
`endif

endmodule
