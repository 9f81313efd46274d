// =============================================================================
// cpd_acq_sync.sv : sync marker correlator and frame pulse
// =============================================================================

module cpd_acq_sync
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
  import cpd_acq_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_abort,
    input  logic                                      i_start,
    input  logic     [    SYNC_THR_W-1:0]             i_thr,
    input  logic     [ACQ_SYNC_WIN_W-1:0]             i_window,
    // Events and tracking window of the previous time base value
    input  logic     [      FE_LANES-1:0]             i_ev_valid,
    input  logic     [      FE_LANES-1:0][TICK_W-1:0] i_ev_tick,
    input  nco_win_t                                  i_nco,
    // Results
    output logic                                      o_frame,
    output logic                                      o_miss,
    output logic                                      o_stopped
);

  localparam int POS_W = NCO_INT_W + 5;
  localparam int SUM_W = COUNT_W + 1;

  typedef logic [FRAME_M-1:0][COUNT_W-1:0] counts_t;
  typedef logic [FRAME_M-1:0][INC_W-1:0] incs_t;

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  logic                        run_r;
  logic                        first_r;
  logic                        found_r;
  logic                        evaluated_r;
  logic   [    SLOT_IDX_W-1:0] prev_int_r;
  field_e                      sym_field_r;
  logic   [ACQ_SYNC_WIN_W-1:0] sym_idx_r;
  logic   [    SYNC_THR_W-1:0] thr_r;
  logic   [ACQ_SYNC_WIN_W-1:0] window_r;
  logic                        frame_r;
  logic                        miss_r;

  logic                        live;
  logic   [    SLOT_IDX_W-1:0] pos_int;
  logic                        new_sym;

  assign live    = run_r && i_nco.active;
  assign pos_int = i_nco.pos[NCO_W-1:NCO_FRAC_W];
  assign new_sym = !first_r && (pos_int < prev_int_r);

  // ---------------------------------------------------------------------------
  // Slot of every event
  // ---------------------------------------------------------------------------
  incs_t inc_cur;
  incs_t inc_next;

  always_comb begin
    logic [   POS_W-1:0] tick_pos;
    logic [SLOT_IDX_W:0] slot;
    logic                spill;
    inc_cur  = '0;
    inc_next = '0;
    for (int l = 0; l < FE_LANES; l++) begin
      tick_pos = POS_W'(i_nco.pos[NCO_W-1:NCO_FRAC_W-4]) + POS_W'(i_ev_tick[l])
                 + POS_W'(i_nco.pos[NCO_FRAC_W-5]);
      slot = (SLOT_IDX_W + 1)'(tick_pos >> 4);
      spill = slot >= {1'b0, i_nco.sym_len};
      if (spill) begin
        slot = slot - {1'b0, i_nco.sym_len};
      end
      for (int j = 0; j < FRAME_M; j++) begin
        if (i_ev_valid[l] && (slot == (SLOT_IDX_W + 1)'(j))) begin
          if (spill && (i_nco.next_field == FIELD_SYNC)) begin
            inc_next[j] = inc_next[j] + 1'b1;
          end else if (!spill && (i_nco.field == FIELD_SYNC)) begin
            inc_cur[j] = inc_cur[j] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot counts of the current and the next symbol
  // ---------------------------------------------------------------------------
  function automatic counts_t add_counts(input counts_t base, input incs_t inc);
    counts_t             result;
    logic    [SUM_W-1:0] sum;
    for (int j = 0; j < FRAME_M; j++) begin
      sum       = SUM_W'(base[j]) + SUM_W'(inc[j]);
      result[j] = (sum > SUM_W'(COUNT_MAX)) ? COUNT_W'(COUNT_MAX) : sum[COUNT_W-1:0];
    end
    return result;
  endfunction

  counts_t count_r;
  counts_t spill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      count_r <= '0;
      spill_r <= '0;
    end else if (live) begin
      if (new_sym) begin
        count_r <= add_counts(spill_r, inc_cur);
        spill_r <= add_counts('0, inc_next);
      end else begin
        count_r <= add_counts(count_r, inc_cur);
        spill_r <= add_counts(spill_r, inc_next);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Partial matches
  // ---------------------------------------------------------------------------
  // acc_r[j] is the match, so far, of the alignment whose marker symbol 30
  // falls j symbols after the last complete one.
  logic [CORR_SYMS-1:1][MATCH_W-1:0] acc_r;
  logic                              sym_done;

  assign sym_done = live && new_sym && (sym_field_r == FIELD_SYNC);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      acc_r <= '0;
    end else if (sym_done) begin
      for (int j = 1; j < CORR_SYMS - 1; j++) begin
        acc_r[j] <= acc_r[j+1] + MATCH_W'(count_r[SYNC_TABLE[CORR_SYMS-1-j]]);
      end
      acc_r[CORR_SYMS-1] <= MATCH_W'(count_r[SYNC_TABLE[0]]);
    end
  end

  // ---------------------------------------------------------------------------
  // Evaluation and frame pulse
  // ---------------------------------------------------------------------------
  logic               eval;
  logic [MATCH_W-1:0] match;
  logic               hit;
  logic               last_try;
  logic               frame_window;
  logic               frame_nxt;

  assign eval = live && !new_sym && !evaluated_r && !found_r && (i_nco.field == FIELD_SYNC)
                && (pos_int >= SLOT_IDX_W'(EVAL_SLOT));
  assign match = acc_r[1] + MATCH_W'(count_r[SYNC_TABLE[CORR_SYMS-1]]);
  assign hit = eval && ({1'b0, match} >= (MATCH_W + 1)'(thr_r));
  assign last_try = (sym_idx_r == window_r - 1'b1);
  assign frame_window = new_sym || (pos_int >= SLOT_IDX_W'(FRAME_SLOT));
  assign frame_nxt = live && (hit || found_r) && frame_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      run_r       <= 1'b0;
      first_r     <= 1'b0;
      found_r     <= 1'b0;
      evaluated_r <= 1'b0;
      sym_idx_r   <= '0;
      frame_r     <= 1'b0;
      miss_r      <= 1'b0;
    end else if (i_start) begin
      run_r       <= 1'b1;
      first_r     <= 1'b1;
      found_r     <= 1'b0;
      evaluated_r <= 1'b0;
      sym_idx_r   <= '0;
      frame_r     <= 1'b0;
      miss_r      <= 1'b0;
    end else begin
      frame_r <= frame_nxt;
      miss_r  <= eval && !hit && last_try;
      if (live) begin
        first_r <= 1'b0;
        if (new_sym) begin
          evaluated_r <= 1'b0;
        end
        if (eval) begin
          evaluated_r <= 1'b1;
          sym_idx_r   <= sym_idx_r + 1'b1;
        end
        if (hit && !frame_window) begin
          found_r <= 1'b1;
        end
        if (frame_nxt || (eval && !hit && last_try)) begin
          run_r   <= 1'b0;
          found_r <= 1'b0;
        end
      end else if (run_r) begin
        run_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (live) begin
      prev_int_r <= pos_int;
      if (new_sym || first_r) begin
        sym_field_r <= i_nco.field;
      end
    end
    if (i_start) begin
      thr_r    <= i_thr;
      window_r <= i_window;
    end
  end

  // Emit flags and the data lengths are cpd_ingest's business
  logic unused_nco;
  assign unused_nco = ^{i_nco.flush, i_nco.stop, i_nco.data_len, i_nco.emit, i_nco.next_data_len,
                        i_nco.next_emit, i_nco.pos[NCO_FRAC_W-6:0]};

  assign o_frame = frame_r;
  assign o_miss = miss_r;
  assign o_stopped = run_r && !i_nco.active;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_frame_miss_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) !(frame_r && miss_r));

  // The first window of a symbol lies before slot 9, so slot 9 completes
  // only in a later window of the same symbol
  a_eval_not_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    (live && new_sym) |-> (pos_int < SLOT_IDX_W'(EVAL_SLOT)));

  a_sync_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    (live && (i_nco.field == FIELD_SYNC)) |-> (i_nco.sym_len == SLOT_IDX_W'(FRAME_SYM_SLOTS)));
`endif

endmodule
