// =============================================================================
// cpd_ingest_pack.sv : data slot repacking into symbol-aligned beats
// =============================================================================

module cpd_ingest_pack
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_clear,
    input  logic   [WIN_SLOTS-1:0]              i_slot_done,
    input  logic   [WIN_SLOTS-1:0]              i_slot_data,
    input  logic   [WIN_SLOTS-1:0]              i_slot_first,
    input  logic   [WIN_SLOTS-1:0]              i_slot_last,
    input  logic   [WIN_SLOTS-1:0]              i_slot_end,
    input  logic   [WIN_SLOTS-1:0][COUNT_W-1:0] i_slot_count,
    input  field_e [WIN_SLOTS-1:0]              i_slot_field,
    input  logic                                i_stop,
    output beat_t                               o_beat,
    output logic                                o_frame_end
);

  localparam int EBUF_IDX_W = EBUF_PTR_W - 1;
  localparam int POS_W = $clog2(WIN_SLOTS + 1);
  localparam int GUARD_CYCLE_W = $clog2(WIN_SLOTS * COUNT_MAX + 1);

  // ---------------------------------------------------------------------------
  // Compaction of the data slots
  // ---------------------------------------------------------------------------
  logic   [WIN_SLOTS-1:0]              data_mask;
  logic   [WIN_SLOTS-1:0][  POS_W-1:0] data_pos;
  logic   [    POS_W-1:0]              data_num;
  logic   [WIN_SLOTS-1:0][COUNT_W-1:0] packed_count;
  logic   [WIN_SLOTS-1:0]              packed_first;
  logic   [WIN_SLOTS-1:0]              packed_last;
  field_e [WIN_SLOTS-1:0]              packed_field;

  assign data_mask = i_slot_done & i_slot_data;

  always_comb begin
    data_num = '0;
    for (int k = 0; k < WIN_SLOTS; k++) begin
      data_pos[k] = data_num;
      data_num    = data_num + POS_W'(data_mask[k]);
    end

    for (int o = 0; o < WIN_SLOTS; o++) begin
      packed_count[o] = '0;
      packed_first[o] = 1'b0;
      packed_last[o]  = 1'b0;
      packed_field[o] = FIELD_NONE;
      for (int k = o; k < WIN_SLOTS; k++) begin
        if (data_mask[k] && (data_pos[k] == POS_W'(o))) begin
          packed_count[o] = packed_count[o] | i_slot_count[k];
          packed_first[o] = packed_first[o] | i_slot_first[k];
          packed_last[o]  = packed_last[o] | i_slot_last[k];
          packed_field[o] = field_e'(packed_field[o] | i_slot_field[k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Guard sum
  // ---------------------------------------------------------------------------
  logic [GUARD_CYCLE_W-1:0] guard_cycle;
  logic                     sym_end;

  always_comb begin
    guard_cycle = '0;
    sym_end     = 1'b0;
    for (int k = 0; k < WIN_SLOTS; k++) begin
      if (i_slot_done[k] && !i_slot_data[k]) begin
        guard_cycle = guard_cycle + GUARD_CYCLE_W'(i_slot_count[k]);
      end
      sym_end = sym_end | (i_slot_done[k] && i_slot_end[k]);
    end
  end

  logic [GUARD_SUM_W-1:0] guard_acc_r;
  logic [GUARD_SUM_W-1:0] guard_final_r;
  logic                   guard_ready_r;
  logic                   beat_take;
  logic                   head_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      guard_acc_r   <= '0;
      guard_final_r <= '0;
      guard_ready_r <= 1'b0;
    end else begin
      if (sym_end) begin
        guard_acc_r   <= '0;
        guard_final_r <= guard_acc_r + GUARD_SUM_W'(guard_cycle);
        guard_ready_r <= 1'b1;
      end else begin
        guard_acc_r <= guard_acc_r + GUARD_SUM_W'(guard_cycle);
        if (beat_take && head_last) begin
          guard_ready_r <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot buffer
  // ---------------------------------------------------------------------------
  logic   [   COUNT_W-1:0] buf_count_r[EBUF_SLOTS];
  logic                    buf_first_r[EBUF_SLOTS];
  logic                    buf_last_r [EBUF_SLOTS];
  field_e                  buf_field_r[EBUF_SLOTS];
  logic   [EBUF_PTR_W-1:0] wr_ptr_r;
  logic   [EBUF_PTR_W-1:0] rd_ptr_r;
  logic   [EBUF_PTR_W-1:0] fill;
  logic   [EBUF_IDX_W-1:0] head;

  assign fill      = wr_ptr_r - rd_ptr_r;
  assign head      = rd_ptr_r[EBUF_IDX_W-1:0];
  assign head_last = buf_last_r[head+EBUF_IDX_W'(BEAT_SLOTS-1)];
  assign beat_take = (fill >= EBUF_PTR_W'(BEAT_SLOTS)) && (!head_last || guard_ready_r);

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < WIN_SLOTS; o++) begin
      if (POS_W'(o) < data_num) begin
        buf_count_r[wr_ptr_r[EBUF_IDX_W-1:0]+EBUF_IDX_W'(o)] <= packed_count[o];
        buf_first_r[wr_ptr_r[EBUF_IDX_W-1:0]+EBUF_IDX_W'(o)] <= packed_first[o];
        buf_last_r[wr_ptr_r[EBUF_IDX_W-1:0]+EBUF_IDX_W'(o)]  <= packed_last[o];
        buf_field_r[wr_ptr_r[EBUF_IDX_W-1:0]+EBUF_IDX_W'(o)] <= packed_field[o];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + EBUF_PTR_W'(data_num);
      if (beat_take) begin
        rd_ptr_r <= rd_ptr_r + EBUF_PTR_W'(BEAT_SLOTS);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat output
  // ---------------------------------------------------------------------------
  beat_t beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      beat_r <= '0;
    end else begin
      beat_r.valid     <= beat_take;
      beat_r.sym_first <= beat_take && buf_first_r[head];
      beat_r.sym_last  <= beat_take && head_last;
      beat_r.field     <= beat_take ? buf_field_r[head] : FIELD_NONE;
      beat_r.guard_sum <= (beat_take && head_last) ? guard_final_r : '0;
      for (int i = 0; i < BEAT_SLOTS; i++) begin
        beat_r.count[i] <= beat_take ? buf_count_r[head+EBUF_IDX_W'(i)] : '0;
      end
    end
  end

  assign o_beat = beat_r;

  // ---------------------------------------------------------------------------
  // End of frame
  // ---------------------------------------------------------------------------
  logic end_pending_r;
  logic frame_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      end_pending_r <= 1'b0;
      frame_end_r   <= 1'b0;
    end else begin
      frame_end_r <= end_pending_r && (fill == '0);
      if (i_stop) begin
        end_pending_r <= 1'b1;
      end else if (fill == '0) begin
        end_pending_r <= 1'b0;
      end
    end
  end

  assign o_frame_end = frame_end_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (int'(fill) + int'(data_num)) <= EBUF_SLOTS);

  a_beat_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) rd_ptr_r[2:0] == '0);

  a_guard_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) sym_end |-> !guard_ready_r);

`endif

endmodule
