// =============================================================================
// cpd_track.sv : tracking NCO, field sequencing and slot loop
// =============================================================================

module cpd_track
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_srst_nxt,
    input  logic     [  TIMEBASE_W-1:0]              i_timebase,
    input  logic                                     i_ft_en,
    input  logic     [       NCO_W-1:0]              i_ft_rate,
    input  logic     [       NCO_W-1:0]              i_ft_phase,
    input  logic     [  TIMEBASE_W-1:0]              i_ft_start,
    input  logic                                     i_ft_arm,
    input  logic     [GAIN_SHIFT_W-1:0]              i_loop_kp,
    input  logic     [GAIN_SHIFT_W-1:0]              i_loop_ki,
    input  logic     [LOCK_LEVEL_W-1:0]              i_lock_thr,
    input  logic     [  DARK_RUN_W-1:0]              i_los_syms,
    input  logic     [DARK_LEVEL_W-1:0]              i_los_level,
    input  logic                                     i_burst_stop,
    input  logic                                     i_mode_valid,
    input  mode_t                                    i_mode,
    input  logic                                     i_acq_preset,
    input  logic     [       NCO_W-1:0]              i_acq_rate,
    input  logic     [       NCO_W-1:0]              i_acq_phase,
    input  logic                                     i_acq_frame,
    input  logic     [   WIN_SLOTS-1:0]              i_slot_valid,
    input  logic     [   WIN_SLOTS-1:0][COUNT_W-1:0] i_slot_count,
    input  logic     [   WIN_SLOTS-1:0][ TSUM_W-1:0] i_slot_tsum,
    input  logic     [   WIN_SLOTS-1:0]              i_slot_last,
    input  field_e   [   WIN_SLOTS-1:0]              i_slot_field,
    input  logic                                     i_frame_end,
    output nco_win_t                                 o_nco,
    output logic     [      DONE_W-1:0]              o_nco_done,
    output logic                                     o_frame_start,
    output field_e                                   o_field,
    output logic                                     o_lock,
    output logic                                     o_los
);

  localparam int FCOUNT_W = $clog2(HEADER_SYMS);
  localparam logic [SLOT_IDX_W-1:0] FRAME_DATA = SLOT_IDX_W'(FRAME_M);
  localparam logic [SLOT_IDX_W-1:0] FRAME_LEN = SLOT_IDX_W'(FRAME_SYM_SLOTS);
  localparam logic [SYM_TAG_W-1:0] LEADIN_TAG = '1;
  localparam logic [NCO_W-1:0] PHASE_MAX = NCO_W'((LEADIN_SLOTS << NCO_FRAC_W) - 1);
  localparam logic [NCO_W-1:0] RATE_NOMINAL = NCO_W'(SLOTS_PER_CYCLE << NCO_FRAC_W);
  localparam logic [NCO_W-1:0] RATE_SPAN = NCO_W'(13421);

  // ---------------------------------------------------------------------------
  // Soft reset copy
  // ---------------------------------------------------------------------------
  logic srst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srst_r <= 1'b0;
    end else begin
      srst_r <= i_srst_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Armed start
  // ---------------------------------------------------------------------------
  logic                  ft_pending_r;
  logic [     NCO_W-1:0] ft_rate_r;
  logic [     NCO_W-1:0] ft_phase_r;
  logic [TIMEBASE_W-1:0] ft_start_r;
  logic                  fire;
  logic                  preset;

  assign fire   = ft_pending_r && i_ft_en && (i_timebase == ft_start_r);
  assign preset = i_acq_preset && !i_ft_en && !fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r || !i_ft_en) begin
      ft_pending_r <= 1'b0;
    end else if (i_ft_arm) begin
      ft_pending_r <= 1'b1;
    end else if (fire) begin
      ft_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ft_arm) begin
      ft_rate_r  <= i_ft_rate;
      ft_phase_r <= i_ft_phase;
      ft_start_r <= i_ft_start;
    end
  end

  // ---------------------------------------------------------------------------
  // NCO state
  // ---------------------------------------------------------------------------
  nco_win_t                   win_r;
  logic     [  SYM_TAG_W-1:0] sym_tag_r;
  logic     [   FCOUNT_W-1:0] fcount_r;
  logic     [      NCO_W-1:0] rate_r;
  logic     [      NCO_W-1:0] step_r;
  logic                       from_acq_r;
  logic                       frame_pend_r;
  logic                       mode_ok_r;
  logic     [ SLOT_IDX_W-1:0] payload_data_r;
  logic     [LEN_SHIFT_W-1:0] payload_shift_r;
  logic     [     DONE_W-1:0] done_r;
  logic                       frame_start_r;
  logic                       los_wait_r;
  logic                       mode_take;

  // Loop interface
  logic                       corr_valid;
  logic     [  SYM_TAG_W-1:0] corr_target;
  logic     [      NCO_W-1:0] corr_step_apply;
  logic     [      NCO_W-1:0] corr_step_after;
  logic                       corr_pop;
  logic                       stop_req;
  logic     [  SYM_TAG_W-1:0] stop_target;
  logic                       loop_lock;
  logic                       loop_clear;

  // ---------------------------------------------------------------------------
  // Window update
  // ---------------------------------------------------------------------------
  logic     [      NCO_W-1:0] sum_plain;
  logic     [      NCO_W-1:0] sum_corr;
  logic                       wrap_plain;
  logic                       wrap_corr;
  logic     [      NCO_W-1:0] pos_sum;
  logic     [ SLOT_IDX_W-1:0] sum_int;
  logic                       wrap;
  logic     [      NCO_W-1:0] pos_nxt;
  logic     [     DONE_W-1:0] done_nxt;
  logic                       frame_acq;

  // Both steps are added in parallel and the correction selects late,
  // because the adder and the wrap compare fill most of the cycle.
  assign corr_pop = win_r.active && corr_valid && (corr_target == sym_tag_r);
  assign sum_plain = win_r.pos + step_r;
  assign sum_corr = win_r.pos + corr_step_apply;
  assign wrap_plain = sum_plain[NCO_W-1:NCO_FRAC_W] >= win_r.sym_len;
  assign wrap_corr = sum_corr[NCO_W-1:NCO_FRAC_W] >= win_r.sym_len;
  assign pos_sum = corr_pop ? sum_corr : sum_plain;
  assign wrap = corr_pop ? wrap_corr : wrap_plain;
  assign sum_int = pos_sum[NCO_W-1:NCO_FRAC_W];
  assign pos_nxt = wrap ? {sum_int - win_r.sym_len, pos_sum[NCO_FRAC_W-1:0]} : pos_sum;
  assign done_nxt = DONE_W'(sum_int - win_r.pos[NCO_W-1:NCO_FRAC_W]);
  assign frame_acq = i_acq_frame && !i_ft_en && win_r.active && from_acq_r && !frame_pend_r
                     && ((win_r.field == FIELD_SYNC) || (win_r.field == FIELD_NONE));

  // ---------------------------------------------------------------------------
  // Next window
  // ---------------------------------------------------------------------------
  nco_win_t                 win_nxt;
  logic     [SYM_TAG_W-1:0] tag_nxt;
  logic     [ FCOUNT_W-1:0] fcount_nxt;
  logic                     frame_pend_nxt;
  logic                     ends_frame;
  logic                     los_end;

  always_comb begin
    win_nxt        = win_r;
    win_nxt.flush  = 1'b0;
    win_nxt.stop   = 1'b0;
    win_nxt.pos    = pos_nxt;
    tag_nxt        = sym_tag_r;
    fcount_nxt     = fcount_r;
    frame_pend_nxt = frame_pend_r || frame_acq;
    ends_frame     = 1'b0;
    los_end        = 1'b0;

    // Symbol change
    if (wrap) begin
      tag_nxt          = sym_tag_r + 1'b1;
      fcount_nxt       = (win_r.next_field == win_r.field) ? fcount_r + 1'b1 : '0;
      win_nxt.field    = win_r.next_field;
      win_nxt.emit     = win_r.next_emit;
      win_nxt.data_len = win_r.next_data_len;
      win_nxt.sym_len  = win_r.next_data_len + (win_r.next_data_len >> 2);
      if (!win_r.next_emit) begin
        ends_frame     = 1'b1;
        los_end        = stop_req && (stop_target == tag_nxt);
        win_nxt.active = 1'b0;
        win_nxt.stop   = 1'b1;
      end
      if (win_r.next_field == FIELD_HEADER) begin
        frame_pend_nxt = 1'b0;
      end
    end

    // Symbol that starts in the next window
    win_nxt.next_emit     = 1'b1;
    win_nxt.next_data_len = FRAME_DATA;
    win_nxt.next_field    = win_nxt.field;
    case (win_nxt.field)
      FIELD_NONE: begin
        win_nxt.next_field = (from_acq_r && !frame_pend_nxt) ? FIELD_SYNC : FIELD_HEADER;
      end
      FIELD_SYNC: begin
        win_nxt.next_field = frame_pend_nxt ? FIELD_HEADER : FIELD_SYNC;
      end
      FIELD_HEADER: begin
        if (fcount_nxt == FCOUNT_W'(HEADER_SYMS - 1)) begin
          win_nxt.next_field = FIELD_PAD;
        end
      end
      FIELD_PAD: begin
        if (fcount_nxt == FCOUNT_W'(PAD_SYMS - 1)) begin
          win_nxt.next_field    = FIELD_PAYLOAD;
          win_nxt.next_data_len = payload_data_r;
          win_nxt.next_emit     = mode_ok_r;
        end
      end
      FIELD_PAYLOAD: begin
        win_nxt.next_data_len = payload_data_r;
      end
      default: begin
        win_nxt.next_emit = 1'b0;
      end
    endcase
    if (stop_req && (stop_target == tag_nxt + 1'b1)) begin
      win_nxt.next_emit = 1'b0;
    end
    if (!win_nxt.next_emit) begin
      win_nxt.next_field = FIELD_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // NCO registers
  // ---------------------------------------------------------------------------
  nco_win_t load_win;
  logic [NCO_W-1:0] load_rate;
  logic [NCO_W-1:0] load_phase;

  assign load_rate  = fire ? ft_rate_r : i_acq_rate;
  assign load_phase = fire ? ft_phase_r : i_acq_phase;

  always_comb begin
    load_win               = '0;
    load_win.active        = 1'b1;
    load_win.flush         = 1'b1;
    load_win.pos           = (load_phase > PHASE_MAX) ? PHASE_MAX : load_phase;
    load_win.sym_len       = FRAME_LEN;
    load_win.data_len      = FRAME_DATA;
    load_win.emit          = 1'b0;
    load_win.field         = FIELD_NONE;
    load_win.next_data_len = FRAME_DATA;
    load_win.next_emit     = 1'b1;
    load_win.next_field    = fire ? FIELD_HEADER : FIELD_SYNC;
  end

  assign loop_clear = fire || preset || i_burst_stop;

  // A stop in the cycle after a forced start was decided by cpd_ctl before it
  // saw the frame pulse, so it belongs to the frame that the start ended and
  // leaves the new one running. The loop clear it also causes is harmless,
  // because the loop takes no slots in the first window of a frame.
  logic fired_r;
  logic stop;

  assign stop = i_burst_stop && !fired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      fired_r <= 1'b0;
    end else begin
      fired_r <= fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      win_r         <= '0;
      win_r.flush   <= 1'b1;
      sym_tag_r     <= LEADIN_TAG;
      fcount_r      <= '0;
      step_r        <= RATE_NOMINAL;
      rate_r        <= RATE_NOMINAL;
      from_acq_r    <= 1'b0;
      frame_pend_r  <= 1'b0;
      mode_ok_r     <= 1'b0;
      done_r        <= '0;
      frame_start_r <= 1'b0;
      los_wait_r    <= 1'b0;
    end else if (fire || preset) begin
      win_r         <= load_win;
      sym_tag_r     <= LEADIN_TAG;
      fcount_r      <= '0;
      step_r        <= load_rate;
      rate_r        <= load_rate;
      from_acq_r    <= preset;
      frame_pend_r  <= 1'b0;
      mode_ok_r     <= 1'b0;
      done_r        <= '0;
      frame_start_r <= fire;
      los_wait_r    <= 1'b0;
    end else if (stop) begin
      win_r         <= '0;
      win_r.flush   <= 1'b1;
      done_r        <= '0;
      frame_start_r <= 1'b0;
      los_wait_r    <= 1'b0;
    end else if (win_r.active) begin
      win_r         <= win_nxt;
      sym_tag_r     <= tag_nxt;
      fcount_r      <= fcount_nxt;
      frame_pend_r  <= frame_pend_nxt;
      done_r        <= done_nxt;
      frame_start_r <= frame_acq;
      if (corr_pop) begin
        step_r <= corr_step_after;
      end
      if (ends_frame) begin
        los_wait_r <= los_end;
      end
      if (mode_take) begin
        mode_ok_r <= 1'b1;
      end
    end else begin
      win_r.flush   <= 1'b0;
      win_r.stop    <= 1'b0;
      done_r        <= '0;
      frame_start_r <= 1'b0;
      if (i_frame_end) begin
        los_wait_r <= 1'b0;
      end
    end
  end

  assign mode_take = i_mode_valid && win_r.active && !fire && !preset && !stop
                     && ((win_r.field == FIELD_HEADER) || (win_r.field == FIELD_PAD));

  // The payload length is reset, because a frame that ends for want of a mode
  // still copies it into the window after the last pad symbol.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      payload_data_r  <= FRAME_DATA;
      payload_shift_r <= '0;
    end else if (mode_take) begin
      payload_data_r  <= SLOT_IDX_W'(FRAME_M << i_mode.m_code);
      payload_shift_r <= LEN_SHIFT_W'(i_mode.m_code);
    end
  end

  // Rate and codeword count belong to cpd_cwbuf
  logic unused_mode;
  assign unused_mode   = ^{i_mode.rate, i_mode.count_minus1};

  assign o_nco         = win_r;
  assign o_nco_done    = done_r;
  assign o_frame_start = frame_start_r;
  assign o_field       = win_r.field;
  assign o_lock        = loop_lock && win_r.active;
  assign o_los         = los_wait_r && i_frame_end;

  // ---------------------------------------------------------------------------
  // Slot loop
  // ---------------------------------------------------------------------------
  cpd_track_loop u_loop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (srst_r || loop_clear),
      .i_stats_en       (!win_r.flush),
      .i_slot_valid     (i_slot_valid),
      .i_slot_count     (i_slot_count),
      .i_slot_tsum      (i_slot_tsum),
      .i_slot_last      (i_slot_last),
      .i_slot_field     (i_slot_field),
      .i_rate           (rate_r),
      .i_kp             (i_loop_kp),
      .i_ki             (i_loop_ki),
      .i_acq_start      (preset),
      .i_payload_shift  (payload_shift_r),
      .i_lock_thr       (i_lock_thr),
      .i_los_syms       (i_los_syms),
      .i_los_level      (i_los_level),
      .i_nco_active     (win_r.active),
      .i_nco_sym        (sym_tag_r),
      .o_corr_valid     (corr_valid),
      .o_corr_target    (corr_target),
      .o_corr_step_apply(corr_step_apply),
      .o_corr_step_after(corr_step_after),
      .i_corr_pop       (corr_pop),
      .o_stop_req       (stop_req),
      .o_stop_target    (stop_target),
      .o_lock           (loop_lock)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    fire |-> ((ft_rate_r >= RATE_NOMINAL - RATE_SPAN) && (ft_rate_r <= RATE_NOMINAL + RATE_SPAN)));

  // The step keeps every window between 7 and 9 slots
  a_done_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    win_r.active |-> ((int'(done_nxt) >= 7) && (int'(done_nxt) <= WIN_SLOTS)));

  a_symbol_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    (win_r.active && wrap) |-> (pos_nxt[NCO_W-1:NCO_FRAC_W] < SLOT_IDX_W'(WIN_SLOTS)));

  a_stale_correction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    (win_r.active && corr_valid) |-> ((corr_target - sym_tag_r) <= SYM_TAG_W'(LOOP_DELAY)));
`endif

endmodule
