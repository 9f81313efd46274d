// =============================================================================
// cpd_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module cpd_ram_1r1w #(
  parameter int DEPTH  = 256,
  parameter int WIDTH  = 32,
  parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Read before write on a shared address
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= mem_r[i_rd_addr];
    end
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

`ifndef SYNTHESIS
  a_rd_range : assert property (@(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH));
  a_wr_range : assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH));
`endif

endmodule
