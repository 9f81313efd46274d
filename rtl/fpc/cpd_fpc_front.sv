// =============================================================================
// cpd_fpc_front.sv : sample accumulation and tick generation
// =============================================================================

module cpd_fpc_front
  import cpd_fpc_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // quadrant detector samples
    input  logic                      i_qd_valid,
    input  logic      [ SAMPLE_W-1:0] i_qd_a,
    input  logic      [ SAMPLE_W-1:0] i_qd_b,
    input  logic      [ SAMPLE_W-1:0] i_qd_c,
    input  logic      [ SAMPLE_W-1:0] i_qd_d,
    // loop sets
    input  fpc_cfg_t                  i_cfg,
    input  logic                      i_pend_valid,
    input  logic      [    SPU_W-1:0] i_pend_spu,
    input  logic      [TICK_TO_W-1:0] i_pend_tick_to,
    // engine and soft reset
    input  logic                      i_busy,
    input  logic                      i_srst_hold,
    input  logic                      i_srst_clear,
    // ticks
    output logic                      o_tick_valid,
    output fpc_tick_t                 o_tick,
    output logic                      o_overrun
);

  localparam logic [TICK_TO_W-1:0] TICK_TO_RESET = TICK_TO_W'(32'h0001_0000);
  localparam logic [TICK_TO_W-1:0] ELAPSED_MAX = '1;

  logic      [    SPU_W-1:0]               spu_r;
  logic      [TICK_TO_W-1:0]               tick_to_r;
  logic      [    SPU_W-1:0]               count_r;
  logic      [          3:0][   SUM_W-1:0] sums_r;
  logic      [TICK_TO_W-1:0]               elapsed_r;
  logic                                    taken_r;
  logic                                    mark_r;
  logic                                    tick_valid_r;
  fpc_tick_t                               tick_r;
  logic                                    overrun_r;

  logic      [    SPU_W-1:0]               spu_nxt;
  logic      [TICK_TO_W-1:0]               tick_to_nxt;
  logic      [    SPU_W-1:0]               count_nxt;
  logic      [          3:0][   SUM_W-1:0] sums_nxt;
  logic      [TICK_TO_W-1:0]               elapsed_nxt;
  logic                                    taken_nxt;
  logic                                    mark_nxt;

  logic                                    take_sample;
  logic      [          3:0][   SUM_W-1:0] sample_sums;
  logic                                    update_done;
  logic                                    update_tick;
  logic                                    update_drop;
  logic                                    timeout_due;
  logic                                    timeout_tick;
  logic                                    tick;
  logic                                    boundary;
  logic                                    take_set;
  logic                                    keep_sample;
  logic      [          3:0][SAMPLE_W-1:0] sample;

  assign sample       = {i_qd_d, i_qd_c, i_qd_b, i_qd_a};

  // ---------------------------------------------------------------------------
  // Update and timeout boundaries
  // ---------------------------------------------------------------------------
  assign take_sample  = i_qd_valid && !i_srst_hold;
  assign update_done  = take_sample && (count_r == spu_r);
  assign update_tick  = update_done && !i_busy;
  assign update_drop  = update_done && i_busy;
  assign timeout_due  = !i_srst_hold && (elapsed_r >= tick_to_r);
  assign timeout_tick = timeout_due && !update_done;
  assign tick         = update_tick || timeout_tick;
  assign boundary     = update_done || timeout_tick;
  assign take_set     = boundary && i_pend_valid && !taken_r;

  always_comb begin
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      sample_sums[quadrant] = sums_r[quadrant] + SUM_W'(sample[quadrant]);
    end
  end

  // ---------------------------------------------------------------------------
  // Sums and sample count
  // ---------------------------------------------------------------------------
  // The sample of a timeout cycle opens the next update, except when that
  // update is a single sample. It is then dropped, because its update would
  // end in a cycle that is already a tick.
  assign keep_sample = take_sample && (spu_nxt != '0);

  always_comb begin
    sums_nxt  = sums_r;
    count_nxt = count_r;
    if (i_srst_clear) begin
      sums_nxt  = '0;
      count_nxt = '0;
    end else if (update_done) begin
      sums_nxt  = '0;
      count_nxt = '0;
    end else if (timeout_tick) begin
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        sums_nxt[quadrant] = keep_sample ? SUM_W'(sample[quadrant]) : '0;
      end
      count_nxt = keep_sample ? SPU_W'(1) : '0;
    end else if (take_sample) begin
      sums_nxt  = sample_sums;
      count_nxt = count_r + SPU_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Parameters in use and taken marks
  // ---------------------------------------------------------------------------
  always_comb begin
    spu_nxt     = spu_r;
    tick_to_nxt = tick_to_r;
    taken_nxt   = taken_r && i_pend_valid;
    mark_nxt    = mark_r && !tick;
    if (i_srst_clear) begin
      spu_nxt     = i_cfg.spu;
      tick_to_nxt = i_cfg.tick_to;
      taken_nxt   = 1'b0;
      mark_nxt    = 1'b0;
    end else if (take_set) begin
      spu_nxt     = i_pend_spu;
      tick_to_nxt = i_pend_tick_to;
      taken_nxt   = 1'b1;
      mark_nxt    = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Timeout timer
  // ---------------------------------------------------------------------------
  always_comb begin
    if (tick || i_srst_clear) begin
      elapsed_nxt = TICK_TO_W'(1);
    end else if (elapsed_r != ELAPSED_MAX) begin
      elapsed_nxt = elapsed_r + TICK_TO_W'(1);
    end else begin
      elapsed_nxt = elapsed_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spu_r        <= '0;
      tick_to_r    <= TICK_TO_RESET;
      count_r      <= '0;
      sums_r       <= '0;
      elapsed_r    <= TICK_TO_W'(1);
      taken_r      <= 1'b0;
      mark_r       <= 1'b0;
      tick_valid_r <= 1'b0;
      overrun_r    <= 1'b0;
    end else begin
      spu_r        <= spu_nxt;
      tick_to_r    <= tick_to_nxt;
      count_r      <= count_nxt;
      sums_r       <= sums_nxt;
      elapsed_r    <= elapsed_nxt;
      taken_r      <= taken_nxt;
      mark_r       <= mark_nxt;
      tick_valid_r <= tick;
      overrun_r    <= update_drop;
    end
  end

  // Tick contents, loaded only with a tick
  always_ff @(posedge i_clk) begin
    if (tick) begin
      tick_r.timeout  <= timeout_tick;
      tick_r.take_set <= mark_r;
      tick_r.sums     <= timeout_tick ? '0 : sample_sums;
    end
  end

  assign o_tick_valid = tick_valid_r;
  assign o_tick       = tick_r;
  assign o_overrun    = overrun_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Single-expression properties, also provable by SymbiYosys
  a_no_tick_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tick && i_srst_hold));
  a_no_tick_after_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_tick_valid || !$past(i_srst_hold));
  a_one_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(update_tick && timeout_tick));
  a_no_tick_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tick && i_busy));
  a_count_below_d :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= spu_r);
  a_overrun_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_overrun || $past(i_busy));
  a_tick_or_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_tick_valid && o_overrun));
  a_mark_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mark_r || taken_r || !i_pend_valid);
  a_spu_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && !boundary && !i_srst_clear
  ) || (spu_r == $past(
      spu_r
  ) && tick_to_r == $past(
      tick_to_r
  )));
  a_timeout_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_tick_valid || !o_tick.timeout || $past(
      elapsed_r >= tick_to_r
  ));

  // Timeout ticks keep their distance from the tick before
  a_timeout_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tick_valid |=> !(o_tick_valid && o_tick.timeout) [* TICK_TO_MIN - 1]);
`endif

endmodule
