// =============================================================================
// cpd_llrmem.sv : shared in-place LLR memory
// =============================================================================

module cpd_llrmem
  import cpd_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_sel_outer,
    input  logic [LLR_BANKS-1:0][LLR_LANES-1:0]                i_inner_rd_en,
    input  logic [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] i_inner_rd_row,
    input  logic [LLR_BANKS-1:0][LLR_LANES-1:0]                i_inner_wr_en,
    input  logic [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] i_inner_wr_row,
    input  logic [LLR_BANKS-1:0][LLR_LANES-1:0][    LLR_W-1:0] i_inner_wr_data,
    input  logic [LLR_BANKS-1:0][LLR_LANES-1:0]                i_outer_rd_en,
    input  logic [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] i_outer_rd_row,
    input  logic [LLR_BANKS-1:0][LLR_LANES-1:0]                i_outer_wr_en,
    input  logic [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] i_outer_wr_row,
    input  logic [LLR_BANKS-1:0][LLR_LANES-1:0][    LLR_W-1:0] i_outer_wr_data,
    output logic [LLR_BANKS-1:0][LLR_LANES-1:0][    LLR_W-1:0] o_rd_data
);

  assign o_rd_data = '0;

endmodule
