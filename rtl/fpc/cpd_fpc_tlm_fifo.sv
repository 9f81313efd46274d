// =============================================================================
// cpd_fpc_tlm_fifo.sv : telemetry record FIFO and stream
// =============================================================================

module cpd_fpc_tlm_fifo
  import cpd_fpc_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // records
    input  logic                    i_wr_en,
    input  logic [2*TLM_DATA_W-1:0] i_wr_record,
    input  logic                    i_flush,
    output logic                    o_drop,
    // AXI4-Stream
    output logic                    o_tvalid,
    input  logic                    i_tready,
    output logic [  TLM_DATA_W-1:0] o_tdata,
    output logic                    o_tlast
);

  localparam int RECORD_W = 2 * TLM_DATA_W;
  localparam int SLOT_W = $clog2(TLM_RECORDS);
  localparam int COUNT_W = $clog2(TLM_RECORDS + 1);

  logic [  SLOT_W-1:0] wr_slot_r;
  logic [  SLOT_W-1:0] rd_slot_r;
  logic [ COUNT_W-1:0] count_r;
  logic                beat_r;
  logic                bypass_r;

  logic                presented;
  logic                accept;
  logic                complete;
  logic                full;
  logic                write;
  logic                keep;
  logic [  SLOT_W-1:0] wr_slot_nxt;
  logic [  SLOT_W-1:0] rd_slot_nxt;
  logic [ COUNT_W-1:0] count_nxt;
  logic                beat_nxt;
  logic [RECORD_W-1:0] ram_record;
  logic [RECORD_W-1:0] record;

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  // A record is held from its write to the handshake of its second beat, and
  // the oldest record held is always the one presented.
  assign presented   = (count_r != '0);
  assign accept      = presented && i_tready;
  assign complete    = accept && beat_r;
  assign full        = (count_r == COUNT_W'(TLM_RECORDS));
  assign write       = i_wr_en && !full && !i_flush;
  assign o_drop      = i_wr_en && full;

  // A flush keeps only the presented record, which must complete both beats.
  assign rd_slot_nxt = rd_slot_r + SLOT_W'(complete);
  assign keep        = presented && !complete;

  always_comb begin
    if (i_flush) begin
      count_nxt   = COUNT_W'(keep);
      wr_slot_nxt = rd_slot_nxt + SLOT_W'(keep);
    end else begin
      count_nxt   = count_r - COUNT_W'(complete) + COUNT_W'(write);
      wr_slot_nxt = wr_slot_r + SLOT_W'(write);
    end
  end

  assign beat_nxt = (presented && !i_tready) ? beat_r : (accept && !beat_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_slot_r <= '0;
      rd_slot_r <= '0;
      count_r   <= '0;
      beat_r    <= 1'b0;
      bypass_r  <= 1'b0;
    end else begin
      wr_slot_r <= wr_slot_nxt;
      rd_slot_r <= rd_slot_nxt;
      count_r   <= count_nxt;
      beat_r    <= beat_nxt;
      bypass_r  <= write && (wr_slot_r == rd_slot_nxt);
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // The RAM is read every cycle at the record presented next. A record written
  // in the cycle it is read is taken from the write port for one cycle, which
  // relies on i_wr_record holding through the cycle after the write.
  cpd_ram_1r1w #(
      .DEPTH(TLM_RECORDS),
      .WIDTH(RECORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(rd_slot_nxt),
      .o_rd_data(ram_record),
      .i_wr_en  (write),
      .i_wr_addr(wr_slot_r),
      .i_wr_data(i_wr_record)
  );

  assign record   = bypass_r ? i_wr_record : ram_record;

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  assign o_tvalid = i_rst_n && presented;
  assign o_tdata  = beat_r ? record[RECORD_W-1:TLM_DATA_W] : record[TLM_DATA_W-1:0];
  assign o_tlast  = beat_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Parity of the beats that have left since reset, kept apart from beat_r so
  // that the record check does not lean on the logic it checks.
  logic left_odd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_odd_r <= 1'b0;
    end else if (o_tvalid && i_tready) begin
      left_odd_r <= !left_odd_r;
    end
  end

  // Single-expression properties, also proved by make formal
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(TLM_RECORDS));
  a_fifo_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_tvalid && i_tready) || (count_r != '0));
  a_fifo_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_slot_r == rd_slot_r + SLOT_W'(count_r)));
  a_drop_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_drop || full);
  a_whole_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_tvalid && i_tready) || (o_tlast == left_odd_r));
  a_tlast_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !left_odd_r || (o_tvalid && o_tlast));
  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && o_tvalid && !i_tready
  ) || (o_tvalid && (o_tdata == $past(
      o_tdata
  )) && (o_tlast == $past(
      o_tlast
  ))));
  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && i_wr_en
  ) || (i_wr_record == $past(
      i_wr_record
  )));
  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_flush && i_wr_en));
`endif

endmodule
