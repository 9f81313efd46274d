// =============================================================================
// cpd_axis_sink.sv : AXI4-Stream sink with seeded random backpressure
// =============================================================================

module cpd_axis_sink
  import cpd_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_tvalid,
    output logic                   o_tready,
    input  logic [AXIS_DATA_W-1:0] i_tdata,
    input  logic                   i_tlast,
    input  logic                   i_tuser
);

  // ---------------------------------------------------------------------------
  // Ready pattern
  // ---------------------------------------------------------------------------
  int unsigned state;
  int          ready_permille;
  bit          hold;
  longint      stall_cycles;

  initial begin
    o_tready       = 1'b0;
    state          = 32'h1234_5678;
    ready_permille = 1000;
    hold           = 1'b0;
    stall_cycles   = 0;
  end

  task automatic set_seed(input int unsigned seed);
    state = (seed == 0) ? 32'h1234_5678 : seed;
  endtask

  task automatic set_ready(input int permille);
    ready_permille = permille;
  endtask

  task automatic set_hold(input bit value);
    hold = value;
  endtask

  // xorshift32, so that a seed gives the same pattern on every simulator
  function automatic int unsigned next_random();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  always @(posedge i_clk) begin
    if (i_tvalid && !o_tready && i_rst_n) stall_cycles++;
    #0.5;
    if (hold) o_tready = 1'b0;
    else if (ready_permille >= 1000) o_tready = 1'b1;
    else o_tready = (next_random() % 1000) < ready_permille;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_tvalid)
  else $error("AXIS: tvalid high in reset");
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_tvalid))
  else $error("AXIS: tvalid unknown");
  a_beat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid |-> !$isunknown(
      {i_tdata, i_tlast, i_tuser}
  ))
  else $error("AXIS: beat has unknown bits");
  a_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !o_tready |=> i_tvalid)
  else $error("AXIS: tvalid withdrawn before tready");
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !o_tready |=> $stable(
      {i_tdata, i_tlast, i_tuser}
  ))
  else $error("AXIS: beat changed while stalled");

endmodule
