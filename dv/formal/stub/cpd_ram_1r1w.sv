// =============================================================================
// cpd_ram_1r1w.sv : data-free stand-in for the formal harnesses
// =============================================================================

module cpd_ram_1r1w #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // The properties proved with it depend on addresses and enables only
  assign o_rd_data = '0;

  logic unused;
  assign unused = ^{i_clk, i_rd_en, i_rd_addr, i_wr_en, i_wr_addr, i_wr_data};

endmodule
