// =============================================================================
// cpd_inner_engine.sv : free-output engine stand-in for the formal harnesses
// =============================================================================

// Every output is left undriven, and the proof flow makes it free. A harness
// that uses it states what it needs of o_wr_last as an assumption.
module cpd_inner_engine
  import cpd_pkg::*;
  import cpd_inner_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_srst_nxt,
    input  logic                          i_clear,
    input  m_code_e                       i_m_code,
    input  logic                          i_first_iter,
    input  metric_table_t                 i_metric,
    input  logic                          i_odd,
    input  tok_t                          i_fwd,
    input  tok_t                          i_bwd,
    output logic                          o_cb_rd_en,
    output logic          [CB_ADDR_W-1:0] o_cb_rd_addr,
    input  logic          [CB_WORD_W-1:0] i_cb_rd_data,
    output llr_req_t      [    PORTS-1:0] o_rd_req,
    input  llr_t          [LLR_LANES-1:0] i_rd_own,
    input  llr_t          [LLR_LANES-1:0] i_rd_next,
    output llr_req_t      [    PORTS-1:0] o_wr_req,
    output llr_t          [    PORTS-1:0] o_wr_data,
    output logic          [     WB_W-1:0] o_wb_wr_data,
    input  logic          [     WB_W-1:0] i_wb_rd_data,
    output sm_t                           o_alpha_wr_data,
    input  sm_t                           i_alpha_rd_data,
    input  sm_t                           i_alpha_prev,
    output sm_t                           o_alpha_end,
    input  sm_t                           i_beta_next,
    output sm_t                           o_beta_first,
    output logic                          o_wr_last
);

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_srst_nxt, i_clear, i_m_code, i_first_iter, i_metric, i_odd,
                    i_fwd, i_bwd, i_cb_rd_data, i_rd_own, i_rd_next, i_wb_rd_data,
                    i_alpha_rd_data, i_alpha_prev, i_beta_next, ENGINE};

endmodule
