// =============================================================================
// cpd_dbuf.sv : decision buffers, CRC pass and output port
// =============================================================================

module cpd_dbuf
  import cpd_pkg::*;
#(
    localparam int DEC_WORD_W      = 2 * WIN_LEN,
    localparam int DEC_SEG_WORDS   = (DEC_BITS_MAX / ENGINES + DEC_WORD_W - 1) / DEC_WORD_W,
    localparam int DEC_WORD_ADDR_W = $clog2(DEC_SEG_WORDS)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_srst,
    input  logic                                        i_dec_wr_en,
    input  logic                                        i_dec_wr_buf,
    input  logic  [DEC_WORD_ADDR_W-1:0]                 i_dec_wr_word,
    input  logic  [        ENGINES-1:0][DEC_WORD_W-1:0] i_dec_wr_data,
    input  logic                                        i_take,
    input  logic                                        i_take_idx,
    output logic  [          DBUFS-1:0]                 o_free,
    input  logic                                        i_dbuf_release,
    input  logic                                        i_dbuf_release_idx,
    input  logic  [          DBUFS-1:0]                 i_dbuf_hold,
    input  logic                                        i_crc_start,
    input  logic                                        i_crc_buf,
    input  rate_e                                       i_crc_rate,
    output logic                                        o_crc_busy,
    output logic                                        o_crc_done,
    output logic                                        o_crc_ok,
    input  logic                                        i_out_rd_en,
    input  logic                                        i_out_rd_buf,
    input  logic  [      DB_ADDR_W-1:0]                 i_out_rd_addr,
    output logic  [    AXIS_DATA_W-1:0]                 o_out_rd_data
);

  assign o_free        = '1;
  assign o_crc_busy    = 1'b0;
  assign o_crc_done    = 1'b0;
  assign o_crc_ok      = 1'b0;
  assign o_out_rd_data = '0;

endmodule
