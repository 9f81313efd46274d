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

  logic [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_W-1:0] ram_data;

  for (genvar b = 0; b < LLR_BANKS; b++) begin : g_bank
    for (genvar l = 0; l < LLR_LANES; l++) begin : g_lane
      logic                 rd_en;
      logic [LLR_ROW_W-1:0] rd_row;
      logic                 wr_en;
      logic [LLR_ROW_W-1:0] wr_row;
      logic [    LLR_W-1:0] wr_data;

      assign rd_en   = i_sel_outer ? i_outer_rd_en[b][l] : i_inner_rd_en[b][l];
      assign rd_row  = i_sel_outer ? i_outer_rd_row[b][l] : i_inner_rd_row[b][l];
      assign wr_en   = i_sel_outer ? i_outer_wr_en[b][l] : i_inner_wr_en[b][l];
      assign wr_row  = i_sel_outer ? i_outer_wr_row[b][l] : i_inner_wr_row[b][l];
      assign wr_data = i_sel_outer ? i_outer_wr_data[b][l] : i_inner_wr_data[b][l];

      cpd_ram_1r1w #(
          .DEPTH (LLR_ROWS),
          .WIDTH (LLR_W),
          .ADDR_W(LLR_ROW_W)
      ) u_lane (
          .i_clk    (i_clk),
          .i_rd_en  (rd_en),
          .i_rd_addr(rd_row),
          .o_rd_data(ram_data[b][l]),
          .i_wr_en  (wr_en),
          .i_wr_addr(wr_row),
          .i_wr_data(wr_data)
      );
    end
  end

  // Output register completes the two-cycle read
  always_ff @(posedge i_clk) begin
    o_rd_data <= ram_data;
  end

`ifndef SYNTHESIS
  // A request of the unselected SISO would be a second access on its lane
  for (genvar b = 0; b < LLR_BANKS; b++) begin : g_check_bank
    for (genvar l = 0; l < LLR_LANES; l++) begin : g_check_lane
      a_one_read :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_inner_rd_en[b][l] && i_outer_rd_en[b][l]));
      a_one_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_inner_wr_en[b][l] && i_outer_wr_en[b][l]));
      a_read_selected :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_sel_outer ? i_inner_rd_en[b][l] : i_outer_rd_en[b][l]) == 1'b0);
      a_write_selected :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_sel_outer ? i_inner_wr_en[b][l] : i_outer_wr_en[b][l]) == 1'b0);
    end
  end
`endif

endmodule
