// =============================================================================
// cpd_fpc_mode_formal.sv : controller mode transition harness
// =============================================================================

module cpd_fpc_mode_formal
  import cpd_fpc_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input fpc_cfg_t                              i_cfg,
    input logic                                  i_tick_valid,
    input fpc_tick_t                             i_tick,
    input fpc_cent_t                             i_cent,
    input logic                                  i_req_valid,
    input fpc_mode_e                             i_req_mode,
    input logic      [NUM_AXES-1:0][DRIVE_W-1:0] i_open,
    input logic                                  i_srst_clear
);

  localparam int AGE_W = ENGINE_STEP_W;
  localparam logic [AGE_W-1:0] AGE_DECIDE = AGE_W'(STEP_MODE);
  localparam logic [AGE_W-1:0] AGE_PLAN = AGE_W'(STEP_LAW);
  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(FPC_BUSY - 1);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic      busy;
  logic      plan_valid;
  fpc_plan_t plan;
  fpc_mode_e mode;
  logic      hold_los;
  logic      acq;
  logic      los;
  logic      scan_fail;

  cpd_fpc_mode u_mode (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_tick_valid(i_tick_valid),
      .i_tick      (i_tick),
      .i_cent      (i_cent),
      .i_req_valid (i_req_valid),
      .i_req_mode  (i_req_mode),
      .o_req_taken (),
      .i_open      (i_open),
      .i_srst_clear(i_srst_clear),
      .o_busy      (busy),
      .o_take_set  (),
      .o_plan_valid(plan_valid),
      .o_plan      (plan),
      .o_mode      (mode),
      .o_hold_los  (hold_los),
      .o_acq       (acq),
      .o_los       (los),
      .o_scan_fail (scan_fail)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The front ticks only while the engine is idle, the register unit clears
  // a soft reset only while it is idle, and a request carries a legal code.
  // Settings, centroid and open-loop words stay free in every cycle.
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!i_tick_valid || (u_mode.step_r == '0));
    assume (!i_srst_clear || !busy);
    assume (i_req_mode <= MODE_HOLD);
  end

  // ---------------------------------------------------------------------------
  // Reference of the engine steps and the request of a tick
  // ---------------------------------------------------------------------------
  logic      [AGE_W-1:0] age_r;
  logic                  req_r;
  fpc_mode_e             req_mode_r;
  fpc_mode_e             last_mode_r;
  logic                  was_decide_r;
  logic                  was_clear_r;
  logic                  was_reset_r;
  logic                  was_req_r;
  fpc_mode_e             was_req_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (i_tick_valid) begin
      age_r <= AGE_W'(1);
    end else if (age_r == AGE_LAST) begin
      age_r <= '0;
    end else if (age_r != '0) begin
      age_r <= age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      req_r      <= 1'b0;
      req_mode_r <= MODE_IDLE;
    end else if (i_tick_valid) begin
      req_r      <= i_req_valid;
      req_mode_r <= i_req_mode;
    end
  end

  always_ff @(posedge i_clk) begin
    last_mode_r    <= mode;
    was_decide_r   <= i_rst_n && (age_r == AGE_DECIDE) && !i_srst_clear;
    was_clear_r    <= i_rst_n && i_srst_clear;
    was_reset_r    <= !i_rst_n;
    was_req_r      <= req_r;
    was_req_mode_r <= req_mode_r;
  end

  // ---------------------------------------------------------------------------
  // Legal transitions
  // ---------------------------------------------------------------------------
  logic legal_auto;
  logic changed;

  assign changed = (mode != last_mode_r);

  always_comb begin
    unique case (last_mode_r)
      MODE_TRACK: legal_auto = (mode == MODE_HOLD);
      MODE_SCAN:  legal_auto = (mode == MODE_TRACK) || (mode == MODE_IDLE);
      MODE_HOLD:  legal_auto = (mode == MODE_TRACK) || (mode == MODE_SCAN) || (mode == MODE_IDLE);
      default:    legal_auto = 1'b0;
    endcase
  end

  a_mode_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode <= MODE_HOLD);
  a_mode_when :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !changed || was_decide_r || was_clear_r || was_reset_r);
  a_mode_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !was_clear_r || (mode == MODE_IDLE));
  a_mode_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(was_decide_r && was_req_r) || (mode == was_req_mode_r));
  a_mode_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(was_decide_r && !was_req_r) || !changed || legal_auto);

  // Loss of signal leaves only HOLD marked, and the plan matches the mode
  a_hold_los_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hold_los || (mode == MODE_HOLD));
  a_plan_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) plan_valid == (age_r == AGE_PLAN));
  a_plan_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !plan_valid || (plan.mode == mode));
  a_plan_law :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !plan_valid || !(plan.run || plan.load) || (mode == MODE_TRACK));
  a_acq_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !acq || (plan_valid && (mode == MODE_TRACK)));
  a_los_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !los || (plan_valid && (mode == MODE_HOLD) && hold_los));
  a_scan_fail_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !scan_fail || plan_valid);

  // Helper invariants: the step counter and the latched request follow the
  // reference
  a_step_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_mode.step_r == age_r);
  a_req_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (u_mode.req_valid_r == req_r) && (!req_r || (u_mode.req_mode_r == req_mode_r)));
  a_req_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_mode_r <= MODE_HOLD);
  a_age_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r <= AGE_LAST);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_track_by_request :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    was_decide_r && was_req_r && (last_mode_r == MODE_IDLE) && (mode == MODE_TRACK));
  c_scan_to_track :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    was_decide_r && !was_req_r && (last_mode_r == MODE_SCAN) && (mode == MODE_TRACK));
  c_track_to_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    was_decide_r && !was_req_r && (last_mode_r == MODE_TRACK) && (mode == MODE_HOLD));
  c_hold_to_scan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    was_decide_r && !was_req_r && (last_mode_r == MODE_HOLD) && (mode == MODE_SCAN));
  c_clear_in_track :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) was_clear_r && (last_mode_r == MODE_TRACK));

endmodule
