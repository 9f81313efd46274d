// =============================================================================
// cpd_pnr_llr_bank.sv : one LLR memory bank, for layout
// =============================================================================

// One bank of cpd_llrmem: its lane RAMs, the select between the two SISOs
// and the output register.
module cpd_pnr_llr_bank
  import cpd_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_sel_outer,
    input  logic [LLR_LANES-1:0]                i_inner_rd_en,
    input  logic [LLR_LANES-1:0][LLR_ROW_W-1:0] i_inner_rd_row,
    input  logic [LLR_LANES-1:0]                i_inner_wr_en,
    input  logic [LLR_LANES-1:0][LLR_ROW_W-1:0] i_inner_wr_row,
    input  logic [LLR_LANES-1:0][    LLR_W-1:0] i_inner_wr_data,
    input  logic [LLR_LANES-1:0]                i_outer_rd_en,
    input  logic [LLR_LANES-1:0][LLR_ROW_W-1:0] i_outer_rd_row,
    input  logic [LLR_LANES-1:0]                i_outer_wr_en,
    input  logic [LLR_LANES-1:0][LLR_ROW_W-1:0] i_outer_wr_row,
    input  logic [LLR_LANES-1:0][    LLR_W-1:0] i_outer_wr_data,
    output logic [LLR_LANES-1:0][    LLR_W-1:0] o_rd_data
);

  logic [LLR_LANES-1:0][LLR_W-1:0] ram_data;

  for (genvar l = 0; l < LLR_LANES; l++) begin : g_lane
    logic                 rd_en;
    logic [LLR_ROW_W-1:0] rd_row;
    logic                 wr_en;
    logic [LLR_ROW_W-1:0] wr_row;
    logic [    LLR_W-1:0] wr_data;

    assign rd_en   = i_sel_outer ? i_outer_rd_en[l] : i_inner_rd_en[l];
    assign rd_row  = i_sel_outer ? i_outer_rd_row[l] : i_inner_rd_row[l];
    assign wr_en   = i_sel_outer ? i_outer_wr_en[l] : i_inner_wr_en[l];
    assign wr_row  = i_sel_outer ? i_outer_wr_row[l] : i_inner_wr_row[l];
    assign wr_data = i_sel_outer ? i_outer_wr_data[l] : i_inner_wr_data[l];

    cpd_ram_1r1w #(
        .DEPTH (LLR_ROWS),
        .WIDTH (LLR_W),
        .ADDR_W(LLR_ROW_W)
    ) u_lane (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_row),
        .o_rd_data(ram_data[l]),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_row),
        .i_wr_data(wr_data)
    );
  end

  always_ff @(posedge i_clk) begin
    o_rd_data <= ram_data;
  end

endmodule
