// =============================================================================
// cpd_ctl_axis_sink.sv : AXI4-Stream sink with random backpressure
// =============================================================================

module cpd_ctl_axis_sink
  import cpd_pkg::*;
  import cpd_ctl_tb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_tvalid,
    output logic                   o_tready,
    input  logic [AXIS_DATA_W-1:0] i_tdata,
    input  logic                   i_tlast,
    input  logic                   i_tuser
);

  axis_beat_t beats[$];

  // Percentage of cycles with tready high
  int ready_percent = 100;
  int beats_seen = 0;
  int status_seen = 0;

  initial o_tready = 1'b0;

  always @(negedge i_clk) begin
    o_tready <= ($urandom_range(99, 0) < ready_percent);
  end

  always @(posedge i_clk) begin
    if (i_rst_n && i_tvalid && o_tready) begin
      beats.push_back('{data: i_tdata, last: i_tlast, user: i_tuser});
      beats_seen++;
      if (i_tuser) status_seen++;
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol checks
  // ---------------------------------------------------------------------------
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_tvalid && !o_tready) |=> i_tvalid);
  a_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_tvalid && !o_tready) |=> ($stable(
      i_tdata
  ) && $stable(
      i_tlast
  ) && $stable(
      i_tuser
  )));
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_tvalid);

endmodule
