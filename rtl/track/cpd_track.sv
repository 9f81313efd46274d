// =============================================================================
// cpd_track.sv : tracking NCO, field sequencing and slot loop
// =============================================================================

module cpd_track
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_srst,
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

  assign o_nco         = '0;
  assign o_nco_done    = '0;
  assign o_frame_start = 1'b0;
  assign o_field       = FIELD_NONE;
  assign o_lock        = 1'b0;
  assign o_los         = 1'b0;

endmodule
