// =============================================================================
// cpd_pnr_inner.sv : one inner engine with its schedule, for layout
// =============================================================================

// The engine index is even and inside the row, so it has both neighbours and
// the straddling reads of M=16.
module cpd_pnr_inner
  import cpd_pkg::*;
  import cpd_inner_pkg::*;
#(
    parameter int ENGINE = 2
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_srst_nxt,
    input  logic                          i_start,
    input  m_code_e                       i_m_code,
    input  logic                          i_first_iter,
    input  metric_table_t                 i_metric,
    output logic                          o_busy,
    output logic                          o_done,
    output logic                          o_cb_rd_en,
    output logic          [CB_ADDR_W-1:0] o_cb_rd_addr,
    input  logic          [CB_WORD_W-1:0] i_cb_rd_data,
    output llr_req_t      [    PORTS-1:0] o_rd_req,
    input  llr_t          [LLR_LANES-1:0] i_rd_own,
    input  llr_t          [LLR_LANES-1:0] i_rd_next,
    output llr_req_t      [    PORTS-1:0] o_wr_req,
    output llr_t          [    PORTS-1:0] o_wr_data,
    input  sm_t                           i_alpha_prev,
    output sm_t                           o_alpha_end,
    input  sm_t                           i_beta_next,
    output sm_t                           o_beta_first
);

  // ---------------------------------------------------------------------------
  // Soft reset copy
  // ---------------------------------------------------------------------------
  logic srst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srst_r <= 1'b0;
    end else begin
      srst_r <= i_srst_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase control and window schedule
  // ---------------------------------------------------------------------------
  m_code_e                       m_code;
  logic                          first_iter;
  metric_table_t                 metric;
  logic                          clear;
  logic                          odd;
  tok_t                          fwd_tok;
  tok_t                          bwd_tok;
  logic                          wb_wr_en;
  logic          [WB_ADDR_W-1:0] wb_wr_addr;
  logic                          wb_rd_en;
  logic          [WB_ADDR_W-1:0] wb_rd_addr;
  logic                          alpha_wr_en;
  logic          [WB_ADDR_W-1:0] alpha_wr_addr;
  logic                          alpha_rd_en;
  logic          [WB_ADDR_W-1:0] alpha_rd_addr;
  logic                          wr_last;

  cpd_inner_schedule u_schedule (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_srst         (srst_r),
      .i_start        (i_start),
      .i_m_code       (i_m_code),
      .i_first_iter   (i_first_iter),
      .i_metric       (i_metric),
      .i_wr_last      (wr_last),
      .o_busy         (o_busy),
      .o_done         (o_done),
      .o_clear        (clear),
      .o_m_code       (m_code),
      .o_first_iter   (first_iter),
      .o_metric       (metric),
      .o_odd          (odd),
      .o_fwd          (fwd_tok),
      .o_bwd          (bwd_tok),
      .o_wb_wr_en     (wb_wr_en),
      .o_wb_wr_addr   (wb_wr_addr),
      .o_wb_rd_en     (wb_rd_en),
      .o_wb_rd_addr   (wb_rd_addr),
      .o_alpha_wr_en  (alpha_wr_en),
      .o_alpha_wr_addr(alpha_wr_addr),
      .o_alpha_rd_en  (alpha_rd_en),
      .o_alpha_rd_addr(alpha_rd_addr)
  );

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  logic [WB_W-1:0] wb_wr_data;
  logic [WB_W-1:0] wb_rd_data;
  sm_t             alpha_wr_data;
  sm_t             alpha_rd_data;

  cpd_inner_engine #(
      .ENGINE(ENGINE)
  ) u_engine (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_srst_nxt     (i_srst_nxt),
      .i_clear        (clear),
      .i_m_code       (m_code),
      .i_first_iter   (first_iter),
      .i_metric       (metric),
      .i_odd          (odd),
      .i_fwd          (fwd_tok),
      .i_bwd          (bwd_tok),
      .o_cb_rd_en     (o_cb_rd_en),
      .o_cb_rd_addr   (o_cb_rd_addr),
      .i_cb_rd_data   (i_cb_rd_data),
      .o_rd_req       (o_rd_req),
      .i_rd_own       (i_rd_own),
      .i_rd_next      (i_rd_next),
      .o_wr_req       (o_wr_req),
      .o_wr_data      (o_wr_data),
      .o_wb_wr_data   (wb_wr_data),
      .i_wb_rd_data   (wb_rd_data),
      .o_alpha_wr_data(alpha_wr_data),
      .i_alpha_rd_data(alpha_rd_data),
      .i_alpha_prev   (i_alpha_prev),
      .o_alpha_end    (o_alpha_end),
      .i_beta_next    (i_beta_next),
      .o_beta_first   (o_beta_first),
      .o_wr_last      (wr_last)
  );

  // ---------------------------------------------------------------------------
  // Window buffers, one engine wide
  // ---------------------------------------------------------------------------
  cpd_ram_1r1w #(
      .DEPTH(WB_DEPTH),
      .WIDTH(WB_W)
  ) u_window (
      .i_clk    (i_clk),
      .i_rd_en  (wb_rd_en),
      .i_rd_addr(wb_rd_addr),
      .o_rd_data(wb_rd_data),
      .i_wr_en  (wb_wr_en),
      .i_wr_addr(wb_wr_addr),
      .i_wr_data(wb_wr_data)
  );

  cpd_ram_1r1w #(
      .DEPTH(WB_DEPTH),
      .WIDTH(SM_W)
  ) u_alpha (
      .i_clk    (i_clk),
      .i_rd_en  (alpha_rd_en),
      .i_rd_addr(alpha_rd_addr),
      .o_rd_data(alpha_rd_data),
      .i_wr_en  (alpha_wr_en),
      .i_wr_addr(alpha_wr_addr),
      .i_wr_data(alpha_wr_data)
  );

endmodule
