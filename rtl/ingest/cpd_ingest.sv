// =============================================================================
// cpd_ingest.sv : event slot assignment, counts and beats
// =============================================================================

module cpd_ingest
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_srst_nxt,
    input  logic     [ FE_LANES-1:0]              i_fe_valid,
    input  logic     [ FE_LANES-1:0][   TS_W-1:0] i_fe_ts,
    input  logic     [    WIN_W-1:0]              i_win_num,
    input  nco_win_t                              i_nco,
    input  logic     [   DONE_W-1:0]              i_nco_done,
    output beat_t                                 o_beat,
    output logic     [          3:0]              o_evt_count,
    output logic     [          3:0]              o_win_err_count,
    output logic     [WIN_SLOTS-1:0]              o_slot_valid,
    output logic     [WIN_SLOTS-1:0][COUNT_W-1:0] o_slot_count,
    output logic     [WIN_SLOTS-1:0][ TSUM_W-1:0] o_slot_tsum,
    output logic     [WIN_SLOTS-1:0]              o_slot_last,
    output field_e   [WIN_SLOTS-1:0]              o_slot_field,
    output logic                                  o_frame_end
);

  localparam int LANE_CNT_W = $clog2(FE_LANES + 1);
  localparam int RAW_CNT_W = BIN_COUNT_W + 1;
  localparam int IDX_SUM_W = SLOT_IDX_W + 1;
  localparam int LANE_SUM_W = TICK_W + 2;

  // Descriptor fields carried down the pipeline
  typedef struct packed {
    logic                  active;
    logic                  stop;
    logic [SLOT_IDX_W-1:0] pos_int;
    logic [SLOT_IDX_W-1:0] sym_len;
    logic [SLOT_IDX_W-1:0] data_len;
    logic                  emit;
    field_e                field;
    logic [SLOT_IDX_W-1:0] next_data_len;
    logic                  next_emit;
    field_e                next_field;
  } win_info_t;

  // ---------------------------------------------------------------------------
  // Soft reset copy
  // ---------------------------------------------------------------------------
  logic srst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srst_r <= 1'b0;
    end else begin
      srst_r <= i_srst_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  logic [FE_LANES-1:0]           fe_valid_r;
  logic [FE_LANES-1:0][TS_W-1:0] fe_ts_r;
  logic [   WIN_W-1:0]           win_num_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      fe_valid_r <= '0;
    end else begin
      fe_valid_r <= i_fe_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    fe_ts_r   <= i_fe_ts;
    win_num_r <= i_win_num;
  end

  // ---------------------------------------------------------------------------
  // Window check and lane position
  // ---------------------------------------------------------------------------
  logic [  FE_LANES-1:0]                  lane_ok;
  logic [  FE_LANES-1:0]                  lane_err;
  logic [  FE_LANES-1:0][BIN_COUNT_W-1:0] lane_bin;
  logic [  FE_LANES-1:0][     TVAL_W-1:0] lane_tval;
  logic [LANE_CNT_W-1:0]                  ok_count;
  logic [LANE_CNT_W-1:0]                  err_count;

  // Events sit at the centre of their tick, half a tick (2^19) past its
  // start. Position bits below 19 never carry into the slot or timing value.
  always_comb begin
    ok_count  = '0;
    err_count = '0;
    for (int l = 0; l < FE_LANES; l++) begin
      logic [LANE_SUM_W-1:0] sum;
      lane_ok[l] = fe_valid_r[l] && (fe_ts_r[l][TS_W-1:TICK_W] == win_num_r);
      lane_err[l] = fe_valid_r[l] && !lane_ok[l];
      ok_count = ok_count + LANE_CNT_W'(lane_ok[l]);
      err_count = err_count + LANE_CNT_W'(lane_err[l]);
      sum = LANE_SUM_W'(i_nco.pos[NCO_FRAC_W-1-:5]) + LANE_SUM_W'({fe_ts_r[l][TICK_W-1:0], 1'b1});
      lane_bin[l] = sum[LANE_SUM_W-1:5];
      lane_tval[l] = TVAL_W'({sum[4:0], 1'b0}) - TVAL_W'(31);
    end
  end

  logic      [FE_LANES-1:0]                  lane_valid_r;
  logic      [FE_LANES-1:0][BIN_COUNT_W-1:0] lane_bin_r;
  logic      [FE_LANES-1:0][     TVAL_W-1:0] lane_tval_r;
  win_info_t                                 info_b_r;
  logic      [         3:0]                  evt_count_r;
  logic      [         3:0]                  win_err_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      lane_valid_r    <= '0;
      info_b_r.active <= 1'b0;
      info_b_r.stop   <= 1'b0;
    end else begin
      lane_valid_r    <= i_nco.active ? lane_ok : '0;
      info_b_r.active <= i_nco.active;
      info_b_r.stop   <= i_nco.stop;
    end
  end

  // Events of the last cycle before a soft reset are still counted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_count_r     <= '0;
      win_err_count_r <= '0;
    end else begin
      evt_count_r     <= 4'(ok_count);
      win_err_count_r <= 4'(err_count);
    end
  end

  always_ff @(posedge i_clk) begin
    lane_bin_r             <= lane_bin;
    lane_tval_r            <= lane_tval;
    info_b_r.pos_int       <= i_nco.pos[NCO_W-1:NCO_FRAC_W];
    info_b_r.sym_len       <= i_nco.sym_len;
    info_b_r.data_len      <= i_nco.data_len;
    info_b_r.emit          <= i_nco.emit;
    info_b_r.field         <= i_nco.field;
    info_b_r.next_data_len <= i_nco.next_data_len;
    info_b_r.next_emit     <= i_nco.next_emit;
    info_b_r.next_field    <= i_nco.next_field;
  end

  assign o_evt_count     = evt_count_r;
  assign o_win_err_count = win_err_count_r;

  // ---------------------------------------------------------------------------
  // Bin counts and timing sums
  // ---------------------------------------------------------------------------
  // A new start empties everything behind the lane stage, because those
  // stages hold windows of the frame that the start ends.
  logic                                  flush;
  logic [WIN_SLOTS-1:0][BIN_COUNT_W-1:0] bin_count;
  logic [WIN_SLOTS-1:0][     TSUM_W-1:0] bin_tsum;

  assign flush = i_nco.flush;

  always_comb begin
    for (int k = 0; k < WIN_SLOTS; k++) begin
      bin_count[k] = '0;
      bin_tsum[k]  = '0;
      for (int l = 0; l < FE_LANES; l++) begin
        if (lane_valid_r[l] && (lane_bin_r[l] == BIN_COUNT_W'(k))) begin
          bin_count[k] = bin_count[k] + 1'b1;
          bin_tsum[k]  = bin_tsum[k] + TSUM_W'(signed'(lane_tval_r[l]));
        end
      end
    end
  end

  logic      [WIN_SLOTS-1:0][BIN_COUNT_W-1:0] bin_count_r;
  logic      [WIN_SLOTS-1:0][     TSUM_W-1:0] bin_tsum_r;
  win_info_t                                  info_c_r;
  logic      [   DONE_W-1:0]                  done_c_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r || flush) begin
      bin_count_r     <= '0;
      info_c_r.active <= 1'b0;
      info_c_r.stop   <= 1'b0;
      done_c_r        <= '0;
    end else begin
      bin_count_r     <= bin_count;
      info_c_r.active <= info_b_r.active;
      info_c_r.stop   <= info_b_r.stop;
      done_c_r        <= info_b_r.active ? i_nco_done : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    bin_tsum_r             <= bin_tsum;
    info_c_r.pos_int       <= info_b_r.pos_int;
    info_c_r.sym_len       <= info_b_r.sym_len;
    info_c_r.data_len      <= info_b_r.data_len;
    info_c_r.emit          <= info_b_r.emit;
    info_c_r.field         <= info_b_r.field;
    info_c_r.next_data_len <= info_b_r.next_data_len;
    info_c_r.next_emit     <= info_b_r.next_emit;
    info_c_r.next_field    <= info_b_r.next_field;
  end

  // ---------------------------------------------------------------------------
  // Open slot and completed slots
  // ---------------------------------------------------------------------------
  logic   [BIN_COUNT_W-1:0]                open_count_r;
  logic   [     TSUM_W-1:0]                open_tsum_r;
  logic   [BIN_COUNT_W-1:0]                carry_count_r;
  logic   [     TSUM_W-1:0]                carry_tsum_r;

  logic   [  WIN_SLOTS-1:0][RAW_CNT_W-1:0] raw_count;
  logic   [  WIN_SLOTS-1:0][   TSUM_W-1:0] slot_tsum;
  logic   [  WIN_SLOTS-1:0][  COUNT_W-1:0] slot_count;
  logic   [  WIN_SLOTS-1:0]                slot_done;
  logic   [  WIN_SLOTS-1:0]                slot_emit;
  logic   [  WIN_SLOTS-1:0]                slot_data;
  logic   [  WIN_SLOTS-1:0]                slot_first;
  logic   [  WIN_SLOTS-1:0]                slot_last;
  logic   [  WIN_SLOTS-1:0]                slot_end;
  field_e [  WIN_SLOTS-1:0]                slot_field;
  logic   [BIN_COUNT_W-1:0]                open_count_nxt;
  logic   [     TSUM_W-1:0]                open_tsum_nxt;
  logic   [BIN_COUNT_W-1:0]                carry_count_nxt;
  logic   [     TSUM_W-1:0]                carry_tsum_nxt;

  always_comb begin
    for (int k = 0; k < WIN_SLOTS; k++) begin
      logic [IDX_SUM_W-1:0] idx;
      logic                 in_next;
      raw_count[k] = RAW_CNT_W'(bin_count_r[k]);
      slot_tsum[k] = bin_tsum_r[k];
      if (k == 0) begin
        raw_count[k] = raw_count[k] + RAW_CNT_W'(open_count_r);
        slot_tsum[k] = slot_tsum[k] + open_tsum_r;
      end
      if (k == 1) begin
        raw_count[k] = raw_count[k] + RAW_CNT_W'(carry_count_r);
        slot_tsum[k] = slot_tsum[k] + carry_tsum_r;
      end
      slot_count[k] = (raw_count[k] > RAW_CNT_W'(COUNT_MAX)) ? COUNT_W'(COUNT_MAX)
                                                              : raw_count[k][COUNT_W-1:0];
      slot_done[k] = info_c_r.active && (DONE_W'(k) < done_c_r);

      // Slot position in the symbol, or in the next one past its end
      idx = IDX_SUM_W'(info_c_r.pos_int) + IDX_SUM_W'(k);
      in_next = idx >= IDX_SUM_W'(info_c_r.sym_len);
      slot_emit[k] = in_next ? info_c_r.next_emit : info_c_r.emit;
      slot_field[k] = in_next ? info_c_r.next_field : info_c_r.field;
      slot_data[k] = in_next ? (idx < IDX_SUM_W'(info_c_r.sym_len) + IDX_SUM_W'(info_c_r.next_data_len))
                             : (idx < IDX_SUM_W'(info_c_r.data_len));
      slot_first[k] = in_next ? (idx == IDX_SUM_W'(info_c_r.sym_len)) : (idx == '0);
      slot_last[k] = !in_next && (idx == IDX_SUM_W'(info_c_r.data_len) - 1'b1);
      slot_end[k] = !in_next && (idx == IDX_SUM_W'(info_c_r.sym_len) - 1'b1);
    end

    // The first slot not completed stays open into the next window. A step
    // shortened by a large correction can end the window less than one tick
    // into that slot, so the last tick can reach the slot after it, which is
    // slot 1 of the next window.
    open_count_nxt  = '0;
    open_tsum_nxt   = '0;
    carry_count_nxt = '0;
    carry_tsum_nxt  = '0;
    for (int k = 0; k < WIN_SLOTS; k++) begin
      if (info_c_r.active && (DONE_W'(k) == done_c_r)) begin
        open_count_nxt = raw_count[k][BIN_COUNT_W-1:0];
        open_tsum_nxt  = slot_tsum[k];
      end
      if (info_c_r.active && (DONE_W'(k) == done_c_r + 1'b1)) begin
        carry_count_nxt = bin_count_r[k];
        carry_tsum_nxt  = bin_tsum_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r || flush) begin
      open_count_r  <= '0;
      open_tsum_r   <= '0;
      carry_count_r <= '0;
      carry_tsum_r  <= '0;
    end else begin
      open_count_r  <= open_count_nxt;
      open_tsum_r   <= open_tsum_nxt;
      carry_count_r <= carry_count_nxt;
      carry_tsum_r  <= carry_tsum_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Completed slot registers
  // ---------------------------------------------------------------------------
  logic   [WIN_SLOTS-1:0]              done_d_r;
  logic   [WIN_SLOTS-1:0]              data_d_r;
  logic   [WIN_SLOTS-1:0]              first_d_r;
  logic   [WIN_SLOTS-1:0]              last_d_r;
  logic   [WIN_SLOTS-1:0]              end_d_r;
  logic   [WIN_SLOTS-1:0][COUNT_W-1:0] count_d_r;
  logic   [WIN_SLOTS-1:0][ TSUM_W-1:0] tsum_d_r;
  field_e [WIN_SLOTS-1:0]              field_d_r;
  logic                                stop_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r || flush) begin
      done_d_r <= '0;
      stop_d_r <= 1'b0;
    end else begin
      done_d_r <= slot_done & slot_emit;
      stop_d_r <= info_c_r.stop;
    end
  end

  always_ff @(posedge i_clk) begin
    data_d_r  <= slot_data;
    first_d_r <= slot_first;
    last_d_r  <= slot_last;
    end_d_r   <= slot_end;
    count_d_r <= slot_count;
    tsum_d_r  <= slot_tsum;
    field_d_r <= slot_field;
  end

  assign o_slot_valid = done_d_r & data_d_r;
  assign o_slot_count = count_d_r;
  assign o_slot_tsum  = tsum_d_r;
  assign o_slot_last  = done_d_r & last_d_r;
  assign o_slot_field = field_d_r;

  // ---------------------------------------------------------------------------
  // Beat packing
  // ---------------------------------------------------------------------------
  cpd_ingest_pack u_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (srst_r || flush),
      .i_slot_done (done_d_r),
      .i_slot_data (data_d_r),
      .i_slot_first(first_d_r),
      .i_slot_last (last_d_r),
      .i_slot_end  (end_d_r),
      .i_slot_count(count_d_r),
      .i_slot_field(field_d_r),
      .i_stop      (stop_d_r),
      .o_beat      (o_beat),
      .o_frame_end (o_frame_end)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // No event lands past the slot after the open slot
  a_no_late_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    info_c_r.active |-> ((bin_count_r >> (BIN_COUNT_W * (int'(done_c_r) + 2))) == '0));

  a_done_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    info_c_r.active |-> (int'(done_c_r) <= WIN_SLOTS));

  // An open slot collects the events of one window at most
  a_open_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    int'(open_count_r) <= FE_LANES);

  // A window that reaches the carried slot has completed 7 slots
  a_carry_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    (info_c_r.active && (carry_count_nxt != '0)) |-> (int'(done_c_r) == 7));
`endif

endmodule
