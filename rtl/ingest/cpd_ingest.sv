// =============================================================================
// cpd_ingest.sv : event slot assignment, counts and beats
// =============================================================================

module cpd_ingest
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_srst,
    input  logic     [ FE_LANES-1:0]              i_fe_valid,
    input  logic     [ FE_LANES-1:0][   TS_W-1:0] i_fe_ts,
    input  logic     [    WIN_W-1:0]              i_win_num,
    input  nco_win_t                              i_nco,
    input  logic     [   DONE_W-1:0]              i_nco_done,
    output beat_t                                 o_beat,
    output logic     [          3:0]              o_evt_count,
    output logic     [          3:0]              o_win_err_count,
    output logic     [WIN_SLOTS-1:0]              o_slot_valid,
    output logic     [WIN_SLOTS-1:0][COUNT_W-1:0] o_slot_count,
    output logic     [WIN_SLOTS-1:0][ TSUM_W-1:0] o_slot_tsum,
    output logic     [WIN_SLOTS-1:0]              o_slot_last,
    output field_e   [WIN_SLOTS-1:0]              o_slot_field,
    output logic                                  o_frame_end
);

  assign o_beat          = '0;
  assign o_evt_count     = '0;
  assign o_win_err_count = '0;
  assign o_slot_valid    = '0;
  assign o_slot_count    = '0;
  assign o_slot_tsum     = '0;
  assign o_slot_last     = '0;
  assign o_slot_field    = {WIN_SLOTS{FIELD_NONE}};
  assign o_frame_end     = 1'b0;

endmodule
