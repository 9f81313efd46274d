// =============================================================================
// cpd_ctl_timebase.sv : free-running 32-bit time base
// =============================================================================

module cpd_ctl_timebase
  import cpd_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic [TIMEBASE_W-1:0] o_timebase
);

  logic [TIMEBASE_W-1:0] time_r;

  // Only i_rst_n clears the count, because the front end numbers its windows
  // from it and never sees the soft reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  assign o_timebase = time_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (time_r == $past(
      time_r
  ) + 1'b1));
`endif

endmodule
