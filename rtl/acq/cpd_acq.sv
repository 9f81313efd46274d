// =============================================================================
// cpd_acq.sv : preamble acquisition, sync and new-preamble watch
// =============================================================================

module cpd_acq
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
  import cpd_acq_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_srst_nxt,
    // Front end and time base
    input  logic     [      FE_LANES-1:0]           i_fe_valid,
    input  logic     [      FE_LANES-1:0][TS_W-1:0] i_fe_ts,
    input  logic     [    TIMEBASE_W-1:0]           i_timebase,
    // cpd_ctl
    input  logic                                    i_enable,
    input  logic     [ ACQ_DET_MIN_W-1:0]           i_det_min,
    input  logic     [     ACQ_MUL_W-1:0]           i_det_bg_mul,
    input  logic     [     ACQ_MUL_W-1:0]           i_sync_floor,
    input  logic     [     ACQ_MUL_W-1:0]           i_sync_bg_mul,
    input  logic     [ACQ_SYNC_WIN_W-1:0]           i_sync_window,
    output logic                                    o_sync_found,
    output logic                                    o_sync_miss,
    output logic                                    o_new_preamble,
    // cpd_track
    input  nco_win_t                                i_nco,
    output logic                                    o_acq_preset,
    output logic     [         NCO_W-1:0]           o_acq_rate,
    output logic     [         NCO_W-1:0]           o_acq_phase,
    output logic                                    o_acq_frame
);

  localparam int BIN_SHIFT = NCO_FRAC_W - 2;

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
  // Accepted events
  // ---------------------------------------------------------------------------
  logic [FE_LANES-1:0]             ev_valid_r;
  logic [FE_LANES-1:0][TICK_W-1:0] ev_tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= '0;
    end else begin
      for (int l = 0; l < FE_LANES; l++) begin
        ev_valid_r[l] <= i_fe_valid[l] && i_enable && !srst_r
                         && (i_fe_ts[l][TS_W-1:TICK_W] == i_timebase[WIN_W-1:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < FE_LANES; l++) begin
      ev_tick_r[l] <= i_fe_ts[l][TICK_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Unit state and fold epochs
  // ---------------------------------------------------------------------------
  acq_state_e               state_r;
  logic                     fold_on_r;
  logic                     restart_r;
  logic                     second_r;
  logic                     watch_r;
  logic       [EPOCH_W-1:0] epoch_r;
  logic                     preset_r;
  logic                     new_preamble_r;

  logic                     detect_r;
  logic                     detect_watch_r;
  logic                     added_ok_r;
  logic                     done_r;
  logic                     peak_done;
  logic                     outcome;
  logic                     outcome_watch;
  logic                     added_ok;
  logic                     watching;
  logic                     judged;
  logic                     peak_detect;
  logic                     peak_detect_watch;
  logic                     peak_added_ok;
  logic                     frame;
  logic                     miss;
  logic                     stopped;
  logic                     fold_start;
  logic                     fold_watch;
  logic                     epoch_end;
  logic                     disable_now;

  assign disable_now   = srst_r || !i_enable;
  assign epoch_end     = fold_on_r && (epoch_r == EPOCH_W'(EPOCH_WINDOWS - 1));
  assign outcome       = peak_done ? peak_detect : detect_r;
  assign outcome_watch = peak_done ? peak_detect_watch : detect_watch_r;
  assign added_ok      = peak_done ? peak_added_ok : added_ok_r;

  assign watching      = watch_r && (i_nco.field != FIELD_NONE);
  assign judged        = watching ? outcome_watch : outcome;

  // The end of the watched burst restarts the fold ahead of an epoch end in
  // the same cycle, so a fold that holds payload never gives that preset.
  always_comb begin
    fold_start = 1'b0;
    fold_watch = 1'b0;
    case (state_r)
      ACQ_IDLE: fold_start = 1'b1;
      ACQ_FOLD: fold_start = watch_r && (i_nco.field == FIELD_NONE);
      ACQ_SYNC: fold_start = miss || stopped;
      ACQ_FRAMED: begin
        fold_start = (i_nco.field == FIELD_PAYLOAD) || (i_nco.field == FIELD_NONE);
        fold_watch = (i_nco.field == FIELD_PAYLOAD);
      end
      default:  fold_start = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || disable_now) begin
      state_r        <= ACQ_IDLE;
      fold_on_r      <= 1'b0;
      restart_r      <= 1'b0;
      second_r       <= 1'b0;
      watch_r        <= 1'b0;
      epoch_r        <= '0;
      preset_r       <= 1'b0;
      new_preamble_r <= 1'b0;
    end else begin
      preset_r       <= 1'b0;
      new_preamble_r <= 1'b0;
      restart_r      <= 1'b0;
      if (fold_start) begin
        state_r   <= ACQ_FOLD;
        fold_on_r <= 1'b1;
        restart_r <= 1'b1;
        second_r  <= 1'b0;
        watch_r   <= fold_watch;
        epoch_r   <= '0;
      end else if (state_r == ACQ_FOLD) begin
        if (epoch_end) begin
          epoch_r <= '0;
          if (second_r && judged && added_ok) begin
            state_r        <= ACQ_SYNC;
            fold_on_r      <= 1'b0;
            preset_r       <= 1'b1;
            new_preamble_r <= watching;
          end else if (second_r || !judged) begin
            second_r  <= 1'b0;
            restart_r <= 1'b1;
          end else begin
            second_r <= 1'b1;
          end
        end else begin
          epoch_r <= epoch_r + 1'b1;
        end
      end else if ((state_r == ACQ_SYNC) && frame) begin
        state_r <= ACQ_FRAMED;
      end
    end
  end

  // Signal of the first epoch, for the sync floor
  logic [SUM4_W-1:0] base_signal_r;
  logic [SUM4_W-1:0] peak_signal;
  logic [SUM4_W-1:0] peak_added;
  logic [SUM4_W-1:0] peak_gain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart_r) begin
      base_signal_r <= '0;
    end else if (epoch_end && !second_r) begin
      base_signal_r <= peak_signal;
    end
  end

  // Burst signal G of the last preset
  logic [SUM4_W-1:0] burst_signal_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_signal_r <= '0;
    end else if (preset_r) begin
      burst_signal_r <= peak_gain;
    end
  end

  // Watch condition
  localparam int SCALED_W = SUM4_W + WATCH_FIRST_SHIFT;

  logic [ TOTAL_W-1:0] peak_total;
  logic [SCALED_W-1:0] signal_scaled;

  assign signal_scaled = second_r ? SCALED_W'(peak_signal) << WATCH_SECOND_SHIFT
                                  : SCALED_W'(peak_signal) << WATCH_FIRST_SHIFT;
  assign peak_detect_watch = peak_detect
      && ((TOTAL_W'(peak_signal) << WATCH_TOTAL_SHIFT) >= peak_total)
      && (signal_scaled >= SCALED_W'(burst_signal_r));

  // Search outcome of the current epoch

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || disable_now || !fold_on_r || epoch_end || restart_r) begin
      detect_r       <= 1'b0;
      detect_watch_r <= 1'b0;
      added_ok_r     <= 1'b0;
      done_r         <= 1'b0;
    end else if (peak_done) begin
      detect_r       <= peak_detect;
      detect_watch_r <= peak_detect_watch;
      added_ok_r     <= peak_added_ok;
      done_r         <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fold and peak search
  // ---------------------------------------------------------------------------
  logic [      HYPS-1:0][BIN_W-1:0] stream;
  logic [      HYPS-1:0][NCO_W-1:0] phi;
  logic                             shift;
  logic                             side_in;
  logic                             side_out;
  logic                             fold_en;
  logic                             peak_start;
  logic                             winner_valid;
  logic [     HYP_W-1:0]            winner_hyp;
  logic [ BIN_IDX_W-1:0]            winner_bin;
  logic [SYNC_THR_W-1:0]            sync_thr;

  assign fold_en    = fold_on_r && (epoch_r < EPOCH_W'(FOLD_WINDOWS));
  assign peak_start = fold_on_r && (epoch_r == EPOCH_W'(FOLD_WINDOWS + 2));

  cpd_acq_fold u_fold (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_restart (restart_r),
      .i_fold_en (fold_en),
      .i_ev_valid(ev_valid_r),
      .i_ev_tick (ev_tick_r),
      .i_shift   (shift),
      .i_side_in (side_in),
      .i_side_out(side_out),
      .o_stream  (stream),
      .o_phi     (phi)
  );

  cpd_acq_peak u_peak (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (!fold_on_r || restart_r),
      .i_start       (peak_start),
      .i_stream      (stream),
      .o_shift       (shift),
      .o_side_in     (side_in),
      .o_side_out    (side_out),
      .i_det_min     (i_det_min),
      .i_det_bg_mul  (i_det_bg_mul),
      .i_sync_floor  (i_sync_floor),
      .i_sync_bg_mul (i_sync_bg_mul),
      .i_base_signal (base_signal_r),
      .o_winner_valid(winner_valid),
      .o_hyp         (winner_hyp),
      .o_bin         (winner_bin),
      .o_done        (peak_done),
      .o_detect      (peak_detect),
      .o_total       (peak_total),
      .o_signal      (peak_signal),
      .o_added       (peak_added),
      .o_gain        (peak_gain),
      .o_added_ok    (peak_added_ok),
      .o_sync_thr    (sync_thr)
  );

  // ---------------------------------------------------------------------------
  // Preset words
  // ---------------------------------------------------------------------------
  // The phase runs as an NCO of its own from the winner on, offset by the
  // peak bin, so that it is ready in whichever window the preset falls. The
  // load adds two steps because it lands two windows after the sample.
  localparam int WIDE_W = NCO_W + 2;

  logic [ NCO_W-1:0] win_phi_r;
  logic [ NCO_W-1:0] rate_r;
  logic [WIDE_W-1:0] load_step_r;
  logic [ NCO_W-1:0] phase_r;
  logic              load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= 1'b0;
    end else begin
      load_r <= winner_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [NCO_W-1:0] rate;
    if (winner_valid) begin
      rate = NCO_W'(RATE_NOMINAL + HYP_DELTA[winner_hyp]);
      win_phi_r   <= phi[winner_hyp];
      rate_r      <= rate;
      load_step_r <= (WIDE_W'(rate) << 1) - (WIDE_W'(winner_bin) << BIN_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    logic [WIDE_W-1:0] sum;
    if (load_r) begin
      sum = WIDE_W'(win_phi_r) + load_step_r;
      if (sum[WIDE_W-1]) begin
        sum = sum + WIDE_W'(SYM_NCO);
      end else if (sum >= WIDE_W'(SYM_NCO)) begin
        sum = sum - WIDE_W'(SYM_NCO);
      end
    end else begin
      sum = WIDE_W'(phase_r) + WIDE_W'(rate_r);
      if (sum >= WIDE_W'(SYM_NCO)) begin
        sum = sum - WIDE_W'(SYM_NCO);
      end
    end
    phase_r <= sum[NCO_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Sync
  // ---------------------------------------------------------------------------
  cpd_acq_sync u_sync (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_abort   (disable_now || (state_r != ACQ_SYNC)),
      .i_start   (preset_r),
      .i_thr     (sync_thr),
      .i_window  (i_sync_window),
      .i_ev_valid(ev_valid_r),
      .i_ev_tick (ev_tick_r),
      .i_nco     (i_nco),
      .o_frame   (frame),
      .o_miss    (miss),
      .o_stopped (stopped)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_acq_preset   = preset_r;
  assign o_acq_rate     = rate_r;
  assign o_acq_phase    = phase_r;
  assign o_new_preamble = new_preamble_r;
  assign o_acq_frame    = frame && (state_r == ACQ_SYNC);
  assign o_sync_found   = frame && (state_r == ACQ_SYNC);
  assign o_sync_miss    = miss && (state_r == ACQ_SYNC);

  logic unused_timebase;
  assign unused_timebase = ^i_timebase[TIMEBASE_W-1:WIN_W];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The search result is in before the epoch ends
  a_search_in_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || disable_now) epoch_end |-> (done_r || peak_done));

  a_preset_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_preset |-> (o_acq_phase < SYM_NCO));

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_acq_preset, o_acq_frame, o_sync_miss}
  ));

  a_new_preamble_with_preset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new_preamble |-> o_acq_preset);

  a_epoch_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fold_on_r |-> (epoch_r < EPOCH_W'(EPOCH_WINDOWS)));

  // No preset from a second epoch that adds less than i_det_min
  a_preset_added :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_preset |-> (peak_added >= $past(
      i_det_min
  )));

  a_preset_thr_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acq_preset |-> (sync_thr >= SYNC_THR_W'(SYNC_THR_MIN)));

  // The watch fold restarts as the search once its burst has ended
  a_watch_restart_on_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || disable_now)
    ((state_r == ACQ_FOLD) && watch_r && (i_nco.field == FIELD_NONE))
    |=> (restart_r && !watch_r && !second_r && (epoch_r == '0) && !o_acq_preset));
`endif

endmodule
