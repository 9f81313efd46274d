// =============================================================================
// cpd_seq.sv : decode sequencer
// =============================================================================

module cpd_seq
  import cpd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_srst,
    input  logic                       i_desc_valid,
    input  cw_desc_t                   i_desc,
    output logic                       o_desc_ready,
    output logic                       o_hb_free,
    input  logic                       i_es_en,
    input  logic          [ITER_W-1:0] i_iter_max,
    output logic                       o_res_valid,
    output dec_result_t                o_res,
    input  logic                       i_res_ready,
    output logic                       o_dec_busy,
    output logic                       o_inner_start,
    output m_code_e                    o_inner_m_code,
    output logic                       o_inner_first_iter,
    output metric_table_t              o_inner_metric,
    input  logic                       i_inner_done,
    output logic                       o_outer_start,
    output rate_e                      o_outer_rate,
    output logic                       o_outer_first_iter,
    output logic                       o_outer_dbuf,
    input  logic                       i_outer_done,
    output logic                       o_sel_outer,
    input  logic          [ DBUFS-1:0] i_dbuf_free,
    output logic                       o_dbuf_take,
    output logic                       o_dbuf_take_idx,
    output logic                       o_crc_start,
    output logic                       o_crc_buf,
    output rate_e                      o_crc_rate,
    input  logic                       i_crc_done,
    input  logic                       i_crc_ok
);

  assign o_desc_ready       = 1'b0;
  assign o_hb_free          = 1'b0;
  assign o_res_valid        = 1'b0;
  assign o_res              = '0;
  assign o_dec_busy         = 1'b0;
  assign o_inner_start      = 1'b0;
  assign o_inner_m_code     = M_16;
  assign o_inner_first_iter = 1'b0;
  assign o_inner_metric     = '0;
  assign o_outer_start      = 1'b0;
  assign o_outer_rate       = RATE_1_3;
  assign o_outer_first_iter = 1'b0;
  assign o_outer_dbuf       = 1'b0;
  assign o_sel_outer        = 1'b0;
  assign o_dbuf_take        = 1'b0;
  assign o_dbuf_take_idx    = 1'b0;
  assign o_crc_start        = 1'b0;
  assign o_crc_buf          = 1'b0;
  assign o_crc_rate         = RATE_1_3;

endmodule
