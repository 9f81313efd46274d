// =============================================================================
// cpd_inner.sv : accumulate-PPM APP decoder, 16 engines
// =============================================================================

module cpd_inner
  import cpd_pkg::*;
#(
    parameter int MAX_M = 128
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic                                                        i_srst,
    input  logic                                                        i_start,
    input  m_code_e                                                     i_m_code,
    input  logic                                                        i_first_iter,
    input  metric_table_t                                               i_metric,
    output logic                                                        o_busy,
    output logic                                                        o_done,
    output logic          [  ENGINES-1:0]                               o_cb_rd_en,
    output logic          [  ENGINES-1:0][CB_ADDR_W-1:0]                o_cb_rd_addr,
    input  logic          [  ENGINES-1:0][CB_WORD_W-1:0]                i_cb_rd_data,
    output logic          [LLR_BANKS-1:0][LLR_LANES-1:0]                o_llr_rd_en,
    output logic          [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] o_llr_rd_row,
    input  logic          [LLR_BANKS-1:0][LLR_LANES-1:0][    LLR_W-1:0] i_llr_rd_data,
    output logic          [LLR_BANKS-1:0][LLR_LANES-1:0]                o_llr_wr_en,
    output logic          [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] o_llr_wr_row,
    output logic          [LLR_BANKS-1:0][LLR_LANES-1:0][    LLR_W-1:0] o_llr_wr_data
);

  assign o_busy        = 1'b0;
  assign o_done        = 1'b0;
  assign o_cb_rd_en    = '0;
  assign o_cb_rd_addr  = '0;
  assign o_llr_rd_en   = '0;
  assign o_llr_rd_row  = '0;
  assign o_llr_wr_en   = '0;
  assign o_llr_wr_row  = '0;
  assign o_llr_wr_data = '0;

endmodule
