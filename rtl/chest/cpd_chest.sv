// =============================================================================
// cpd_chest.sv : per-codeword channel estimate and metric table
// =============================================================================

module cpd_chest
  import cpd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_srst,
    input  beat_t                     i_beat,
    input  logic                      i_cw_first,
    input  logic                      i_cw_last,
    input  m_code_e                   i_m_code,
    output logic                      o_est_valid,
    output metric_table_t             o_metric,
    output logic          [EST_W-1:0] o_ns,
    output logic          [EST_W-1:0] o_nb
);

  assign o_est_valid = 1'b0;
  assign o_metric    = '0;
  assign o_ns        = '0;
  assign o_nb        = '0;

endmodule
