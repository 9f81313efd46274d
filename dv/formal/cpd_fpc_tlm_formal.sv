// =============================================================================
// cpd_fpc_tlm_formal.sv : telemetry record and FIFO bound harness
// =============================================================================

module cpd_fpc_tlm_formal
  import cpd_fpc_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input fpc_cfg_t   i_cfg,
    input logic       i_drive_valid,
    input fpc_drive_t i_drive,
    input fpc_cent_t  i_cent,
    input fpc_plan_t  i_plan,
    input logic       i_srst_clear,
    input logic       i_tlm_tready
);

  localparam int HELD_W = $clog2(TLM_RECORDS + 1);
  localparam int SLOT_W = $clog2(TLM_RECORDS);
  localparam int GAP = FPC_OFF_LAT - FPC_LATENCY + 1;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                  tvalid;
  logic [TLM_DATA_W-1:0] tdata;
  logic                  tlast;
  logic                  drop;

  cpd_fpc_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_drive_valid(i_drive_valid),
      .i_drive      (i_drive),
      .i_cent       (i_cent),
      .i_plan       (i_plan),
      .i_srst_clear (i_srst_clear),
      .o_fsm_valid  (),
      .o_fsm_x      (),
      .o_fsm_y      (),
      .o_off_valid  (),
      .o_off_x      (),
      .o_off_y      (),
      .o_tlm_tvalid (tvalid),
      .i_tlm_tready (i_tlm_tready),
      .o_tlm_tdata  (tdata),
      .o_tlm_tlast  (tlast),
      .o_tlm_drop   (drop)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Drive words come at least GAP cycles apart, a far closer spacing than
  // the engine's, and a soft reset is cleared only while the engine is idle,
  // so never from a drive word to its record write. The sink is free.
  logic           init_r;
  logic [GAP-1:0] recent_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      recent_r <= '0;
    end else begin
      recent_r <= {recent_r[GAP-2:0], i_drive_valid};
    end
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!i_drive_valid || (recent_r == '0));
    assume (!i_srst_clear || !(i_drive_valid || recent_r[0]));
  end

  // ---------------------------------------------------------------------------
  // Reference occupancy and stream
  // ---------------------------------------------------------------------------
  // Records held, from the writes offered, the drops and the last beats taken.
  // A flush keeps only a record that is presented and not completing.
  logic                  write_offer;
  logic                  handshake;
  logic [    HELD_W-1:0] held_r;
  logic                  left_odd_r;
  logic                  stalled_r;
  logic [TLM_DATA_W-1:0] stalled_data_r;
  logic                  stalled_last_r;
  logic [    SLOT_W-1:0] pair_slot_r;

  assign write_offer = u_out.tlm_write_r;
  assign handshake   = tvalid && i_tlm_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= '0;
      left_odd_r <= 1'b0;
      stalled_r  <= 1'b0;
    end else begin
      if (i_srst_clear) begin
        held_r <= HELD_W'(tvalid && !(handshake && tlast));
      end else begin
        held_r <= held_r - HELD_W'(handshake && tlast) + HELD_W'(write_offer && !drop);
      end
      if (handshake) begin
        left_odd_r <= !left_odd_r;
      end
      stalled_r <= tvalid && !i_tlm_tready;
    end
  end

  always_ff @(posedge i_clk) begin
    stalled_data_r <= tdata;
    stalled_last_r <= tlast;
    if (handshake && !tlast) begin
      pair_slot_r <= u_out.u_fifo.rd_slot_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Whole records
  // ---------------------------------------------------------------------------
  // Every second beat to leave carries tlast. Once a first beat has left, the
  // second beat of the same slot is presented at once, through a soft reset
  // as well.
  a_whole_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !handshake || (tlast == left_odd_r));
  a_tlast_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !left_odd_r || (tvalid && tlast));
  a_record_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !left_odd_r || (u_out.u_fifo.rd_slot_r == pair_slot_r));
  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !stalled_r || (tvalid && (tdata == stalled_data_r) && (tlast == stalled_last_r)));

  // ---------------------------------------------------------------------------
  // FIFO bounds
  // ---------------------------------------------------------------------------
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= HELD_W'(TLM_RECORDS));
  a_fifo_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !handshake || (held_r != '0));
  a_drop_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop == (write_offer && (held_r == HELD_W'(TLM_RECORDS))));
  a_presented_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tvalid == (held_r != '0));

  // Helper invariants on the FIFO's own state
  a_count_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_out.u_fifo.count_r == held_r);
  a_beat_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_out.u_fifo.beat_r == left_odd_r);
  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_out.u_fifo.wr_slot_r == u_out.u_fifo.rd_slot_r + SLOT_W'(held_r));
  a_write_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_offer || recent_r[0]);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_clear_after_first_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_srst_clear && left_odd_r && !i_tlm_tready);
  c_clear_first_beat_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_srst_clear && tvalid && !tlast && !i_tlm_tready && (held_r > HELD_W'(1)));
  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop);

endmodule
