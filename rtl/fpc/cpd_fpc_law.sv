// =============================================================================
// cpd_fpc_law.sv : control law and drive stage of both axes
// =============================================================================

module cpd_fpc_law
  import cpd_fpc_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  fpc_cfg_t   i_cfg,
    input  logic       i_plan_valid,
    input  fpc_plan_t  i_plan,
    input  fpc_cent_t  i_cent,
    input  logic       i_srst_clear,
    output logic       o_drive_valid,
    output fpc_drive_t o_drive
);

  // ---------------------------------------------------------------------------
  // Schedule, in cycles after i_plan_valid
  // ---------------------------------------------------------------------------
  // Both matrix products issue first. Each section then issues its four state
  // products and b0 * x' last, so that b0 * x' meets the output of the section
  // before it from the round stage, MAC_LATENCY cycles after that section's
  // own b0 * x'. The drive stage ends the sequence so that the word leaves
  // exactly LAW_LATENCY cycles after the plan.
  localparam int LAW_LATENCY = STEP_DRIVE - STEP_LAW;
  localparam int LAW_STEP_W = $clog2(LAW_LATENCY + 1);
  localparam int MAC_LATENCY = 4;
  localparam int SECT_IDX_W = $clog2(NUM_SECTIONS);

  localparam int ISSUE_MAT = 1;
  localparam int ISSUE_SECT = ISSUE_MAT + NUM_AXES;
  localparam int ISSUE_END = ISSUE_SECT + NUM_SECTIONS * NUM_COEFS - 1;
  localparam int ROUND_END = ISSUE_END + MAC_LATENCY;
  localparam int STEP_SCALE = LAW_LATENCY - 5;
  localparam int STEP_OUTPUT = LAW_LATENCY - 4;
  localparam int STEP_TARGET = LAW_LATENCY - 3;
  localparam int STEP_WORD = LAW_LATENCY - 1;
  localparam int STEP_COMMIT = LAW_LATENCY;

  // Product order within a section
  localparam logic [2:0] SLOT_B1 = 3'd0;
  localparam logic [2:0] SLOT_B2 = 3'd1;
  localparam logic [2:0] SLOT_A1 = 3'd2;
  localparam logic [2:0] SLOT_A2 = 3'd3;
  localparam logic [2:0] SLOT_B0 = 3'd4;

  localparam int SCALED_W = DATA_W - DRIVE_SHIFT + 1;
  localparam int OUT_SUM_W = SCALED_W + 1;

  if (ROUND_END >= STEP_SCALE || MAT_SHIFT != SECT_SHIFT_BASE) begin : g_schedule_check
    $error("cpd_fpc_law: schedule or rounding constants do not fit");
  end

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  localparam logic signed [DATA_W-1:0] DATA_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam logic signed [DATA_W-1:0] DATA_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};

  function automatic logic signed [DATA_W-1:0] sat_data(input logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(DATA_MAX)) begin
      return DATA_MAX;
    end
    if (value < ACC_W'(DATA_MIN)) begin
      return DATA_MIN;
    end
    return value[DATA_W-1:0];
  endfunction

  function automatic logic signed [DRIVE_W-1:0] sat_drive(input logic signed [OUT_SUM_W-1:0] value);
    if (value > OUT_SUM_W'(DRIVE_MAX)) begin
      return DRIVE_MAX;
    end
    if (value < OUT_SUM_W'(DRIVE_MIN)) begin
      return DRIVE_MIN;
    end
    return value[DRIVE_W-1:0];
  endfunction

  logic [ LAW_STEP_W-1:0]              step_r;
  logic [ SECT_IDX_W-1:0]              sect_r;
  logic [            2:0]              slot_r;
  logic [            2:0]              round_r;
  logic [MAC_LATENCY-1:0]              last_pipe_r;
  logic [   NUM_AXES-1:0][  ERR_W-1:0] err_r;
  logic [   NUM_AXES-1:0][  ERR_W-1:0] err_out_r;
  logic                                ran_r;
  logic                                drive_valid_r;

  logic                                running;
  logic                                mat_issue;
  logic                                sect_issue;
  logic                                issue_valid;
  logic                                issue_first;
  logic                                issue_last;
  logic                                issue_negate;
  logic                                mat_col;
  logic                                round_en;
  logic [ SECT_IDX_W-1:0]              round_sect;
  logic                                load;
  logic                                commit;

  logic [   NUM_AXES-1:0][DRIVE_W-1:0] drive_word;
  logic [   NUM_AXES-1:0]              drive_over;
  logic [   NUM_AXES-1:0]              drive_under;

  // ---------------------------------------------------------------------------
  // Step counter
  // ---------------------------------------------------------------------------
  assign running = step_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (i_plan_valid) begin
      step_r <= LAW_STEP_W'(1);
    end else if (step_r == LAW_STEP_W'(LAW_LATENCY)) begin
      step_r <= '0;
    end else if (running) begin
      step_r <= step_r + LAW_STEP_W'(1);
    end
  end

  // Section and product of the issue slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sect_r <= '0;
      slot_r <= SLOT_B1;
    end else if (step_r == LAW_STEP_W'(ISSUE_SECT - 1)) begin
      sect_r <= '0;
      slot_r <= SLOT_B1;
    end else if (sect_issue) begin
      if (slot_r == SLOT_B0) begin
        sect_r <= sect_r + SECT_IDX_W'(1);
        slot_r <= SLOT_B1;
      end else begin
        slot_r <= slot_r + 3'd1;
      end
    end
  end

  assign mat_issue = step_r >= LAW_STEP_W'(ISSUE_MAT) && step_r < LAW_STEP_W'(ISSUE_SECT);
  assign sect_issue = step_r >= LAW_STEP_W'(ISSUE_SECT) && step_r <= LAW_STEP_W'(ISSUE_END);
  assign mat_col = step_r != LAW_STEP_W'(ISSUE_MAT);
  assign issue_valid = mat_issue || sect_issue;
  assign issue_first = step_r == LAW_STEP_W'(ISSUE_MAT) || (sect_issue && slot_r == SLOT_B1);
  assign issue_last = step_r == LAW_STEP_W'(ISSUE_SECT - 1) || (sect_issue && slot_r == SLOT_B0);
  assign issue_negate = sect_issue && (slot_r == SLOT_A1 || slot_r == SLOT_A2);

  // Sum in the round stage: the matrix, then sections 0 to 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_pipe_r <= '0;
      round_r     <= '0;
    end else begin
      last_pipe_r <= {last_pipe_r[MAC_LATENCY-2:0], issue_last};
      if (i_plan_valid) begin
        round_r <= '0;
      end else if (round_en) begin
        round_r <= round_r + 3'd1;
      end
    end
  end

  assign round_en   = last_pipe_r[MAC_LATENCY-1];
  assign round_sect = SECT_IDX_W'(round_r - 3'd1);

  assign load       = i_plan_valid && i_plan.load;
  assign commit     = step_r == LAW_STEP_W'(STEP_COMMIT) && i_plan.run;

  // ---------------------------------------------------------------------------
  // Setpoint
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_plan_valid) begin
      err_r[0] <= ERR_W'(i_cent.ex) - ERR_W'($signed(i_cfg.setpoint[0]));
      err_r[1] <= ERR_W'(i_cent.ey) - ERR_W'($signed(i_cfg.setpoint[1]));
    end
  end

  // ---------------------------------------------------------------------------
  // Axes
  // ---------------------------------------------------------------------------
  for (genvar a = 0; a < NUM_AXES; a++) begin : g_axis
    logic signed [  DATA_W-1:0] x1_r         [NUM_SECTIONS];
    logic signed [  DATA_W-1:0] x2_r         [NUM_SECTIONS];
    logic signed [  DATA_W-1:0] y1_r         [NUM_SECTIONS];
    logic signed [  DATA_W-1:0] y2_r         [NUM_SECTIONS];
    logic signed [  DATA_W-1:0] x_new_r      [NUM_SECTIONS];
    logic signed [  DATA_W-1:0] y_new_r      [NUM_SECTIONS];
    logic signed [ DRIVE_W-1:0] base_r;
    logic signed [ DRIVE_W-1:0] v_r;
    logic                       windup_hi_r;
    logic                       windup_lo_r;

    logic signed [  DATA_W-1:0] u_r;
    logic signed [  DATA_W-1:0] cur_r;
    logic signed [SCALED_W-1:0] scaled_r;
    logic signed [ DRIVE_W-1:0] law_v_r;

    fpc_coef_t                  coef;
    logic        [ SHIFT_W-1:0] issue_shift;
    logic                       issue_integ;
    logic        [ SHIFT_W-1:0] round_shift;
    logic                       round_bypass;
    logic signed [  DATA_W-1:0] int_db;
    logic                       in_deadband;
    logic                       hold_input;
    logic signed [  DATA_W-1:0] x_prime;
    logic signed [  COEF_W-1:0] mac_coef;
    logic signed [  DATA_W-1:0] mac_data;
    logic        [ SHIFT_W-1:0] mac_round;
    logic                       mac_done;
    logic signed [   ACC_W-1:0] mac_acc;
    logic signed [   ACC_W-1:0] shifted;
    logic signed [  DATA_W-1:0] rounded;
    logic signed [ DRIVE_W-1:0] target;

    assign coef = i_cfg.coef[a][sect_r];
    assign issue_shift = i_cfg.sect[a][sect_r].shift;
    assign issue_integ = i_cfg.sect[a][sect_r].integ;
    assign round_shift = i_cfg.sect[a][round_sect].shift;
    assign round_bypass = i_cfg.sect[a][round_sect].bypass;

    // -------------------------------------------------------------------------
    // Integrator input
    // -------------------------------------------------------------------------
    assign int_db = DATA_W'(i_cfg.int_db);
    assign in_deadband = u_r <= int_db && u_r >= -int_db;
    assign hold_input = issue_integ && (in_deadband
        || (windup_hi_r && !cur_r[DATA_W-1] && cur_r != '0)
        || (windup_lo_r && cur_r[DATA_W-1]));
    assign x_prime = hold_input ? '0 : cur_r;

    // -------------------------------------------------------------------------
    // Operands
    // -------------------------------------------------------------------------
    always_comb begin
      mac_coef  = $signed(coef.b0);
      mac_data  = x_prime;
      mac_round = issue_shift;
      if (mat_issue) begin
        mac_coef  = $signed(i_cfg.matrix[a][mat_col]);
        mac_data  = DATA_W'($signed(err_r[mat_col]));
        mac_round = '0;
      end else begin
        unique case (slot_r)
          SLOT_B1: begin
            mac_coef = $signed(coef.b1);
            mac_data = x1_r[sect_r];
          end
          SLOT_B2: begin
            mac_coef = $signed(coef.b2);
            mac_data = x2_r[sect_r];
          end
          SLOT_A1: begin
            mac_coef = $signed(coef.a1);
            mac_data = y1_r[sect_r];
          end
          SLOT_A2: begin
            mac_coef = $signed(coef.a2);
            mac_data = y2_r[sect_r];
          end
          default: ;
        endcase
      end
    end

    cpd_fpc_mac u_mac (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (issue_valid),
        .i_first (issue_first),
        .i_last  (issue_last),
        .i_negate(issue_negate),
        .i_round (mac_round),
        .i_coef  (mac_coef),
        .i_data  (mac_data),
        .o_done  (mac_done),
        .o_acc   (mac_acc)
    );

    always_ff @(posedge i_clk) begin
      if (sect_issue && slot_r == SLOT_B0) begin
        x_new_r[sect_r] <= x_prime;
      end
    end

    // -------------------------------------------------------------------------
    // Round and saturate
    // -------------------------------------------------------------------------
    assign shifted = (round_r == '0) ? (mac_acc >>> MAT_SHIFT)
                                     : (mac_acc >>> (SECT_SHIFT_BASE + int'(round_shift)));
    assign rounded = sat_data(shifted);

    always_ff @(posedge i_clk) begin
      if (round_en) begin
        if (round_r == '0) begin
          u_r   <= rounded;
          cur_r <= rounded;
        end else begin
          y_new_r[round_sect] <= rounded;
          if (!round_bypass) begin
            cur_r <= rounded;
          end
        end
      end
    end

    // -------------------------------------------------------------------------
    // Output v
    // -------------------------------------------------------------------------
    always_ff @(posedge i_clk) begin
      if (step_r == LAW_STEP_W'(STEP_SCALE)) begin
        scaled_r <= SCALED_W'(cur_r >>> DRIVE_SHIFT) +
            SCALED_W'($signed({1'b0, cur_r[DRIVE_SHIFT-1]}));
      end
      if (step_r == LAW_STEP_W'(STEP_OUTPUT)) begin
        law_v_r <= i_plan.run ? sat_drive(OUT_SUM_W'(base_r) + OUT_SUM_W'(scaled_r)) : v_r;
      end
    end

    // -------------------------------------------------------------------------
    // Drive stage
    // -------------------------------------------------------------------------
    always_comb begin
      unique case (i_plan.target)
        TARGET_LAW:  target = law_v_r;
        TARGET_LAST: target = drive_word[a];
        default:     target = $signed(i_plan.given[a]);
      endcase
    end

    cpd_fpc_drive u_drive (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (step_r == LAW_STEP_W'(STEP_TARGET)),
        .i_target  (target),
        .i_limit   (i_cfg.limit[a]),
        .i_slew    (i_cfg.slew),
        .o_word    (drive_word[a]),
        .o_over_hi (drive_over[a]),
        .o_under_lo(drive_under[a])
    );

    // -------------------------------------------------------------------------
    // Law state
    // -------------------------------------------------------------------------
    // The entry load acts in the cycle of the plan, before the first state
    // product issues. The law's own update waits for the tick's drive words.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int k = 0; k < NUM_SECTIONS; k++) begin
          x1_r[k] <= '0;
          x2_r[k] <= '0;
          y1_r[k] <= '0;
          y2_r[k] <= '0;
        end
        base_r      <= '0;
        v_r         <= '0;
        windup_hi_r <= 1'b0;
        windup_lo_r <= 1'b0;
      end else if (i_srst_clear || load) begin
        for (int k = 0; k < NUM_SECTIONS; k++) begin
          x1_r[k] <= '0;
          x2_r[k] <= '0;
          y1_r[k] <= '0;
          y2_r[k] <= '0;
        end
        base_r      <= i_srst_clear ? '0 : drive_word[a];
        v_r         <= i_srst_clear ? '0 : drive_word[a];
        windup_hi_r <= 1'b0;
        windup_lo_r <= 1'b0;
      end else if (commit) begin
        for (int k = 0; k < NUM_SECTIONS; k++) begin
          if (i_cfg.sect[a][k].bypass) begin
            x1_r[k] <= '0;
            x2_r[k] <= '0;
            y1_r[k] <= '0;
            y2_r[k] <= '0;
          end else begin
            x1_r[k] <= x_new_r[k];
            x2_r[k] <= x1_r[k];
            y1_r[k] <= y_new_r[k];
            y2_r[k] <= y1_r[k];
          end
        end
        v_r         <= law_v_r;
        windup_hi_r <= drive_over[a];
        windup_lo_r <= drive_under[a];
      end
    end

`ifndef SYNTHESIS
    // The round stage follows the accumulator's completed sums
    a_round_on_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mac_done == round_en);
`endif
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drive_valid_r <= 1'b0;
      ran_r         <= 1'b0;
      err_out_r     <= '0;
    end else begin
      drive_valid_r <= step_r == LAW_STEP_W'(STEP_WORD);
      if (step_r == LAW_STEP_W'(STEP_WORD)) begin
        ran_r     <= i_plan.run;
        err_out_r <= err_r;
      end
    end
  end

  assign o_drive_valid = drive_valid_r;
  assign o_drive = '{
          word: drive_word,
          over_hi: drive_over,
          under_lo: drive_under,
          ran: ran_r,
          err: err_out_r
      };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Single-expression properties, also for the formal proofs. The words leave
  // exactly LAW_LATENCY cycles after their plan, a plan waits for the one
  // before it, and the plan and the active set hold while the law runs.
  a_drive_after_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_drive_valid || $past(
      i_plan_valid, LAW_LATENCY
  ));
  a_no_plan_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_plan_valid && running));
  a_no_clear_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_srst_clear && (i_plan_valid || running)));
  a_plan_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !running || i_plan == $past(i_plan));
  a_cfg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !running || i_cfg == $past(i_cfg));

`ifndef FORMAL
  // Sequence form of the latency, which the formal front end does not take
  a_plan_gives_drive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_plan_valid |-> ##LAW_LATENCY o_drive_valid);
`endif
`endif

endmodule
