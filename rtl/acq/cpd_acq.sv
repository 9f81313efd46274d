// =============================================================================
// cpd_acq.sv : preamble acquisition, sync and new-preamble watch
// =============================================================================

module cpd_acq
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
  import cpd_acq_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_srst,
    // Front end and time base
    input  logic     [  FE_LANES-1:0]           i_fe_valid,
    input  logic     [  FE_LANES-1:0][TS_W-1:0] i_fe_ts,
    input  logic     [TIMEBASE_W-1:0]           i_timebase,
    // cpd_ctl
    input  logic                                i_enable,
    input  logic     [ DET_MIN_W-1:0]           i_det_min,
    input  logic     [     MUL_W-1:0]           i_det_bg_mul,
    input  logic     [     MUL_W-1:0]           i_sync_floor,
    input  logic     [     MUL_W-1:0]           i_sync_bg_mul,
    input  logic     [SYNC_WIN_W-1:0]           i_sync_window,
    output logic                                o_sync_found,
    output logic                                o_sync_miss,
    output logic                                o_new_preamble,
    // cpd_track
    input  nco_win_t                            i_nco,
    output logic                                o_acq_preset,
    output logic     [     NCO_W-1:0]           o_acq_rate,
    output logic     [     NCO_W-1:0]           o_acq_phase,
    output logic                                o_acq_frame
);

  logic unused_inputs;
  assign unused_inputs = ^{i_clk, i_rst_n, i_srst, i_fe_valid, i_fe_ts, i_timebase, i_enable,
                           i_det_min, i_det_bg_mul, i_sync_floor, i_sync_bg_mul, i_sync_window,
                           i_nco};

  assign o_sync_found = 1'b0;
  assign o_sync_miss = 1'b0;
  assign o_new_preamble = 1'b0;
  assign o_acq_preset = 1'b0;
  assign o_acq_rate = NCO_W'(RATE_NOMINAL);
  assign o_acq_phase = '0;
  assign o_acq_frame = 1'b0;

endmodule
