// =============================================================================
// cpd_acq_peak.sv : streaming peak search and preamble decision
// =============================================================================

module cpd_acq_peak
  import cpd_pkg::*;
  import cpd_acq_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_abort,
    input  logic                                i_start,
    // Fold stream
    input  logic [         HYPS-1:0][BIN_W-1:0] i_stream,
    output logic                                o_shift,
    output logic                                o_side_in,
    output logic                                o_side_out,
    // Settings
    input  logic [ACQ_DET_MIN_W-1:0]            i_det_min,
    input  logic [    ACQ_MUL_W-1:0]            i_det_bg_mul,
    input  logic [    ACQ_MUL_W-1:0]            i_sync_floor,
    input  logic [    ACQ_MUL_W-1:0]            i_sync_bg_mul,
    input  logic [       SUM4_W-1:0]            i_base_signal,
    // Result
    output logic                                o_winner_valid,
    output logic [        HYP_W-1:0]            o_hyp,
    output logic [    BIN_IDX_W-1:0]            o_bin,
    output logic                                o_done,
    output logic                                o_detect,
    output logic [      TOTAL_W-1:0]            o_total,
    output logic [       SUM4_W-1:0]            o_signal,
    output logic [       SUM4_W-1:0]            o_added,
    output logic [       SUM4_W-1:0]            o_gain,
    output logic                                o_added_ok,
    output logic [   SYNC_THR_W-1:0]            o_sync_thr
);

  localparam int STREAM_LEN = BINS + STREAM_EXTRA;
  localparam int CNT_W = $clog2(STREAM_LEN + 1);
  localparam int SR_LEN = STREAM_EXTRA + 1;

  // ---------------------------------------------------------------------------
  // Stream index
  // ---------------------------------------------------------------------------
  logic             run_r;
  logic [CNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      run_r   <= 1'b0;
      count_r <= '0;
    end else if (i_start) begin
      run_r   <= 1'b1;
      count_r <= CNT_W'(1);
    end else if (run_r) begin
      run_r   <= (count_r != CNT_W'(STREAM_LEN - 1));
      count_r <= count_r + 1'b1;
    end
  end

  logic             live;
  logic [CNT_W-1:0] index;

  assign live       = i_start || run_r;
  assign index      = i_start ? '0 : count_r;
  assign o_shift    = live && (index < CNT_W'(BINS));
  assign o_side_in  = live && (index < CNT_W'(STREAM_EXTRA));
  assign o_side_out = live && (index >= CNT_W'(BINS));

  // ---------------------------------------------------------------------------
  // Sliding sums
  // ---------------------------------------------------------------------------
  logic [     HYPS-1:0][ SR_LEN-1:0][BIN_W-1:0] recent_r;
  logic [     HYPS-1:0][TOTAL_W-1:0]            total_r;
  logic                                         sum_valid_r;
  logic                                         sum_first_r;
  logic                                         sum_last_r;
  logic [BIN_IDX_W-1:0]                         sum_bin_r;

  always_ff @(posedge i_clk) begin
    if (live) begin
      for (int h = 0; h < HYPS; h++) begin
        recent_r[h] <= {recent_r[h][SR_LEN-2:0], i_stream[h]};
        if (index == '0) begin
          total_r[h] <= TOTAL_W'(i_stream[h]);
        end else if (index < CNT_W'(BINS)) begin
          total_r[h] <= total_r[h] + TOTAL_W'(i_stream[h]);
        end
      end
    end
  end

  // The window of b ends 2 bins before the newest, so b = index - 5
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      sum_valid_r <= 1'b0;
      sum_first_r <= 1'b0;
      sum_last_r  <= 1'b0;
    end else begin
      sum_valid_r <= live && (index >= CNT_W'(SR_LEN - 1));
      sum_first_r <= live && (index == CNT_W'(SR_LEN - 1));
      sum_last_r  <= live && (index == CNT_W'(STREAM_LEN - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (index >= CNT_W'(BINS + 5)) begin
      sum_bin_r <= BIN_IDX_W'(index - CNT_W'(BINS + 5));
    end else begin
      sum_bin_r <= BIN_IDX_W'(index - CNT_W'(5));
    end
  end

  logic [     HYPS-1:0][SUM4_W-1:0] w_r;
  logic [     HYPS-1:0][SUM8_W-1:0] v_r;
  logic                             cand_valid_r;
  logic                             cand_first_r;
  logic                             cand_last_r;
  logic [BIN_IDX_W-1:0]             cand_bin_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HYPS; h++) begin
      logic [SUM8_W-1:0] eight;
      eight = '0;
      for (int k = 0; k < SR_LEN; k++) begin
        eight = eight + SUM8_W'(recent_r[h][k]);
      end
      w_r[h] <= SUM4_W'(recent_r[h][2]) + SUM4_W'(recent_r[h][3]) +
                SUM4_W'(recent_r[h][4]) + SUM4_W'(recent_r[h][5]);
      v_r[h] <= eight;
    end
    cand_bin_r <= sum_bin_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      cand_valid_r <= 1'b0;
      cand_first_r <= 1'b0;
      cand_last_r  <= 1'b0;
    end else begin
      cand_valid_r <= sum_valid_r;
      cand_first_r <= sum_first_r;
      cand_last_r  <= sum_last_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Best bin of each hypothesis
  // ---------------------------------------------------------------------------
  logic [HYPS-1:0][   SUM4_W-1:0] best_w_r;
  logic [HYPS-1:0][   SUM8_W-1:0] best_v_r;
  logic [HYPS-1:0][BIN_IDX_W-1:0] best_bin_r;
  logic                           best_done_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HYPS; h++) begin
      if (cand_valid_r && (cand_first_r || (w_r[h] > best_w_r[h]))) begin
        best_w_r[h]   <= w_r[h];
        best_v_r[h]   <= v_r[h];
        best_bin_r[h] <= cand_bin_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Best hypothesis, lowest on a tie
  // ---------------------------------------------------------------------------
  localparam int GROUPS = 3;
  localparam int GROUP_LEN = HYPS / GROUPS;

  typedef struct packed {
    logic [HYP_W-1:0]     hyp;
    logic [BIN_IDX_W-1:0] bin;
    logic [SUM4_W-1:0]    w;
    logic [SUM8_W-1:0]    v;
    logic [TOTAL_W-1:0]   total;
  } cand_t;

  cand_t [GROUPS-1:0] group_r;
  cand_t              win_r;
  logic               group_done_r;
  logic               win_done_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      cand_t pick;
      pick.hyp   = HYP_W'(g * GROUP_LEN);
      pick.bin   = best_bin_r[g*GROUP_LEN];
      pick.w     = best_w_r[g*GROUP_LEN];
      pick.v     = best_v_r[g*GROUP_LEN];
      pick.total = total_r[g*GROUP_LEN];
      for (int k = 1; k < GROUP_LEN; k++) begin
        if (best_w_r[g*GROUP_LEN+k] > pick.w) begin
          pick.hyp   = HYP_W'(g * GROUP_LEN + k);
          pick.bin   = best_bin_r[g*GROUP_LEN+k];
          pick.w     = best_w_r[g*GROUP_LEN+k];
          pick.v     = best_v_r[g*GROUP_LEN+k];
          pick.total = total_r[g*GROUP_LEN+k];
        end
      end
      group_r[g] <= pick;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_t pick;
    pick = group_r[0];
    for (int g = 1; g < GROUPS; g++) begin
      if (group_r[g].w > pick.w) begin
        pick = group_r[g];
      end
    end
    win_r <= pick;
  end

  // ---------------------------------------------------------------------------
  // Background, signal and decision
  // ---------------------------------------------------------------------------
  localparam int SHARE_W = TOTAL_W + 6;
  localparam int EST_BG_W = SHARE_W - BG_SHIFT;

  logic [ TOTAL_W-1:0] bg_r;
  logic [EST_BG_W-1:0] est_bg_r;
  logic [  SUM4_W-1:0] peak_w_r;
  logic [  SUM4_W-1:0] signal_r;
  logic [ TOTAL_W-1:0] total_r2;
  logic [ TOTAL_W-1:0] total_r3;
  logic                bg_done_r;
  logic                detect_r;
  logic                dec_done_r;

  logic [ TOTAL_W-1:0] bg;
  logic [ SHARE_W-1:0] share;

  assign bg    = win_r.total - TOTAL_W'(win_r.v);
  assign share = SHARE_W'(bg) * SHARE_W'(BG_SHARE);

  always_ff @(posedge i_clk) begin
    bg_r     <= bg;
    est_bg_r <= share[SHARE_W-1:BG_SHIFT];
    peak_w_r <= win_r.w;
    total_r2 <= win_r.total;
  end

  logic unused_share;
  assign unused_share = ^share[BG_SHIFT-1:0];

  localparam int PROD_W = ACQ_MUL_W + EST_BG_W;
  localparam int FLOOR_W = SUM4_W + ACQ_MUL_W;
  localparam int BGTHR_W = TOTAL_W + ACQ_MUL_W;
  localparam int MIDDLE_W = BGTHR_W + 1;
  localparam int NEED_W = ((SUM4_W > ACQ_DET_MIN_W) ? SUM4_W : ACQ_DET_MIN_W) + 1;

  logic [ SUM4_W-1:0] added_r;
  logic [ SUM4_W-1:0] gain_r;
  logic               added_ok_r;
  logic [BGTHR_W-1:0] marker_bg_r;
  logic [BGTHR_W-1:0] bg_thr_r;

  // The added signal is checked as S >= S1 + i_det_min, and the larger of
  // S - S1 and S1 is picked as S >= 2 * S1, which keeps both compares off the
  // end of the subtraction of S1.
  always_ff @(posedge i_clk) begin
    logic [SUM4_W-1:0] signal;
    logic [PROD_W-1:0] level;
    logic              above_bg;
    logic [NEED_W-1:0] need;
    logic [SUM4_W-1:0] added;
    logic [  SUM4_W:0] twice_base;
    signal     = (EST_BG_W'(peak_w_r) > est_bg_r) ? peak_w_r - SUM4_W'(est_bg_r) : '0;
    level      = PROD_W'(i_det_bg_mul) * PROD_W'(est_bg_r);
    above_bg   = (PROD_W'(signal) << 4) >= level;
    need       = NEED_W'(i_base_signal) + NEED_W'(i_det_min);
    added      = signal - i_base_signal;
    twice_base = (SUM4_W + 1)'(i_base_signal) << 1;
    signal_r    <= signal;
    added_r     <= (signal > i_base_signal) ? added : '0;
    gain_r      <= ((SUM4_W + 1)'(signal) >= twice_base) ? added : i_base_signal;
    added_ok_r  <= (NEED_W'(signal) >= need) || (i_det_min == '0);
    marker_bg_r <= BGTHR_W'(bg_r) * BGTHR_W'(MARKER_BG);
    bg_thr_r    <= BGTHR_W'(bg_r) * BGTHR_W'(i_sync_bg_mul);
    total_r3    <= total_r2;
    detect_r    <= (signal >= SUM4_W'(i_det_min)) && above_bg;
  end

  // Sync threshold. The share of the marker signal goes on top of the
  // background that every alignment collects, so that the margin over a
  // background-only match does not shrink as the background grows.
  logic [SYNC_THR_W-1:0] sync_thr_r;

  // The constant of the background term is added above the fraction bits,
  // which gives (B * mul) div 1024 + SYNC_THR_MIN after the shift.
  always_ff @(posedge i_clk) begin
    logic [ FLOOR_W-1:0] floor;
    logic [MIDDLE_W-1:0] middle;
    logic [MIDDLE_W-1:0] lowest;
    logic [MIDDLE_W-1:0] thr;
    floor  = FLOOR_W'(gain_r) * FLOOR_W'(i_sync_floor);
    middle = MIDDLE_W'(floor) + MIDDLE_W'(marker_bg_r);
    lowest = MIDDLE_W'(bg_thr_r) + (MIDDLE_W'(SYNC_THR_MIN) << BG_SHIFT);
    thr    = (middle > lowest) ? middle : lowest;
    thr    = thr >> BG_SHIFT;
    sync_thr_r <= (thr > MIDDLE_W'((1 << SYNC_THR_W) - 1)) ? '1 : SYNC_THR_W'(thr);
  end

  // ---------------------------------------------------------------------------
  // Done chain
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      best_done_r  <= 1'b0;
      group_done_r <= 1'b0;
      win_done_r   <= 1'b0;
      bg_done_r    <= 1'b0;
      dec_done_r   <= 1'b0;
    end else begin
      best_done_r  <= cand_last_r;
      group_done_r <= best_done_r;
      win_done_r   <= group_done_r;
      bg_done_r    <= win_done_r;
      dec_done_r   <= bg_done_r;
    end
  end

  assign o_winner_valid = win_done_r;
  assign o_hyp          = win_r.hyp;
  assign o_bin          = win_r.bin;
  assign o_done         = dec_done_r;
  assign o_detect       = detect_r;
  assign o_total        = total_r3;
  assign o_sync_thr     = sync_thr_r;
  assign o_signal       = signal_r;
  assign o_added        = added_r;
  assign o_gain         = gain_r;
  assign o_added_ok     = added_ok_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_start |-> !run_r);

  a_winner_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    win_done_r |-> ((win_r.hyp < HYP_W'(HYPS)) && (win_r.bin < BIN_IDX_W'(BINS))));

  a_total_covers_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    win_done_r |-> (win_r.total >= TOTAL_W'(win_r.v)));

  a_added_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) added_ok_r == (added_r >= $past(
      i_det_min
  )));

  a_gain_larger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gain_r == ((added_r > $past(
      i_base_signal
  )) ? added_r : $past(
      i_base_signal
  )));

  a_sync_thr_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sync_thr_r >= SYNC_THR_W'(SYNC_THR_MIN));
`endif

endmodule
