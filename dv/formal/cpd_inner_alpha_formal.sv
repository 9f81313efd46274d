// =============================================================================
// cpd_inner_alpha_formal.sv : alpha buffer write enable equivalence harness
// =============================================================================

module cpd_inner_alpha_formal
  import cpd_pkg::*;
  import cpd_inner_pkg::*;
(
    input logic                                                    i_clk,
    input logic                                                    i_rst_n,
    input logic                                                    i_srst,
    input logic                                                    i_start,
    input m_code_e                                                 i_m_code,
    input logic                                                    i_first_iter,
    input metric_table_t                                           i_metric,
    input logic          [  ENGINES-1:0][CB_WORD_W-1:0]            i_cb_rd_data,
    input logic          [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_W-1:0] i_llr_rd_data
);

  cpd_inner u_inner (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_srst       (i_srst),
      .i_start      (i_start),
      .i_m_code     (i_m_code),
      .i_first_iter (i_first_iter),
      .i_metric     (i_metric),
      .o_busy       (),
      .o_done       (),
      .o_cb_rd_en   (),
      .o_cb_rd_addr (),
      .i_cb_rd_data (i_cb_rd_data),
      .o_llr_rd_en  (),
      .o_llr_rd_row (),
      .i_llr_rd_data(i_llr_rd_data),
      .o_llr_wr_en  (),
      .o_llr_wr_row (),
      .o_llr_wr_data()
  );

  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // ---------------------------------------------------------------------------
  // Entries waiting for their backward read
  // ---------------------------------------------------------------------------
  // An entry is needed from its write by the last chunk of a forward step to
  // its read by the backward pass. With the write enable held high, the
  // alpha buffer also takes the recursion output in every other cycle, at the
  // address of the forward token. The two buffers return the same data on
  // every read if those extra writes never land on a needed entry and every
  // read finds a needed one.
  logic [WB_ADDR_W-1:0] wr_addr;
  logic [WB_ADDR_W-1:0] rd_addr;
  logic [ WB_DEPTH-1:0] needed_r;
  logic                 wr_en;
  logic                 rd_en;

  assign wr_en   = u_inner.u_schedule.alpha_wr_en;
  assign rd_en   = u_inner.u_schedule.alpha_rd_en;
  assign wr_addr = u_inner.u_schedule.fwd_d[FWD_REC].step[WB_ADDR_W-1:0];
  assign rd_addr = u_inner.u_schedule.bwd_d[EXT_IN-1].step[WB_ADDR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      needed_r <= '0;
    end else begin
      if (rd_en) needed_r[rd_addr] <= 1'b0;
      if (wr_en) needed_r[wr_addr] <= 1'b1;
    end
  end

  a_extra_write_unneeded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) wr_en || !needed_r[wr_addr]);
  a_read_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) !rd_en || needed_r[rd_addr]);

endmodule
