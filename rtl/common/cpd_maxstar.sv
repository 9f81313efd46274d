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
  logic        [  W:0] diff_abs;
  logic signed [W-1:0] larger;
  logic        [  1:0] corr;

  assign diff     = {i_a[W-1], i_a} - {i_b[W-1], i_b};
  assign diff_abs = diff[W] ? -diff : diff;
  assign larger   = diff[W] ? i_b : i_a;
  assign corr     = (diff_abs >= (W + 1)'(CORR_IDX)) ? 2'd0 : maxstar_corr(16'(diff_abs));
  assign o_y      = larger + W'(corr);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Larger input kept, ties to i_a, and the table's correction only near a tie.
  // A wrap past the top of W is checked where the inputs are registered.
  always_comb begin
    a_larger : assert (diff[W] ? (i_b > i_a) : (i_a >= i_b));
    a_corr_far : assert ((diff_abs < (W + 1)'(CORR_IDX)) || (corr == 2'd0));
    a_corr_tie : assert ((corr != 2'd3) || (diff == '0));
  end
`endif

endmodule
