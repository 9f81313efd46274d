// =============================================================================
// cpd_track_loop.sv : free-output loop stand-in for the formal harnesses
// =============================================================================

// Every output is left undriven, and the proof flow makes it free in every
// cycle. The steps are then assumed to lie in the range that the loop filter
// limits allow, so the NCO sees any correction the loop could give, in any
// window, and any loss-of-signal request.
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

  // ---------------------------------------------------------------------------
  // Step limits
  // ---------------------------------------------------------------------------
  // The frequency term I >>> 8 lies within +-2^14 NCO units and the phase
  // correction c within +-2^20.
  localparam int FREQ_SPAN = FREQ_LIMIT;
  localparam int CORR_SPAN = CORR_LIMIT;

  logic signed [FREQ_W:0] free_freq;
  logic signed [CORR_W:0] free_corr;

  assign o_corr_step_after = i_rate + NCO_W'(free_freq);
  assign o_corr_step_apply = o_corr_step_after - NCO_W'(free_corr);

  always_comb begin
    assume ((free_freq >= -FREQ_SPAN) && (free_freq <= FREQ_SPAN));
    assume ((free_corr >= -CORR_SPAN) && (free_corr <= CORR_SPAN));
  end

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_clear, i_stats_en, i_slot_valid, i_slot_count, i_slot_tsum,
                    i_slot_last, i_slot_field, i_kp, i_ki, i_acq_start, i_payload_shift,
                    i_lock_thr, i_los_syms, i_los_level, i_nco_active, i_nco_sym, i_corr_pop};

endmodule
