// =============================================================================
// cpd_inner_recur.sv : two-state metric recursion, one step a cycle
// =============================================================================

module cpd_inner_recur
  import cpd_pkg::*;
  import cpd_inner_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_load,
    input  sm_t          i_load_value,
    input  gamma_t [1:0] i_direct,
    input  gamma_t [1:0] i_cross,
    input  logic         i_step,
    input  logic         i_use_init,
    input  sm_t          i_init,
    output sm_t          o_metric_in,
    output sm_t          o_metric_out
);

  // The new state-1 metric is max*(direct[1], x + cross[1]) less
  // max*(direct[0], x + cross[0]), where x is the state-1 metric going in.
  // Every difference that does not involve x is formed a cycle ahead, so the
  // loop is one add, a select and one small add. The integer result is the
  // same as max* followed by normalization.

  localparam int DIFF_W = GAMMA_W + 1;
  localparam int LOOP_W = MU_W;

  // ---------------------------------------------------------------------------
  // Differences outside the loop
  // ---------------------------------------------------------------------------
  logic signed [DIFF_W-1:0] split_r  [2];
  logic signed [DIFF_W-1:0] both_r;
  logic signed [DIFF_W-1:0] direct_r;
  logic signed [DIFF_W-1:0] up_r;
  logic signed [DIFF_W-1:0] down_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < 2; e++) begin
      split_r[e] <= DIFF_W'($signed(i_direct[e])) - DIFF_W'($signed(i_cross[e]));
    end
    direct_r <= DIFF_W'($signed(i_direct[1])) - DIFF_W'($signed(i_direct[0]));
    up_r     <= DIFF_W'($signed(i_direct[1])) - DIFF_W'($signed(i_cross[0]));
    down_r   <= DIFF_W'($signed(i_cross[1])) - DIFF_W'($signed(i_direct[0]));
    both_r   <= DIFF_W'($signed(i_cross[1])) - DIFF_W'($signed(i_cross[0]));
  end

  // ---------------------------------------------------------------------------
  // Recursion
  // ---------------------------------------------------------------------------
  sm_t metric_r;
  sm_t metric_in;
  logic signed [LOOP_W-1:0] gap[2];
  logic [1:0] corr[2];
  logic [1:0] signs;
  logic signed [LOOP_W-1:0] pick;
  logic signed [LOOP_W:0] metric_sum;

  // Correction straight from the signed gap, with no negation
  function automatic logic [1:0] gap_corr(input logic signed [LOOP_W-1:0] value);
    if (value[LOOP_W-1:3] == '0) begin
      return maxstar_corr(16'(value[2:0]));
    end
    if (value[LOOP_W-1:3] == '1 && value[2:0] != '0) begin
      return maxstar_corr(16'(4'd8 - {1'b0, value[2:0]}));
    end
    return 2'd0;
  endfunction

  always_comb begin
    metric_in = i_use_init ? i_init : metric_r;
    for (int e = 0; e < 2; e++) begin
      gap[e]  = LOOP_W'(split_r[e]) - LOOP_W'(metric_in);
      corr[e] = gap_corr(gap[e]);
    end
    signs = {gap[1][LOOP_W-1], gap[0][LOOP_W-1]};
    case (signs)
      2'b00:   pick = LOOP_W'(direct_r);
      2'b01:   pick = LOOP_W'(up_r) - LOOP_W'(metric_in);
      2'b10:   pick = LOOP_W'(down_r) + LOOP_W'(metric_in);
      default: pick = LOOP_W'(both_r);
    endcase
    metric_sum = (LOOP_W + 1)'(pick) + (LOOP_W + 1)'(corr[1]) - (LOOP_W + 1)'(corr[0]);
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      metric_r <= i_load_value;
    end else if (i_step) begin
      metric_r <= o_metric_out;
    end
  end

  assign o_metric_in  = metric_in;
  assign o_metric_out = sat_sm(metric_sum);

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_load_or_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_step));
`endif

endmodule
