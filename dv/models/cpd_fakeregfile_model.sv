// =============================================================================
// cpd_fakeregfile_model.sv : behaviour of a PDK register file macro
// =============================================================================

// Either read-during-write option selects the collision count below
`ifdef CPD_RAM_RDW_NEW
`define CPD_RAM_RDW_OPTION
`endif
`ifdef CPD_RAM_RDW_X
`define CPD_RAM_RDW_OPTION
`endif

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

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
`ifdef CPD_RAM_RDW_OPTION

  // The two ports are taken to share one clock, as every wrapper connects
  // them, so a collision is a read and a write at one edge. The word read
  // then is the one written, or under CPD_RAM_RDW_X an unknown word, drawn
  // afresh each time under two-state simulation.
  logic collide;

  assign collide = ren_in && wen_in && (raddr_in == waddr_in);

  function automatic logic [WIDTH-1:0] collision_word();
`ifdef CPD_RAM_RDW_NEW
    return (mem_r[raddr_in] & ~wmask_in) | (wdata_in & wmask_in);
`elsif VERILATOR
    logic [WIDTH-1:0] word;
    word = '0;
    for (int k = 0; k < WIDTH; k += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
`else
    return 'x;
`endif
  endfunction

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= collide ? collision_word() : mem_r[raddr_in];
    end
  end

`else

  // Read before write when both ports meet on one address
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

`endif

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_raddr_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));
  a_waddr_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in));

`ifdef CPD_RAM_RDW_OPTION
  // Collision count, so a run under either option shows whether the option
  // ever acted
  int unsigned collisions;

  initial collisions = 0;

  always @(posedge rclk) begin
    if (collide) begin
      collisions <= collisions + 1;
    end
  end

  final begin
    if (collisions != 0) begin
      $display("RDW %m: %0d reads met a write on one address", collisions);
    end
  end
`endif
`endif

endmodule
