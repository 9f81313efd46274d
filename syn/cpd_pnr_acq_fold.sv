// =============================================================================
// cpd_pnr_acq_fold.sv : one rate hypothesis of the fold, for layout
// =============================================================================

// Only one hypothesis reaches the ports, so synthesis removes the NCOs and
// bins of the other eight and keeps the shared lane and clear stages.
module cpd_pnr_acq_fold
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
  import cpd_acq_pkg::*;
#(
    parameter int HYP = HYPS - 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_restart,
    input  logic                            i_fold_en,
    input  logic [FE_LANES-1:0]             i_ev_valid,
    input  logic [FE_LANES-1:0][TICK_W-1:0] i_ev_tick,
    input  logic                            i_shift,
    input  logic                            i_side_in,
    input  logic                            i_side_out,
    output logic [   BIN_W-1:0]             o_stream,
    output logic [   NCO_W-1:0]             o_phi
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic [HYPS-1:0][BIN_W-1:0] stream;
  logic [HYPS-1:0][NCO_W-1:0] phi;
  /* verilator lint_on UNUSEDSIGNAL */

  cpd_acq_fold u_fold (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_restart (i_restart),
      .i_fold_en (i_fold_en),
      .i_ev_valid(i_ev_valid),
      .i_ev_tick (i_ev_tick),
      .i_shift   (i_shift),
      .i_side_in (i_side_in),
      .i_side_out(i_side_out),
      .o_stream  (stream),
      .o_phi     (phi)
  );

  assign o_stream = stream[HYP];
  assign o_phi    = phi[HYP];

endmodule
