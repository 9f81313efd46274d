// =============================================================================
// cpd_ingest_formal.sv : slot assignment and beat packing proof harness
// =============================================================================

module cpd_ingest_formal
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_srst_nxt,
    input logic  [    FE_LANES-1:0]           i_fe_valid,
    input logic  [    FE_LANES-1:0][TS_W-1:0] i_fe_ts,
    input logic                               i_ft_en,
    input logic  [       NCO_W-1:0]           i_ft_rate,
    input logic  [       NCO_W-1:0]           i_ft_phase,
    input logic  [  TIMEBASE_W-1:0]           i_ft_start,
    input logic                               i_ft_arm,
    input logic  [GAIN_SHIFT_W-1:0]           i_loop_kp,
    input logic  [GAIN_SHIFT_W-1:0]           i_loop_ki,
    input logic  [LOCK_LEVEL_W-1:0]           i_lock_thr,
    input logic  [  DARK_RUN_W-1:0]           i_los_syms,
    input logic  [DARK_LEVEL_W-1:0]           i_los_level,
    input logic                               i_burst_stop,
    input logic                               i_mode_valid,
    input mode_t                              i_mode,
    input logic                               i_acq_preset,
    input logic  [       NCO_W-1:0]           i_acq_rate,
    input logic  [       NCO_W-1:0]           i_acq_phase,
    input logic                               i_acq_frame
);

  // Soft reset as the units see it, their copy of the free next state
  logic srst;

  assign srst = u_ingest.srst_r;

  localparam logic [NCO_W-1:0] RATE_NOMINAL = NCO_W'(SLOTS_PER_CYCLE << NCO_FRAC_W);
  localparam logic [NCO_W-1:0] RATE_SPAN = NCO_W'(13421);
  localparam logic [NCO_W-1:0] RATE_MIN = RATE_NOMINAL - RATE_SPAN;
  localparam logic [NCO_W-1:0] RATE_MAX = RATE_NOMINAL + RATE_SPAN;

  // ---------------------------------------------------------------------------
  // Reset and time base
  // ---------------------------------------------------------------------------
  // i_rst_n is held low in the first cycle and free after it. The time base
  // starts anywhere and is not reset, as in cpd_ctl.
  logic                  init_r = 1'b1;
  logic                  rst_n;
  logic [TIMEBASE_W-1:0] timebase_r;

  always_ff @(posedge i_clk) begin
    init_r     <= 1'b0;
    timebase_r <= timebase_r + 1'b1;
  end

  assign rst_n = !init_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Rate words lie within +-100 ppm of nominal. Phases, start times, event
  // window numbers, ticks, pulses and resets are free.
  always_comb begin
    assume (!i_ft_arm || ((i_ft_rate >= RATE_MIN) && (i_ft_rate <= RATE_MAX)));
    assume (!i_acq_preset || ((i_acq_rate >= RATE_MIN) && (i_acq_rate <= RATE_MAX)));
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  nco_win_t                              nco;
  logic     [   DONE_W-1:0]              nco_done;
  logic     [WIN_SLOTS-1:0]              slot_valid;
  logic     [WIN_SLOTS-1:0][COUNT_W-1:0] slot_count;
  logic     [WIN_SLOTS-1:0][ TSUM_W-1:0] slot_tsum;
  logic     [WIN_SLOTS-1:0]              slot_last;
  field_e   [WIN_SLOTS-1:0]              slot_field;
  logic                                  frame_end;

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                                 beat;
  logic     [          3:0]              evt_count;
  logic     [          3:0]              win_err_count;
  logic                                  frame_start;
  field_e                                field;
  logic                                  lock;
  logic                                  los;
  /* verilator lint_on UNUSEDSIGNAL */

  cpd_track u_track (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_srst_nxt   (i_srst_nxt),
      .i_timebase   (timebase_r),
      .i_ft_en      (i_ft_en),
      .i_ft_rate    (i_ft_rate),
      .i_ft_phase   (i_ft_phase),
      .i_ft_start   (i_ft_start),
      .i_ft_arm     (i_ft_arm),
      .i_loop_kp    (i_loop_kp),
      .i_loop_ki    (i_loop_ki),
      .i_lock_thr   (i_lock_thr),
      .i_los_syms   (i_los_syms),
      .i_los_level  (i_los_level),
      .i_burst_stop (i_burst_stop),
      .i_mode_valid (i_mode_valid),
      .i_mode       (i_mode),
      .i_acq_preset (i_acq_preset),
      .i_acq_rate   (i_acq_rate),
      .i_acq_phase  (i_acq_phase),
      .i_acq_frame  (i_acq_frame),
      .i_slot_valid (slot_valid),
      .i_slot_count (slot_count),
      .i_slot_tsum  (slot_tsum),
      .i_slot_last  (slot_last),
      .i_slot_field (slot_field),
      .i_frame_end  (frame_end),
      .o_nco        (nco),
      .o_nco_done   (nco_done),
      .o_frame_start(frame_start),
      .o_field      (field),
      .o_lock       (lock),
      .o_los        (los)
  );

  cpd_ingest u_ingest (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_srst_nxt     (i_srst_nxt),
      .i_fe_valid     (i_fe_valid),
      .i_fe_ts        (i_fe_ts),
      .i_win_num      (timebase_r[WIN_W-1:0]),
      .i_nco          (nco),
      .i_nco_done     (nco_done),
      .o_beat         (beat),
      .o_evt_count    (evt_count),
      .o_win_err_count(win_err_count),
      .o_slot_valid   (slot_valid),
      .o_slot_count   (slot_count),
      .o_slot_tsum    (slot_tsum),
      .o_slot_last    (slot_last),
      .o_slot_field   (slot_field),
      .o_frame_end    (frame_end)
  );

  // ---------------------------------------------------------------------------
  // Unit properties
  // ---------------------------------------------------------------------------
  // The properties at the end of cpd_ingest and cpd_ingest_pack, each as one
  // expression, with the same disable conditions.
  logic                                   ingest_on;
  logic                                   pack_on;
  logic                                   c_active;
  logic [    DONE_W-1:0]                  c_done;
  logic [ WIN_SLOTS-1:0][BIN_COUNT_W-1:0] c_bins;
  logic [EBUF_PTR_W-1:0]                  pack_fill;

  assign ingest_on = rst_n && !srst;
  assign pack_on   = rst_n && !u_ingest.u_pack.i_clear;
  assign c_active  = u_ingest.info_c_r.active;
  assign c_done    = u_ingest.done_c_r;
  assign c_bins    = u_ingest.bin_count_r;
  assign pack_fill = u_ingest.u_pack.fill;

  always_comb begin
    if (ingest_on) begin
      a_no_late_event :
      assert (!c_active || ((c_bins >> (BIN_COUNT_W * (int'(c_done) + 2))) == '0));
      a_done_range : assert (!c_active || (int'(c_done) <= WIN_SLOTS));
      a_open_count : assert (int'(u_ingest.open_count_r) <= FE_LANES);
      a_carry_short :
      assert (!(c_active && (u_ingest.carry_count_nxt != '0)) || (int'(c_done) == 7));
    end
    if (pack_on) begin
      a_no_overflow : assert ((int'(pack_fill) + int'(u_ingest.u_pack.data_num)) <= EBUF_SLOTS);
      a_beat_aligned : assert (u_ingest.u_pack.rd_ptr_r[2:0] == '0);
      a_guard_once : assert (!u_ingest.u_pack.sym_end || !u_ingest.u_pack.guard_ready_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Supporting invariants
  // ---------------------------------------------------------------------------
  // NCO words stay within the limits of the timing chapter, so every window
  // completes 7 to 9 slots.
  localparam logic [NCO_W-1:0] STEP_MIN = RATE_MIN - NCO_W'(FREQ_LIMIT);
  localparam logic [NCO_W-1:0] STEP_MAX = RATE_MAX + NCO_W'(FREQ_LIMIT);

  function automatic logic legal_m(input logic [SLOT_IDX_W-1:0] m);
    return (m == 8'd16) || (m == 8'd32) || (m == 8'd64) || (m == 8'd128);
  endfunction

  nco_win_t win;
  logic     data_len_ok;
  logic     next_len_ok;
  logic     win_lengths;
  logic     ft_rate_ok;
  logic     done_ok;
  logic     track_on;

  assign win = u_track.win_r;
  assign data_len_ok = legal_m(win.data_len);
  assign next_len_ok = legal_m(win.next_data_len);
  assign win_lengths = data_len_ok && next_len_ok
                       && (win.sym_len == win.data_len + (win.data_len >> 2));
  assign track_on = rst_n;
  assign ft_rate_ok = (u_track.ft_rate_r >= RATE_MIN) && (u_track.ft_rate_r <= RATE_MAX);
  assign done_ok = (int'(u_track.done_r) >= 7) && (int'(u_track.done_r) <= WIN_SLOTS);

  always_comb begin
    if (track_on) begin
      h_rate : assert ((u_track.rate_r >= RATE_MIN) && (u_track.rate_r <= RATE_MAX));
      h_step : assert ((u_track.step_r >= STEP_MIN) && (u_track.step_r <= STEP_MAX));
      h_ft_rate : assert (!u_track.ft_pending_r || ft_rate_ok);
      h_payload_m : assert (legal_m(u_track.payload_data_r));
      h_data_len : assert (!win.active || win_lengths);
      h_position : assert (!win.active || (win.pos[NCO_W-1:NCO_FRAC_W] < win.sym_len));
      h_done : assert ((u_track.done_r == '0) || done_ok);
    end
  end

  // Both units hold the same soft reset copy
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      a_srst_copies : assert (u_track.srst_r == srst);
    end
  end

endmodule
