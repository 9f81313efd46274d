// =============================================================================
// cpd_cwbuf.sv : codeword count buffers, header and descriptors
// =============================================================================

module cpd_cwbuf
  import cpd_pkg::*;
#(
    parameter int MAX_M = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst,

    input beat_t i_beat,
    input logic  i_fm_en,
    input mode_t i_fm_mode,
    input logic  i_abort,

    output logic  o_hdr_done,
    output logic  o_hdr_ok,
    output logic  o_hdr_corrected,
    output mode_t o_hdr_mode,
    output logic  o_mode_valid,
    output mode_t o_mode,

    output logic                         o_cw_accept,
    output logic      [ BURST_NUM_W-1:0] o_cw_burst_num,
    output logic      [  CW_COUNT_W-1:0] o_cw_num,
    output logic                         o_drop,
    output logic      [  CW_COUNT_W-1:0] o_drop_cw_num,
    output logic                         o_burst_done,
    output logic      [  CW_COUNT_W-1:0] o_cw_index,
    output hb_state_e [HALF_BUFFERS-1:0] o_hb_state,
    output logic      [ BURST_NUM_W-1:0] o_burst_num,

    output logic     o_desc_valid,
    output cw_desc_t o_desc,
    input  logic     i_desc_ready,
    input  logic     i_hb_free,

    input  logic [ENGINES-1:0]                i_cb_rd_en,
    input  logic [ENGINES-1:0][CB_ADDR_W-1:0] i_cb_rd_addr,
    output logic [ENGINES-1:0][CB_WORD_W-1:0] o_cb_rd_data,

    output beat_t                     o_est_beat,
    output logic                      o_est_first,
    output logic                      o_est_last,
    output m_code_e                   o_est_m_code,
    input  logic                      i_est_valid,
    input  metric_table_t             i_est_metric,
    input  logic          [EST_W-1:0] i_est_ns,
    input  logic          [EST_W-1:0] i_est_nb
);

  assign o_hdr_done      = 1'b0;
  assign o_hdr_ok        = 1'b0;
  assign o_hdr_corrected = 1'b0;
  assign o_hdr_mode      = '0;
  assign o_mode_valid    = 1'b0;
  assign o_mode          = '0;
  assign o_cw_accept     = 1'b0;
  assign o_cw_burst_num  = '0;
  assign o_cw_num        = '0;
  assign o_drop          = 1'b0;
  assign o_drop_cw_num   = '0;
  assign o_burst_done    = 1'b0;
  assign o_cw_index      = '0;
  assign o_hb_state      = {HALF_BUFFERS{HB_FREE}};
  assign o_burst_num     = '0;
  assign o_desc_valid    = 1'b0;
  assign o_desc          = '0;
  assign o_cb_rd_data    = '0;
  assign o_est_beat      = '0;
  assign o_est_first     = 1'b0;
  assign o_est_last      = 1'b0;
  assign o_est_m_code    = M_16;

endmodule
