// =============================================================================
// cpd_ctl_queue.sv : ordered record queue
// =============================================================================

module cpd_ctl_queue
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_srst,
    // Pushes
    input  logic                             i_cw_accept,
    input  logic         [  BURST_NUM_W-1:0] i_cw_burst_num,
    input  logic         [   CW_COUNT_W-1:0] i_cw_num,
    input  logic                             i_event_valid,
    input  event_rec_t                       i_event,
    // Head
    output logic                             o_head_valid,
    output queue_entry_t                     o_head,
    input  logic                             i_pop,
    // Status and counts
    output logic         [QUEUE_LEVEL_W-1:0] o_level,
    output logic                             o_event_lost,
    output logic         [    CNT_INC_W-1:0] o_discarded
);

  queue_entry_t [  QUEUE_DEPTH-1:0] entry_r;
  logic         [  QUEUE_PTR_W-1:0] rd_ptr_r;
  logic         [  QUEUE_PTR_W-1:0] wr_ptr_r;
  logic         [QUEUE_LEVEL_W-1:0] level_r;
  logic         [QUEUE_LEVEL_W-1:0] cw_level_r;
  logic                             overflow_pending_r;
  logic                             event_lost_r;
  logic         [    CNT_INC_W-1:0] discarded_r;

  logic                             push_cw;
  logic                             push_event;
  logic                             event_refused;
  logic                             pop_cw;
  logic         [  QUEUE_PTR_W-1:0] event_slot;
  queue_entry_t                     cw_entry;
  queue_entry_t                     event_entry;

  // ---------------------------------------------------------------------------
  // Push and pop
  // ---------------------------------------------------------------------------
  // Event records may take only half of the entries, which keeps room for
  // every codeword the half-buffers and decision buffers can hold.
  assign push_cw = i_cw_accept && !i_srst;
  assign push_event = i_event_valid && !i_srst
                      && ((level_r - cw_level_r) < QUEUE_LEVEL_W'(EVENT_LIMIT));
  assign event_refused = i_event_valid && !i_srst && !push_event;
  assign pop_cw = i_pop && o_head.is_cw;
  assign event_slot = push_cw ? wr_ptr_r + 1'b1 : wr_ptr_r;

  always_comb begin
    cw_entry               = '0;
    cw_entry.is_cw         = 1'b1;
    cw_entry.overflow      = overflow_pending_r;
    cw_entry.rec.rec_type  = REC_CODEWORD;
    cw_entry.rec.cw_num    = i_cw_num;
    cw_entry.rec.burst_num = i_cw_burst_num;

    event_entry            = '0;
    event_entry.is_cw      = 1'b0;
    event_entry.overflow   = overflow_pending_r && !push_cw;
    event_entry.rec        = i_event;
  end

  always_ff @(posedge i_clk) begin
    if (push_cw) begin
      entry_r[wr_ptr_r] <= cw_entry;
    end
    if (push_event) begin
      entry_r[event_slot] <= event_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r           <= '0;
      wr_ptr_r           <= '0;
      level_r            <= '0;
      cw_level_r         <= '0;
      overflow_pending_r <= 1'b0;
      event_lost_r       <= 1'b0;
      discarded_r        <= '0;
    end else begin
      event_lost_r <= event_refused;

      // Everything queued is dropped for the whole soft reset, and each
      // codeword among it is counted once.
      if (i_srst) begin
        rd_ptr_r    <= '0;
        wr_ptr_r    <= '0;
        level_r     <= '0;
        cw_level_r  <= '0;
        discarded_r <= CNT_INC_W'(cw_level_r) + CNT_INC_W'(i_cw_accept);
      end else begin
        discarded_r <= '0;
        rd_ptr_r <= rd_ptr_r + QUEUE_PTR_W'(i_pop);
        wr_ptr_r <= wr_ptr_r + QUEUE_PTR_W'(push_cw) + QUEUE_PTR_W'(push_event);
        level_r     <= level_r + QUEUE_LEVEL_W'(push_cw) + QUEUE_LEVEL_W'(push_event)
                       - QUEUE_LEVEL_W'(i_pop);
        cw_level_r <= cw_level_r + QUEUE_LEVEL_W'(push_cw) - QUEUE_LEVEL_W'(pop_cw);
      end

      if (event_refused) begin
        overflow_pending_r <= 1'b1;
      end else if (push_cw || push_event) begin
        overflow_pending_r <= 1'b0;
      end
    end
  end

  assign o_head_valid = (level_r != '0);
  assign o_head       = entry_r[rd_ptr_r];
  assign o_level      = level_r;
  assign o_event_lost = event_lost_r;
  assign o_discarded  = discarded_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Single-expression properties, also proved by make formal
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    (level_r + QUEUE_LEVEL_W'(push_cw) + QUEUE_LEVEL_W'(push_event))
      <= QUEUE_LEVEL_W'(QUEUE_DEPTH));
  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || o_head_valid);
  a_cw_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cw_level_r <= level_r);
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (QUEUE_PTR_W'(wr_ptr_r - rd_ptr_r) == level_r[QUEUE_PTR_W-1:0]));
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) !$past(
      o_head_valid && !i_pop && i_rst_n && !i_srst
  ) || (o_head == $past(
      o_head
  )));
`endif

endmodule
