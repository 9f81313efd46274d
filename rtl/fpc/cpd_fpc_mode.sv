// =============================================================================
// cpd_fpc_mode.sv : engine steps and pointing mode state machine
// =============================================================================

module cpd_fpc_mode
  import cpd_fpc_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  fpc_cfg_t                              i_cfg,
    // tick and centroid
    input  logic                                  i_tick_valid,
    input  fpc_tick_t                             i_tick,
    input  fpc_cent_t                             i_cent,
    // host requests
    input  logic                                  i_req_valid,
    input  fpc_mode_e                             i_req_mode,
    output logic                                  o_req_taken,
    input  logic      [NUM_AXES-1:0][DRIVE_W-1:0] i_open,
    input  logic                                  i_srst_clear,
    // engine
    output logic                                  o_busy,
    output logic                                  o_take_set,
    output logic                                  o_plan_valid,
    output fpc_plan_t                             o_plan,
    // state and events
    output fpc_mode_e                             o_mode,
    output logic                                  o_hold_los,
    output logic                                  o_acq,
    output logic                                  o_los,
    output logic                                  o_scan_fail
);

  // ---------------------------------------------------------------------------
  // Engine schedule
  // ---------------------------------------------------------------------------
  localparam logic [ENGINE_STEP_W-1:0] STEP_RESCALE = ENGINE_STEP_W'(1);
  localparam logic [ENGINE_STEP_W-1:0] STEP_DECIDE = ENGINE_STEP_W'(STEP_MODE);
  localparam logic [ENGINE_STEP_W-1:0] STEP_PLAN = ENGINE_STEP_W'(STEP_LAW);
  localparam logic [ENGINE_STEP_W-1:0] STEP_LAST = ENGINE_STEP_W'(FPC_BUSY - 1);

  // Step counter
  logic      [ENGINE_STEP_W-1:0]              step_r;

  // Tick inputs latched at step 0
  logic                                       req_valid_r;
  fpc_mode_e                                  req_mode_r;
  logic      [     NUM_AXES-1:0][DRIVE_W-1:0] open_r;
  logic                                       took_set_r;

  // Mode state
  fpc_mode_e                                  mode_r;
  logic                                       hold_los_r;
  logic      [      ACQ_N_W-1:0]              acq_count_r;
  logic      [      LOS_N_W-1:0]              los_count_r;
  logic      [   HOLD_MAX_W-1:0]              hold_count_r;
  logic      [      DWELL_W-1:0]              dwell_count_r;

  // Limits reached by the next count
  logic                                       acq_reach_r;
  logic                                       los_reach_r;
  logic                                       hold_reach_r;
  logic                                       dwell_reach_r;

  // Plan and events
  logic                                       plan_valid_r;
  fpc_plan_t                                  plan_r;
  logic                                       acq_r;
  logic                                       los_r;
  logic                                       scan_fail_r;

  // Decision
  logic                                       decide;
  logic                                       dark;
  logic                                       good;
  logic      [      ACQ_N_W-1:0]              acq_count_inc;
  logic      [      LOS_N_W-1:0]              los_count_inc;
  logic      [   HOLD_MAX_W-1:0]              hold_count_inc;
  logic      [      DWELL_W-1:0]              dwell_count_inc;
  fpc_mode_e                                  mode_nxt;
  logic                                       hold_los_nxt;
  logic      [      ACQ_N_W-1:0]              acq_count_nxt;
  logic      [      LOS_N_W-1:0]              los_count_nxt;
  logic      [   HOLD_MAX_W-1:0]              hold_count_nxt;
  logic      [      DWELL_W-1:0]              dwell_count_nxt;
  logic                                       enter;
  fpc_mode_e                                  enter_mode;
  logic                                       keep_law;
  logic                                       loss;
  logic                                       spiral_end;
  logic                                       spiral_restart;
  logic                                       spiral_advance;
  fpc_plan_t                                  plan_nxt;

  // Spiral
  logic                                       spiral_last;
  logic      [     NUM_AXES-1:0][DRIVE_W-1:0] spiral_here;
  logic      [     NUM_AXES-1:0][DRIVE_W-1:0] spiral_next;

  // ---------------------------------------------------------------------------
  // Engine steps
  // ---------------------------------------------------------------------------
  // step_r holds the step of the cycle from step 1 to the last step and is
  // zero while the engine is idle. Step 0 is the tick's own cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (i_tick_valid) begin
      step_r <= ENGINE_STEP_W'(1);
    end else if (step_r == STEP_LAST) begin
      step_r <= '0;
    end else if (step_r != '0) begin
      step_r <= step_r + 1'b1;
    end
  end

  assign o_busy      = i_tick_valid || (step_r != '0);
  assign o_take_set  = i_tick_valid && i_tick.take_set;
  assign o_req_taken = i_tick_valid && i_req_valid;
  assign decide      = (step_r == STEP_DECIDE);

  // ---------------------------------------------------------------------------
  // Tick inputs
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      req_valid_r <= 1'b0;
      req_mode_r  <= MODE_IDLE;
      took_set_r  <= 1'b0;
    end else if (i_tick_valid) begin
      req_valid_r <= i_req_valid;
      req_mode_r  <= i_req_mode;
      took_set_r  <= i_tick.take_set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tick_valid) begin
      open_r <= i_open;
    end
  end

  // ---------------------------------------------------------------------------
  // Count limits
  // ---------------------------------------------------------------------------
  // The counts and the active set are still from step 1 to the decision, so
  // the comparisons are registered a cycle ahead of it.
  assign acq_count_inc   = acq_count_r + ACQ_N_W'(acq_count_r != '1);
  assign los_count_inc   = los_count_r + LOS_N_W'(los_count_r != '1);
  assign hold_count_inc  = hold_count_r + HOLD_MAX_W'(hold_count_r != '1);
  assign dwell_count_inc = dwell_count_r + DWELL_W'(dwell_count_r != '1);

  always_ff @(posedge i_clk) begin
    acq_reach_r   <= (acq_count_inc >= i_cfg.acq_n);
    los_reach_r   <= (los_count_inc >= i_cfg.los_n);
    hold_reach_r  <= (i_cfg.hold_max != '0) && (hold_count_inc >= i_cfg.hold_max);
    dwell_reach_r <= (dwell_count_inc >= i_cfg.scan_dwell);
  end

  // ---------------------------------------------------------------------------
  // Transitions
  // ---------------------------------------------------------------------------
  assign dark = i_cent.dark || i_cent.timeout;
  assign good = !dark && (i_cent.sigma >= i_cfg.acq_thr);

  always_comb begin
    hold_los_nxt    = hold_los_r;
    acq_count_nxt   = acq_count_r;
    los_count_nxt   = los_count_r;
    hold_count_nxt  = hold_count_r;
    dwell_count_nxt = dwell_count_r;
    enter           = 1'b0;
    enter_mode      = mode_r;
    keep_law        = 1'b0;
    loss            = 1'b0;
    spiral_end      = 1'b0;
    spiral_advance  = 1'b0;

    // Automatic rules
    if (req_valid_r) begin
      enter      = 1'b1;
      enter_mode = req_mode_r;
    end else begin
      unique case (mode_r)
        MODE_TRACK: begin
          if (!dark) begin
            los_count_nxt = '0;
          end else if (los_reach_r) begin
            enter      = 1'b1;
            enter_mode = MODE_HOLD;
            loss       = 1'b1;
          end else begin
            los_count_nxt = los_count_inc;
          end
        end

        MODE_SCAN: begin
          if (good) begin
            if (acq_reach_r) begin
              enter      = 1'b1;
              enter_mode = MODE_TRACK;
            end else begin
              acq_count_nxt = acq_count_inc;
            end
          end else begin
            acq_count_nxt = '0;
            if (!dwell_reach_r) begin
              dwell_count_nxt = dwell_count_inc;
            end else begin
              dwell_count_nxt = '0;
              if (!spiral_last) begin
                spiral_advance = 1'b1;
              end else begin
                spiral_end = 1'b1;
                if (!i_cfg.scan_restart) begin
                  enter      = 1'b1;
                  enter_mode = MODE_IDLE;
                end
              end
            end
          end
        end

        MODE_HOLD: begin
          if (good && acq_reach_r) begin
            enter      = 1'b1;
            enter_mode = MODE_TRACK;
            keep_law   = hold_los_r;
          end else begin
            acq_count_nxt  = good ? acq_count_inc : '0;
            hold_count_nxt = hold_count_inc;
            if (hold_reach_r) begin
              enter      = 1'b1;
              enter_mode = i_cfg.hold_to_scan ? MODE_SCAN : MODE_IDLE;
            end
          end
        end

        default: ;
      endcase
    end

    // Entry actions
    if (enter) begin
      acq_count_nxt   = '0;
      los_count_nxt   = '0;
      hold_count_nxt  = '0;
      dwell_count_nxt = '0;
      hold_los_nxt    = loss;
    end

    mode_nxt       = enter ? enter_mode : mode_r;
    spiral_restart = (enter && (enter_mode == MODE_SCAN)) || (spiral_end && i_cfg.scan_restart);
  end

  // ---------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------
  always_comb begin
    plan_nxt          = '0;
    plan_nxt.mode     = mode_nxt;
    plan_nxt.took_set = took_set_r;
    plan_nxt.run      = (mode_nxt == MODE_TRACK) && !dark;
    plan_nxt.load     = enter && (enter_mode == MODE_TRACK) && !keep_law;
    plan_nxt.target   = TARGET_GIVEN;
    unique case (mode_nxt)
      MODE_IDLE:  plan_nxt.given = i_cfg.park;
      MODE_OPEN:  plan_nxt.given = open_r;
      MODE_SCAN: begin
        if (spiral_restart) begin
          plan_nxt.given = i_cfg.scan_center;
        end else if (spiral_advance) begin
          plan_nxt.given = spiral_next;
        end else begin
          plan_nxt.given = spiral_here;
        end
      end
      MODE_TRACK: plan_nxt.target = TARGET_LAW;
      default:    plan_nxt.target = TARGET_LAST;
    endcase
  end

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      mode_r        <= MODE_IDLE;
      hold_los_r    <= 1'b0;
      acq_count_r   <= '0;
      los_count_r   <= '0;
      hold_count_r  <= '0;
      dwell_count_r <= '0;
    end else if (decide) begin
      mode_r        <= mode_nxt;
      hold_los_r    <= hold_los_nxt;
      acq_count_r   <= acq_count_nxt;
      los_count_r   <= los_count_nxt;
      hold_count_r  <= hold_count_nxt;
      dwell_count_r <= dwell_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_valid_r <= 1'b0;
      acq_r        <= 1'b0;
      los_r        <= 1'b0;
      scan_fail_r  <= 1'b0;
    end else begin
      plan_valid_r <= decide;
      acq_r        <= decide && enter && (enter_mode == MODE_TRACK);
      los_r        <= decide && loss;
      scan_fail_r  <= decide && spiral_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_r <= '0;
    end else if (decide) begin
      plan_r <= plan_nxt;
    end
  end

  assign o_plan_valid = plan_valid_r;
  assign o_plan       = plan_r;
  assign o_mode       = mode_r;
  assign o_hold_los   = hold_los_r;
  assign o_acq        = acq_r;
  assign o_los        = los_r;
  assign o_scan_fail  = scan_fail_r;

  // ---------------------------------------------------------------------------
  // Scan spiral
  // ---------------------------------------------------------------------------
  cpd_fpc_spiral u_spiral (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_step   (i_cfg.scan_step),
      .i_rings  (i_cfg.scan_rings),
      .i_center (i_cfg.scan_center),
      .i_restart(i_srst_clear || (decide && spiral_restart)),
      .i_advance(decide && spiral_advance),
      .i_rescale((step_r == STEP_RESCALE) && took_set_r),
      .o_last   (spiral_last),
      .o_here   (spiral_here),
      .o_next   (spiral_next)
  );

  // Only the take mark of the tick and the centroid flags are read here
  logic unused_inputs;
  assign unused_inputs = ^{i_tick.timeout, i_tick.sums, i_cent.ex, i_cent.ey};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Single-expression properties, also proved by make formal. A mode changes
  // at a decision or a soft reset only, and without a host request it moves
  // along the automatic rules alone.
  a_mode_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r <= MODE_HOLD);
  a_mode_when :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && !decide && !i_srst_clear
  ) || (mode_r == $past(
      mode_r
  )));
  a_mode_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && i_srst_clear
  ) || (mode_r == MODE_IDLE));
  a_mode_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && decide && !req_valid_r
  ) || (mode_r == $past(
      mode_r
  )) || (($past(
      mode_r
  ) == MODE_TRACK) && (mode_r == MODE_HOLD)) || (($past(
      mode_r
  ) == MODE_SCAN) && ((mode_r == MODE_TRACK) || (mode_r == MODE_IDLE))) || (($past(
      mode_r
  ) == MODE_HOLD) && (mode_r != MODE_OPEN)));
  a_hold_los_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hold_los_r || (mode_r == MODE_HOLD));

  // Busy window of exactly FPC_BUSY cycles, one tick at a time
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r <= STEP_LAST);
  a_tick_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_tick_valid && (step_r != '0)));
  a_step_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && i_tick_valid
  ) || (step_r == ENGINE_STEP_W'(1)));
  a_step_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && (step_r != '0) && (step_r != STEP_LAST)
  ) || (step_r == $past(
      step_r
  ) + 1'b1));
`ifndef FORMAL
  // Sequence form, which the formal front end does not take
  a_busy_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tick_valid |-> o_busy [* FPC_BUSY] ##1 !o_busy);
`endif

  // One plan per tick, with its events
  a_plan_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_plan_valid == (step_r == STEP_PLAN));
  a_plan_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_acq || o_los || o_scan_fail) || o_plan_valid);
  a_plan_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_plan_valid || (o_plan.mode == o_mode));
  a_plan_law :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_plan_valid || !(o_plan.run || o_plan.load) || (o_mode == MODE_TRACK));
  a_acq_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_acq || (o_mode == MODE_TRACK));
  a_los_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_los || ((o_mode == MODE_HOLD) && o_hold_los));
`endif

endmodule
