// =============================================================================
// cpd_fakeregfile_model.sv : behaviour of a PDK register file macro
// =============================================================================

module cpd_fakeregfile_model #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Read before write when both ports meet on one address
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

`ifndef SYNTHESIS
  a_raddr_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));
  a_waddr_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in));
`endif

endmodule
