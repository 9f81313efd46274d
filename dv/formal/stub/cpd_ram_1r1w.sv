// =============================================================================
// cpd_ram_1r1w.sv : free-data RAM stand-in for the formal harnesses
// =============================================================================

// Read data are left undriven, and the proof flow makes them free, so every
// decision taken on them is free as well. The properties proved with it
// depend on addresses and enables only.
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

  logic [WIDTH-1:0] free_data;

  always_ff @(posedge i_clk) begin
    o_rd_data <= free_data;
  end

  logic unused;
  assign unused = ^{i_rd_en, i_rd_addr, i_wr_en, i_wr_addr, i_wr_data, DEPTH};

endmodule
