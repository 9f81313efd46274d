// =============================================================================
// cpd_ctl_counters.sv : saturating 32-bit event counters
// =============================================================================

module cpd_ctl_counters
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_clear,
    input  cnt_inc_t   i_inc,
    output cnt_value_t o_value
);

  cnt_value_t count_r;
  cnt_value_t count_nxt;

  // Clear and count
  // A clear meeting an increment leaves the increment, so no event is lost.
  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      logic [CNT_W-1:0] base;
      logic [  CNT_W:0] sum;
      base = i_clear ? '0 : count_r[c];
      sum = {1'b0, base} + {{(CNT_W + 1 - CNT_INC_W) {1'b0}}, i_inc[c]};
      count_nxt[c] = sum[CNT_W] ? {CNT_W{1'b1}} : sum[CNT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_value = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar c = 0; c < COUNTERS; c++) begin : g_check
    a_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> (count_r[c] >= $past(
        count_r[c]
    )));
    a_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_clear && (&count_r[c])) |=> (&count_r[c]));
  end
`endif

endmodule
