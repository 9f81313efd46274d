// =============================================================================
// cpd_assert_holdoff.sv : assertions held off until the first clock edge
// =============================================================================

module cpd_assert_holdoff (
    input logic i_clk
);

  // Flops cleared by the synchronous reset hold power-up values up to the
  // first edge, and the RAM address and enable checks would sample them
  // there. The control is global, so one instance serves the whole bench.
  initial begin
    $assertoff;
    @(posedge i_clk);
    @(negedge i_clk);
    $asserton;
  end

endmodule
