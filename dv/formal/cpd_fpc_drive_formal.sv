// =============================================================================
// cpd_fpc_drive_formal.sv : drive stage limit and slew harness
// =============================================================================

module cpd_fpc_drive_formal
  import cpd_fpc_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input fpc_cfg_t  i_cfg,
    input logic      i_plan_valid,
    input fpc_plan_t i_plan,
    input fpc_cent_t i_cent,
    input logic      i_srst_clear
);

  localparam int LAW_LATENCY = STEP_DRIVE - STEP_LAW;
  localparam int STEP_TARGET = LAW_LATENCY - 3;
  localparam int AGE_W = $clog2(LAW_LATENCY + 1);
  localparam int STEP_W = DRIVE_W + 1;

  localparam logic [AGE_W-1:0] AGE_START = AGE_W'(STEP_TARGET + 1);
  localparam logic [AGE_W-1:0] AGE_SLEWED = AGE_W'(STEP_TARGET + 2);
  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(LAW_LATENCY);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic       drive_valid;
  fpc_drive_t drive;

  cpd_fpc_law u_law (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_plan_valid (i_plan_valid),
      .i_plan       (i_plan),
      .i_cent       (i_cent),
      .i_srst_clear (i_srst_clear),
      .o_drive_valid(drive_valid),
      .o_drive      (drive)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The mode unit gives a plan only while the law is idle, and the plan and
  // the active set hold while it runs. A soft reset is cleared only while
  // the engine is idle. Targets, limits and slew bounds are otherwise free,
  // LO > HI included.
  logic      [AGE_W-1:0] age_r;
  logic                  init_r;
  fpc_cfg_t              cfg_r;
  fpc_plan_t             plan_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    cfg_r  <= i_cfg;
    plan_r <= i_plan;
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (i_plan_valid) begin
      age_r <= AGE_W'(1);
    end else if (age_r == AGE_LAST) begin
      age_r <= '0;
    end else if (age_r != '0) begin
      age_r <= age_r + 1'b1;
    end
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!i_plan_valid || (age_r == '0));
    assume ((age_r == '0) || (i_cfg == cfg_r));
    assume ((age_r == '0) || (i_plan == plan_r));
    assume (!i_srst_clear || (!i_plan_valid && (age_r == '0)));
  end

  // The reachability run takes its targets from the plan, because a search
  // through the law's arithmetic over a whole tick does not finish.
`ifdef FPC_COVER
  always_comb begin
    assume (i_plan.target == TARGET_GIVEN);
  end
`endif

  // ---------------------------------------------------------------------------
  // Limits and slew bound of each tick, and the last word issued
  // ---------------------------------------------------------------------------
  fpc_limit_t [NUM_AXES-1:0]              tick_limit_r;
  logic       [  SLEW_W-1:0]              tick_slew_r;
  logic       [NUM_AXES-1:0][DRIVE_W-1:0] last_word_r;
  logic                                   ticked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_word_r <= '0;
      ticked_r    <= 1'b0;
    end else begin
      if (i_plan_valid) begin
        ticked_r <= 1'b1;
      end
      if (drive_valid) begin
        last_word_r <= drive.word;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_plan_valid) begin
      tick_limit_r <= i_cfg.limit;
      tick_slew_r  <= i_cfg.slew;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties of each axis
  // ---------------------------------------------------------------------------
  for (genvar axis = 0; axis < NUM_AXES; axis++) begin : g_axis
    logic signed [DRIVE_W-1:0] word;
    logic signed [DRIVE_W-1:0] last;
    logic signed [DRIVE_W-1:0] lo;
    logic signed [DRIVE_W-1:0] hi;
    logic signed [ STEP_W-1:0] step;
    logic        [ STEP_W-1:0] step_abs;
    logic                      in_limits;
    logic                      last_outside;
    logic                      on_limit;
    logic signed [ STEP_W-1:0] slewed_step;
    logic signed [ STEP_W-1:0] slew;

    assign word         = $signed(drive.word[axis]);
    assign last         = $signed(last_word_r[axis]);
    assign lo           = $signed(tick_limit_r[axis].lo);
    assign hi           = $signed(tick_limit_r[axis].hi);
    assign step         = STEP_W'(word) - STEP_W'(last);
    assign step_abs     = step[STEP_W-1] ? -step : step;
    assign in_limits    = (lo > hi) ? (word == hi) : ((lo <= word) && (word <= hi));
    assign last_outside = (last < lo) || (last > hi);
    assign on_limit     = (word == lo) || (word == hi);

    // Every word within the limits of its own tick, or HI when LO > HI
    a_word_in_limits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !drive_valid || in_limits);

    // Consecutive words at most SLEW apart, except where the clamp moved the
    // word onto a limit from a last word outside the tick's limits
    a_slew_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !drive_valid || (step_abs <= STEP_W'(tick_slew_r)) || (last_outside && on_limit));

    // Helper invariants: the stage holds the tick's limits and slew bound from
    // its start, its last word is the one issued, and the slewed value lies
    // within SLEW of it
    assign slewed_step = STEP_W'(u_law.g_axis[axis].u_drive.slew_word_r) - STEP_W'(last);
    assign slew        = $signed({1'b0, tick_slew_r});

    a_stage_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drive_valid || (u_law.g_axis[axis].u_drive.word_r == last));
    a_stage_limits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ticked_r || ((age_r != '0) && (age_r < AGE_START))
      || ((u_law.g_axis[axis].u_drive.lo_r == lo) && (u_law.g_axis[axis].u_drive.hi_r == hi)
          && (u_law.g_axis[axis].u_drive.slew_r == tick_slew_r)));
    a_stage_bounds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (age_r != AGE_START)
      || ((u_law.g_axis[axis].u_drive.bound_lo_r == (STEP_W + 1)'(last) - (STEP_W + 1)'(tick_slew_r))
          && (u_law.g_axis[axis].u_drive.bound_hi_r == (STEP_W + 1)'(last) + (STEP_W + 1)'(tick_slew_r))));
    a_stage_slewed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (age_r != AGE_SLEWED)
      || ((slewed_step <= slew) && (-slewed_step <= slew)));
  end

  // Helper invariants: the stage runs once per plan, in step with the law
  a_age_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_law.step_r == age_r);
  a_age_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r <= AGE_LAST);
  a_tick_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (age_r == '0) || ((tick_limit_r == cfg_r.limit) && (tick_slew_r == cfg_r.slew)));
  a_age_ticked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (age_r == '0) || ticked_r);
  a_stage_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (u_law.g_axis[0].u_drive.start_r == (age_r == AGE_START))
    && (u_law.g_axis[0].u_drive.slewed_r == (age_r == AGE_SLEWED))
    && (u_law.g_axis[1].u_drive.start_r == (age_r == AGE_START))
    && (u_law.g_axis[1].u_drive.slewed_r == (age_r == AGE_SLEWED)));
  a_valid_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drive_valid == (age_r == AGE_LAST));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_slew_limited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    drive_valid && (tick_slew_r != '0) && (g_axis[0].step_abs == STEP_W'(tick_slew_r))
    && !g_axis[0].on_limit);
  c_clamp_from_outside :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    drive_valid && g_axis[0].last_outside && (g_axis[0].step_abs > STEP_W'(tick_slew_r)));
  c_limits_crossed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    drive_valid && (g_axis[1].lo > g_axis[1].hi));

endmodule
