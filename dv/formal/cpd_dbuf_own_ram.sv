// =============================================================================
// cpd_dbuf_own_ram.sv : free-data RAM for the ownership proof
// =============================================================================

// Stands in for cpd_ram_1r1w in the ownership proof. Read data are left
// undriven and made free by the proof script, so the CRC result and every
// decision the control takes on it are free as well.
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
