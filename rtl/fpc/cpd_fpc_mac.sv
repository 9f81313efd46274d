// =============================================================================
// cpd_fpc_mac.sv : pipelined multiply-accumulate of the control law
// =============================================================================

module cpd_fpc_mac
  import cpd_fpc_pkg::*;
#(
    // The first product of a sum starts on 2^(ROUND_BASE + i_round)
    parameter int ROUND_BASE = SECT_SHIFT_BASE - 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic                      i_first,
    input  logic                      i_last,
    input  logic                      i_negate,
    input  logic        [SHIFT_W-1:0] i_round,
    input  logic signed [ COEF_W-1:0] i_coef,
    input  logic signed [ DATA_W-1:0] i_data,
    output logic                      o_done,
    output logic signed [  ACC_W-1:0] o_acc
);

  localparam int HALF_W = DATA_W / 2;
  localparam int PART_W = COEF_W + HALF_W + 1;
  localparam int PROD_W = COEF_W + DATA_W;

  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic               negate;
    logic [SHIFT_W-1:0] round;
  } tag_t;

  tag_t                     op_tag_r;
  tag_t                     part_tag_r;
  tag_t                     prod_tag_r;
  logic                     done_r;

  logic signed [COEF_W-1:0] coef_r;
  logic signed [DATA_W-1:0] data_r;
  logic signed [PART_W-1:0] part_lo_r;
  logic signed [PART_W-1:0] part_hi_r;
  logic signed [PROD_W-1:0] prod_r;
  logic signed [ ACC_W-1:0] acc_r;

  logic signed [PART_W-1:0] part_lo_nxt;
  logic signed [PART_W-1:0] part_hi_nxt;
  logic signed [PROD_W-1:0] prod_nxt;
  logic signed [ ACC_W-1:0] acc_base;
  logic signed [ ACC_W-1:0] addend;
  logic        [   ACC_W:0] acc_sum;

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_tag_r   <= '0;
      part_tag_r <= '0;
      prod_tag_r <= '0;
      done_r     <= 1'b0;
    end else begin
      op_tag_r <= '{
          valid: i_valid,
          first: i_first,
          last: i_last,
          negate: i_negate,
          round: i_round
      };
      part_tag_r <= op_tag_r;
      prod_tag_r <= part_tag_r;
      done_r <= prod_tag_r.valid && prod_tag_r.last;
    end
  end

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      coef_r <= i_coef;
      data_r <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiplier stage 1: two 24 x 12 partial products
  // ---------------------------------------------------------------------------
  assign part_lo_nxt = coef_r * $signed({1'b0, data_r[HALF_W-1:0]});
  assign part_hi_nxt = coef_r * $signed(data_r[DATA_W-1:HALF_W]);

  always_ff @(posedge i_clk) begin
    if (op_tag_r.valid) begin
      part_lo_r <= part_lo_nxt;
      part_hi_r <= part_hi_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiplier stage 2: product
  // ---------------------------------------------------------------------------
  assign prod_nxt = (PROD_W'(part_hi_r) <<< HALF_W) + PROD_W'(part_lo_r);

  always_ff @(posedge i_clk) begin
    if (part_tag_r.valid) begin
      prod_r <= prod_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate
  // ---------------------------------------------------------------------------
  // A subtraction adds the inverted product with a carry in. The carry rides
  // in an extra low bit of both operands, so the stage stays one adder.
  assign acc_base = prod_tag_r.first ? (ACC_W'(1) <<< (ROUND_BASE + int'(prod_tag_r.round))) : acc_r;
  assign addend = prod_tag_r.negate ? ~ACC_W'(prod_r) : ACC_W'(prod_r);
  assign acc_sum = {acc_base, 1'b1} + {addend, prod_tag_r.negate};

  always_ff @(posedge i_clk) begin
    if (prod_tag_r.valid) begin
      acc_r <= acc_sum[ACC_W:1];
    end
  end

  assign o_done = done_r;
  assign o_acc  = acc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A sum starts with a first product, so the accumulator never carries over
  a_first_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid && op_tag_r.valid && op_tag_r.last) || i_first);
`endif

endmodule
