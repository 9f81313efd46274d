// =============================================================================
// cpd_maxstar.sv : max* with the 3-bit correction table
// =============================================================================

module cpd_maxstar #(
    parameter int W = 12
) (
    input  logic signed [W-1:0] i_a,
    input  logic signed [W-1:0] i_b,
    output logic signed [W-1:0] o_y
);

  import cpd_pkg::*;

  logic signed [  W:0] diff;
  logic signed [W-1:0] larger;
  logic        [  1:0] corr;

  // The correction is looked up from the signed difference, so no negation
  // sits between the subtraction and the final add. A negative difference of
  // -1 to -7 has all-ones upper bits and low bits 8 - |a - b|.
  always_comb begin
    if (diff[W:3] == '0) begin
      corr = maxstar_corr(16'(diff[2:0]));
    end else if (diff[W:3] == '1 && diff[2:0] != 3'd0) begin
      corr = maxstar_corr(16'(4'd8 - {1'b0, diff[2:0]}));
    end else begin
      corr = 2'd0;
    end
  end

  assign diff   = {i_a[W-1], i_a} - {i_b[W-1], i_b};
  assign larger = diff[W] ? i_b : i_a;
  assign o_y    = larger + W'(corr);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Larger input kept, ties to i_a, and the table's correction only near a tie.
  // A wrap past the top of W is checked where the inputs are registered.
  logic [W:0] diff_abs;

  assign diff_abs = diff[W] ? -diff : diff;

  always_comb begin
    a_larger : assert (diff[W] ? (i_b > i_a) : (i_a >= i_b));
    a_corr_far : assert ((diff_abs < (W + 1)'(CORR_IDX)) || (corr == 2'd0));
    a_corr_tie : assert ((corr != 2'd3) || (diff == '0));
    a_corr_table :
    assert ((diff_abs >= (W + 1)'(CORR_IDX)) || (corr == maxstar_corr(16'(diff_abs))));
  end
`endif

endmodule
