// =============================================================================
// cpd_outer.sv : outer convolutional BCJR decoder
// =============================================================================

module cpd_outer
  import cpd_pkg::*;
#(
    localparam int DEC_WORD_W      = 2 * WIN_LEN,
    localparam int DEC_SEG_WORDS   = (DEC_BITS_MAX / ENGINES + DEC_WORD_W - 1) / DEC_WORD_W,
    localparam int DEC_WORD_ADDR_W = $clog2(DEC_SEG_WORDS)
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic                                                       i_srst,
    input  logic                                                       i_start,
    input  rate_e                                                      i_rate,
    input  logic                                                       i_first_iter,
    input  logic                                                       i_dbuf,
    output logic                                                       o_busy,
    output logic                                                       o_done,
    output logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0]                o_llr_rd_en,
    output logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0][LLR_ROW_W-1:0] o_llr_rd_row,
    input  logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0][    LLR_W-1:0] i_llr_rd_data,
    output logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0]                o_llr_wr_en,
    output logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0][LLR_ROW_W-1:0] o_llr_wr_row,
    output logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0][    LLR_W-1:0] o_llr_wr_data,
    output logic                                                       o_dec_wr_en,
    output logic                                                       o_dec_wr_buf,
    output logic  [DEC_WORD_ADDR_W-1:0]                                o_dec_wr_word,
    output logic  [        ENGINES-1:0][DEC_WORD_W-1:0]                o_dec_wr_data
);

  assign o_busy        = 1'b0;
  assign o_done        = 1'b0;
  assign o_llr_rd_en   = '0;
  assign o_llr_rd_row  = '0;
  assign o_llr_wr_en   = '0;
  assign o_llr_wr_row  = '0;
  assign o_llr_wr_data = '0;
  assign o_dec_wr_en   = 1'b0;
  assign o_dec_wr_buf  = 1'b0;
  assign o_dec_wr_word = '0;
  assign o_dec_wr_data = '0;

endmodule
