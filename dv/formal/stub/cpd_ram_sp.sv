// =============================================================================
// cpd_ram_sp.sv : data-free stand-in for the formal harnesses
// =============================================================================

module cpd_ram_sp #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Ownership does not depend on the stored counts
  assign o_rdata = '0;

  logic unused;
  assign unused = ^{i_clk, i_en, i_we, i_addr, i_wdata};

endmodule
