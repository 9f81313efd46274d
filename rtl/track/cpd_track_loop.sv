// =============================================================================
// cpd_track_loop.sv : early-late error, loop filter, lock, signal loss
// =============================================================================

module cpd_track_loop
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_clear,
    input  logic                                   i_stats_en,
    input  logic   [   WIN_SLOTS-1:0]              i_slot_valid,
    input  logic   [   WIN_SLOTS-1:0][COUNT_W-1:0] i_slot_count,
    input  logic   [   WIN_SLOTS-1:0][ TSUM_W-1:0] i_slot_tsum,
    input  logic   [   WIN_SLOTS-1:0]              i_slot_last,
    input  field_e [   WIN_SLOTS-1:0]              i_slot_field,
    input  logic   [       NCO_W-1:0]              i_rate,
    input  logic   [GAIN_SHIFT_W-1:0]              i_kp,
    input  logic   [GAIN_SHIFT_W-1:0]              i_ki,
    input  logic                                   i_acq_start,
    input  logic   [ LEN_SHIFT_W-1:0]              i_payload_shift,
    input  logic   [LOCK_LEVEL_W-1:0]              i_lock_thr,
    input  logic   [  DARK_RUN_W-1:0]              i_los_syms,
    input  logic   [DARK_LEVEL_W-1:0]              i_los_level,
    input  logic                                   i_nco_active,
    input  logic   [   SYM_TAG_W-1:0]              i_nco_sym,
    output logic                                   o_corr_valid,
    output logic   [   SYM_TAG_W-1:0]              o_corr_target,
    output logic   [       NCO_W-1:0]              o_corr_step_apply,
    output logic   [       NCO_W-1:0]              o_corr_step_after,
    input  logic                                   i_corr_pop,
    output logic                                   o_stop_req,
    output logic   [   SYM_TAG_W-1:0]              o_stop_target,
    output logic                                   o_lock
);

  localparam int TREE_N = 16;
  localparam int ERR_SHIFT_W = ERR_W + 16;
  // The frequency term keeps 8 bits below the step's LSB, so that shifts KI
  // above 8 do not round every update down and bias the phase.
  localparam int INT_FRAC_W = 8;
  localparam int INT_STEP_W = ERR_W + 8 + INT_FRAC_W;
  localparam int INTEG_W = FREQ_W + INT_FRAC_W;
  localparam int INTEG_LIMIT = FREQ_LIMIT << INT_FRAC_W;
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH) + 1;
  localparam logic [LOCK_AVG_W-1:0] LOCK_AVG_INIT = '1;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [TSUM_W-1:0]  tsum;
    logic [ERR_W-1:0]   error;
    logic               tie;
  } cand_t;

  // Later candidate wins only on a strictly higher count, and an equal count
  // marks the winner as tied
  function automatic cand_t pick(input cand_t early, input cand_t late);
    cand_t best;
    best = (late.count > early.count) ? late : early;
    if (late.count == early.count) begin
      best.tie = 1'b1;
    end
    return best;
  endfunction

  function automatic cand_t best_of(input cand_t [TREE_N-1:0] leaves);
    cand_t level[TREE_N];
    for (int i = 0; i < TREE_N; i++) begin
      level[i] = leaves[i];
    end
    for (int width = TREE_N / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = pick(level[2*i], level[2*i+1]);
      end
    end
    return level[0];
  endfunction

  function automatic logic loop_field(input field_e field);
    return (field == FIELD_SYNC) || (field == FIELD_HEADER) || (field == FIELD_PAYLOAD);
  endfunction

  // ---------------------------------------------------------------------------
  // Slot batch and its neighbours
  // ---------------------------------------------------------------------------
  // The batch is held for one cycle, so that the first slot of the next
  // window is known as the neighbour of its last slot.
  logic   [WIN_SLOTS-1:0]              batch_valid_r;
  logic   [WIN_SLOTS-1:0][COUNT_W-1:0] batch_count_r;
  logic   [WIN_SLOTS-1:0][ TSUM_W-1:0] batch_tsum_r;
  logic   [WIN_SLOTS-1:0]              batch_last_r;
  field_e [WIN_SLOTS-1:0]              batch_field_r;
  logic                                prev_open_r;
  logic   [  COUNT_W-1:0]              prev_count_r;
  logic                                prev_open_nxt;
  logic   [  COUNT_W-1:0]              prev_count_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      batch_valid_r <= '0;
      prev_open_r   <= 1'b0;
    end else begin
      batch_valid_r <= i_stats_en ? i_slot_valid : '0;
      prev_open_r   <= prev_open_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    batch_count_r <= i_slot_count;
    batch_tsum_r  <= i_slot_tsum;
    batch_last_r  <= i_slot_last;
    batch_field_r <= i_slot_field;
    prev_count_r  <= prev_count_nxt;
  end

  // Last slot of the batch, kept while its symbol goes on
  always_comb begin
    prev_open_nxt  = prev_open_r;
    prev_count_nxt = prev_count_r;
    for (int k = 0; k < WIN_SLOTS; k++) begin
      if (batch_valid_r[k]) begin
        prev_open_nxt  = !batch_last_r[k];
        prev_count_nxt = batch_count_r[k];
      end
    end
  end

  // Neighbour count weighed as an offset of two slots
  function automatic logic signed [ERR_W-1:0] side_term(input logic [COUNT_W-1:0] count);
    return signed'(ERR_W'({count, 7'd0}));
  endfunction

  logic [WIN_SLOTS-1:0][ERR_W-1:0] slot_error;

  always_comb begin
    for (int k = 0; k < WIN_SLOTS; k++) begin
      logic                    early_ok;
      logic                    late_ok;
      logic signed [ERR_W-1:0] early_term;
      logic signed [ERR_W-1:0] late_term;
      if (k == 0) begin
        early_ok   = prev_open_r;
        early_term = side_term(prev_count_r);
      end else begin
        early_ok   = batch_valid_r[k-1] && !batch_last_r[k-1];
        early_term = side_term(batch_count_r[k-1]);
      end
      late_ok = !batch_last_r[k];
      if ((k < WIN_SLOTS - 1) && batch_valid_r[(k+1)%WIN_SLOTS]) begin
        late_term = side_term(batch_count_r[(k+1)%WIN_SLOTS]);
      end else begin
        late_term = side_term(i_slot_count[0]);
      end
      if (early_ok && late_ok) begin
        slot_error[k] = ERR_W'(signed'(batch_tsum_r[k])) + late_term - early_term;
      end else if (batch_field_r[k] == FIELD_SYNC) begin
        slot_error[k] = ERR_W'(signed'(batch_tsum_r[k])) <<< 2;
      end else begin
        slot_error[k] = ERR_W'(signed'(batch_tsum_r[k]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidates of the ending and the starting symbol
  // ---------------------------------------------------------------------------
  cand_t  [TREE_N-1:0] pre_leaves;
  cand_t  [TREE_N-1:0] post_leaves;
  logic                has_last;
  field_e              end_field;

  always_comb begin
    logic seen;
    seen      = 1'b0;
    has_last  = 1'b0;
    end_field = FIELD_NONE;
    for (int k = 0; k < TREE_N; k++) begin
      pre_leaves[k]  = '0;
      post_leaves[k] = '0;
    end
    for (int k = 0; k < WIN_SLOTS; k++) begin
      if (batch_valid_r[k] && !seen) begin
        pre_leaves[k] = '{
            count: batch_count_r[k],
            tsum: batch_tsum_r[k],
            error: slot_error[k],
            tie: 1'b0
        };
      end
      if (batch_valid_r[k] && seen) begin
        post_leaves[k] = '{
            count: batch_count_r[k],
            tsum: batch_tsum_r[k],
            error: slot_error[k],
            tie: 1'b0
        };
      end
      if (batch_valid_r[k] && batch_last_r[k] && !seen) begin
        has_last  = 1'b1;
        end_field = batch_field_r[k];
      end
      seen = seen | (batch_valid_r[k] && batch_last_r[k]);
    end
  end

  cand_t  pre_best_r;
  cand_t  post_best_r;
  logic   has_last_r;
  field_e end_field_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pre_best_r  <= '0;
      post_best_r <= '0;
      has_last_r  <= 1'b0;
      end_field_r <= FIELD_NONE;
    end else begin
      pre_best_r  <= best_of(pre_leaves);
      post_best_r <= best_of(post_leaves);
      has_last_r  <= has_last;
      end_field_r <= end_field;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol decision and signal loss
  // ---------------------------------------------------------------------------
  cand_t                  run_best_r;
  cand_t                  sym_best;
  logic  [ SYM_TAG_W-1:0] end_tag_r;
  logic                   sym_loop;
  logic                   dark;
  logic  [DARK_RUN_W-1:0] dark_run_r;
  logic  [DARK_RUN_W-1:0] dark_run_nxt;
  logic                   stop_req_r;
  logic  [ SYM_TAG_W-1:0] stop_target_r;
  logic                   err_valid_r;
  logic  [     ERR_W-1:0] err_r;
  logic  [    TSUM_W-1:0] lock_err_r;
  logic  [ SYM_TAG_W-1:0] err_tag_r;
  logic                   sym_payload;

  assign sym_payload = end_field_r == FIELD_PAYLOAD;

  assign sym_best = pick(run_best_r, pre_best_r);
  assign sym_loop = has_last_r && loop_field(end_field_r);
  assign dark = sym_best.count < COUNT_W'(i_los_level);
  assign dark_run_nxt = !dark ? '0 : (&dark_run_r) ? dark_run_r : dark_run_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      run_best_r    <= '0;
      end_tag_r     <= '0;
      dark_run_r    <= '0;
      stop_req_r    <= 1'b0;
      stop_target_r <= '0;
      err_valid_r   <= 1'b0;
      err_r         <= '0;
      lock_err_r    <= '0;
      err_tag_r     <= '0;
    end else begin
      run_best_r  <= has_last_r ? post_best_r : sym_best;
      err_valid_r <= sym_loop;
      if (has_last_r) begin
        end_tag_r <= end_tag_r + 1'b1;
      end
      if (sym_loop) begin
        err_r      <= sym_best.tie ? '0 : sym_best.error;
        lock_err_r <= sym_best.tie ? '0 : sym_best.tsum;
        err_tag_r  <= end_tag_r;
        dark_run_r <= dark_run_nxt;
        if ((i_los_syms != '0) && (dark_run_nxt >= i_los_syms) && !stop_req_r) begin
          stop_req_r    <= 1'b1;
          stop_target_r <= end_tag_r + SYM_TAG_W'(LOOP_DELAY);
        end
      end
    end
  end

  assign o_stop_req    = stop_req_r;
  assign o_stop_target = stop_target_r;

  // ---------------------------------------------------------------------------
  // Gain schedule
  // ---------------------------------------------------------------------------
  function automatic logic [GEAR_IDX_W-1:0] top_bit(input logic [GEAR_W-1:0] value);
    logic [GEAR_IDX_W-1:0] index;
    index = '0;
    for (int i = 1; i < GEAR_W; i++) begin
      if (value[i]) begin
        index = GEAR_IDX_W'(i);
      end
    end
    return index;
  endfunction

  gear_stage_e                     gear_stage_r;
  logic                            frame_restart;
  logic                            payload_restart;
  logic                            gear_restart;
  gear_stage_e                     gear_stage;
  logic         [      GEAR_W-1:0] gear_count_r;
  logic         [  GEAR_IDX_W-1:0] gear_index;
  logic         [ LEN_SHIFT_W-1:0] len_shift;
  gear_limits_t                    gear_limits;
  logic signed  [  GEAR_NUM_W-1:0] gear_step;
  logic signed  [  GEAR_NUM_W-1:0] kp_gear;
  logic signed  [  GEAR_NUM_W-1:0] ki_gear;
  logic signed  [  GEAR_NUM_W-1:0] ki_track;
  logic         [GAIN_SHIFT_W-1:0] kp_eff_r;
  logic         [  KI_SHIFT_W-1:0] ki_eff_r;
  logic         [      TSUM_W-1:0] err_abs;
  logic         [  LOCK_AVG_W-1:0] lock_avg_r;
  logic         [  LOCK_AVG_W-1:0] lock_avg_nxt;
  logic                            lock_now;

  // Header symbol 0 after a preset restarts the count in the Forced stage.
  // Sync errors are far noisier, and gains narrowed on their count would
  // keep the phase and rate offsets that they left in the loop.
  assign frame_restart = sym_loop && (end_field_r == FIELD_HEADER) && (gear_stage_r == GEAR_PRESET);

  // The first payload symbol restarts the count when it is longer than a
  // frame symbol, because the rate error then shows up to 8 times larger.
  assign payload_restart = sym_loop && sym_payload && (i_payload_shift != '0)
                           && (gear_stage_r != GEAR_PAYLOAD);
  assign gear_restart = frame_restart || payload_restart;
  assign gear_stage = payload_restart ? GEAR_PAYLOAD : frame_restart ? GEAR_FORCED : gear_stage_r;
  assign gear_index = gear_restart ? '0 : top_bit(gear_count_r);
  assign len_shift = sym_payload ? i_payload_shift : '0;
  assign gear_limits = gear_limits_of(gear_stage);

  // Every operand is widened and made signed, so the limits compare signed
  always_comb begin
    gear_step = signed'(GEAR_NUM_W'(gear_index)) - signed'(GEAR_NUM_W'(gear_limits.offset));

    kp_gear   = signed'(GEAR_NUM_W'(gear_limits.kp_wide));
    if (gear_step > kp_gear) begin
      kp_gear = gear_step;
    end
    if (kp_gear > signed'(GEAR_NUM_W'(i_kp))) begin
      kp_gear = signed'(GEAR_NUM_W'(i_kp));
    end

    ki_gear = 2 * gear_step - GEAR_NUM_W'(GEAR_KI_BASE) + signed'(GEAR_NUM_W'(len_shift));
    if (ki_gear < signed'(GEAR_NUM_W'(gear_limits.ki_wide))) begin
      ki_gear = signed'(GEAR_NUM_W'(gear_limits.ki_wide));
    end
    ki_track = signed'(GEAR_NUM_W'(i_ki)) + signed'(GEAR_NUM_W'(len_shift));
    if (ki_gear > ki_track) begin
      ki_gear = ki_track;
    end
  end

  // Lock after this symbol's update, counted in time for the next symbol
  assign err_abs = lock_err_r[TSUM_W-1] ? -lock_err_r : lock_err_r;
  assign lock_avg_nxt = lock_avg_r + LOCK_AVG_W'(err_abs) - (lock_avg_r >> 4);
  assign lock_now = LOCK_LEVEL_W'(lock_avg_nxt) <= i_lock_thr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gear_stage_r <= GEAR_FORCED;
      gear_count_r <= '0;
      kp_eff_r     <= '0;
      ki_eff_r     <= '0;
    end else if (i_clear) begin
      gear_stage_r <= i_acq_start ? GEAR_PRESET : GEAR_FORCED;
      gear_count_r <= '0;
      kp_eff_r     <= '0;
      ki_eff_r     <= '0;
    end else begin
      if (sym_loop) begin
        kp_eff_r <= GAIN_SHIFT_W'(kp_gear);
        ki_eff_r <= KI_SHIFT_W'(ki_gear);
      end
      if (gear_restart) begin
        gear_stage_r <= gear_stage;
        gear_count_r <= '0;
      end else if (err_valid_r && lock_now && !(&gear_count_r)) begin
        gear_count_r <= gear_count_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop filter and lock average
  // ---------------------------------------------------------------------------
  logic signed [ERR_SHIFT_W-1:0] prop_full;
  logic signed [     CORR_W-1:0] corr;
  logic signed [ INT_STEP_W-1:0] int_step;
  logic signed [ INT_STEP_W+1:0] integ_sum;
  logic signed [    INTEG_W-1:0] integ_r;
  logic signed [    INTEG_W-1:0] integ_nxt;
  logic signed [     CORR_W-1:0] corr_r;
  logic                          push_r;
  logic        [  SYM_TAG_W-1:0] push_tag_r;
  logic                          lock_r;

  always_comb begin
    prop_full = (ERR_SHIFT_W'(signed'(err_r)) <<< 16) >>> kp_eff_r;
    if (prop_full > ERR_SHIFT_W'(CORR_LIMIT)) begin
      corr = CORR_W'(CORR_LIMIT);
    end else if (prop_full < -ERR_SHIFT_W'(CORR_LIMIT)) begin
      corr = -CORR_W'(CORR_LIMIT);
    end else begin
      corr = CORR_W'(prop_full);
    end

    int_step  = (INT_STEP_W'(signed'(err_r)) <<< (6 + INT_FRAC_W)) >>> ki_eff_r;
    integ_sum = (INT_STEP_W + 2)'(integ_r) - (INT_STEP_W + 2)'(int_step);
    if (integ_sum > (INT_STEP_W + 2)'(INTEG_LIMIT)) begin
      integ_nxt = INTEG_W'(INTEG_LIMIT);
    end else if (integ_sum < -(INT_STEP_W + 2)'(INTEG_LIMIT)) begin
      integ_nxt = -INTEG_W'(INTEG_LIMIT);
    end else begin
      integ_nxt = INTEG_W'(integ_sum);
    end

  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      integ_r    <= '0;
      corr_r     <= '0;
      push_r     <= 1'b0;
      push_tag_r <= '0;
      lock_avg_r <= LOCK_AVG_INIT;
      lock_r     <= 1'b0;
    end else begin
      push_r <= err_valid_r;
      if (err_valid_r) begin
        integ_r    <= integ_nxt;
        corr_r     <= corr;
        push_tag_r <= err_tag_r + SYM_TAG_W'(LOOP_DELAY);
        lock_avg_r <= lock_avg_nxt;
      end
      lock_r <= (LOCK_LEVEL_W'(lock_avg_r) <= i_lock_thr);
    end
  end

  assign o_lock = lock_r;

  // ---------------------------------------------------------------------------
  // Pending corrections
  // ---------------------------------------------------------------------------
  logic [     NCO_W-1:0] fifo_apply_r [FIFO_DEPTH];
  logic [     NCO_W-1:0] fifo_after_r [FIFO_DEPTH];
  logic [ SYM_TAG_W-1:0] fifo_target_r[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] fifo_wr_r;
  logic [FIFO_PTR_W-1:0] fifo_rd_r;
  logic [     NCO_W-1:0] step_after;
  logic [     NCO_W-1:0] step_apply;

  assign step_after = i_rate + NCO_W'(integ_r >>> INT_FRAC_W);
  assign step_apply = step_after - NCO_W'(corr_r);

  always_ff @(posedge i_clk) begin
    if (push_r) begin
      fifo_apply_r[fifo_wr_r[FIFO_PTR_W-2:0]]  <= step_apply;
      fifo_after_r[fifo_wr_r[FIFO_PTR_W-2:0]]  <= step_after;
      fifo_target_r[fifo_wr_r[FIFO_PTR_W-2:0]] <= push_tag_r;
    end
  end

  logic [FIFO_PTR_W-1:0] fifo_wr_nxt;
  logic [FIFO_PTR_W-1:0] fifo_rd_nxt;
  logic                  head_valid_r;
  logic [ SYM_TAG_W-1:0] head_target_r;
  logic [     NCO_W-1:0] head_apply_r;
  logic [     NCO_W-1:0] head_after_r;
  logic                  head_from_push;

  assign fifo_wr_nxt    = fifo_wr_r + FIFO_PTR_W'(push_r);
  assign fifo_rd_nxt    = fifo_rd_r + FIFO_PTR_W'(i_corr_pop);
  assign head_from_push = fifo_rd_nxt == fifo_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fifo_wr_r    <= '0;
      fifo_rd_r    <= '0;
      head_valid_r <= 1'b0;
    end else begin
      fifo_wr_r    <= fifo_wr_nxt;
      fifo_rd_r    <= fifo_rd_nxt;
      head_valid_r <= fifo_wr_nxt != fifo_rd_nxt;
    end
  end

  // The head is kept in registers, so the NCO update starts from flops
  always_ff @(posedge i_clk) begin
    if (head_from_push) begin
      head_target_r <= push_tag_r;
      head_apply_r  <= step_apply;
      head_after_r  <= step_after;
    end else begin
      head_target_r <= fifo_target_r[fifo_rd_nxt[FIFO_PTR_W-2:0]];
      head_apply_r  <= fifo_apply_r[fifo_rd_nxt[FIFO_PTR_W-2:0]];
      head_after_r  <= fifo_after_r[fifo_rd_nxt[FIFO_PTR_W-2:0]];
    end
  end

  assign o_corr_valid      = head_valid_r;
  assign o_corr_target     = head_target_r;
  assign o_corr_step_apply = head_apply_r;
  assign o_corr_step_after = head_after_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [FIFO_PTR_W-1:0] fifo_fill;
  assign fifo_fill = fifo_wr_r - fifo_rd_r;

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    push_r |-> (int'(fifo_fill) < FIFO_DEPTH) || i_corr_pop);

  a_fifo_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_corr_pop |-> o_corr_valid);

  // A correction reaches the queue before the NCO enters its target symbol
  a_corr_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (push_r && i_nco_active) |-> ((push_tag_r - i_nco_sym) != '0) && ((push_tag_r - i_nco_sym) <= SYM_TAG_W'(LOOP_DELAY)));

  // A stop is known before the window that holds its symbol start is planned
  a_stop_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (sym_loop && !stop_req_r && (i_los_syms != '0) && (dark_run_nxt >= i_los_syms) && i_nco_active)
      |-> ((end_tag_r + SYM_TAG_W'(LOOP_DELAY) - i_nco_sym) >= SYM_TAG_W'(2)));

  // Symbol ends are at least 2 cycles apart, so the count of the previous
  // symbol is in before the next gains are formed
  a_gear_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) sym_loop |-> !err_valid_r);

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(
      i_slot_valid & i_slot_last
  ));
`endif

endmodule
