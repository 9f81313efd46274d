// =============================================================================
// cpd_fpc_counters.sv : saturating event counters of the controller
// =============================================================================

module cpd_fpc_counters
  import cpd_fpc_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_clear,
    input  fpc_event_t                               i_events,
    output logic       [NUM_COUNTERS-1:0][CNT_W-1:0] o_count
);

  logic [NUM_COUNTERS-1:0]            increment;
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] count_r;
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] count_nxt;

  // Counter order of the register map
  assign increment = {
    i_events.scan_fail,
    i_events.los,
    i_events.acq,
    i_events.limit,
    i_events.tlm_drop,
    i_events.overrun,
    i_events.timeout,
    i_events.dark,
    i_events.tick
  };

  // Clear and count
  // A clear drops an event of the same cycle.
  always_comb begin
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (i_clear) begin
        count_nxt[c] = '0;
      end else if (increment[c] && !(&count_r[c])) begin
        count_nxt[c] = count_r[c] + CNT_W'(1);
      end else begin
        count_nxt[c] = count_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_check
    a_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
        i_rst_n && !i_clear
    ) || (count_r[c] >= $past(
        count_r[c]
    )));
    a_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
        i_rst_n && !i_clear
    ) || (count_r[c] - $past(
        count_r[c]
    ) <= CNT_W'(1)));
  end
`endif

endmodule
