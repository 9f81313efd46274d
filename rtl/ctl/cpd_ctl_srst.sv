// =============================================================================
// cpd_ctl_srst.sv : soft reset pulse generator
// =============================================================================

module cpd_ctl_srst
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_start,
    output logic o_srst,
    output logic o_srst_nxt
);

  logic [SRST_CNT_W-1:0] remain_r;
  logic [SRST_CNT_W-1:0] remain_nxt;
  logic                  active_r;
  logic                  active_nxt;

  // A new start reloads the count, so the pulse ends SRST_CYCLES after the
  // last write.
  always_comb begin
    remain_nxt = remain_r;
    if (i_start) begin
      remain_nxt = SRST_CNT_W'(SRST_CYCLES);
    end else if (remain_r != '0) begin
      remain_nxt = remain_r - 1'b1;
    end
  end

  // The units register their own copies from the next state
  assign active_nxt = (remain_nxt != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remain_r <= '0;
      active_r <= 1'b0;
    end else begin
      remain_r <= remain_nxt;
      active_r <= active_nxt;
    end
  end

  assign o_srst     = active_r;
  assign o_srst_nxt = active_nxt;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> o_srst);
  a_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_srst && !$past(
      o_srst
  )) |-> (remain_r == SRST_CNT_W'(SRST_CYCLES)));
  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) remain_r <= SRST_CNT_W'(SRST_CYCLES));
`endif

endmodule
