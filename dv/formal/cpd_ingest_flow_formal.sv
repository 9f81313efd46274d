// =============================================================================
// cpd_ingest_flow_formal.sv : ingest harness on a free window source
// =============================================================================

module cpd_ingest_flow_formal
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_srst_nxt,
    input logic                i_load,
    input logic    [NCO_W-1:0] i_load_phase,
    input logic                i_stop,
    input logic    [NCO_W-1:0] i_step,
    input logic    [NCO_W-1:0] i_step_after,
    input m_code_e             i_next_m,
    input logic                i_next_emit,
    input field_e              i_field
);

  // Soft reset as the units see it, their copy of the free next state
  logic srst;

  assign srst = u_ingest.srst_r;

  // Step limits of the timing chapter, with and without a phase correction
  localparam logic [NCO_W-1:0] STEP_MIN = 32'h07EF_8B93;
  localparam logic [NCO_W-1:0] STEP_MAX = 32'h0810_746D;
  localparam logic [NCO_W-1:0] PLAIN_MIN = 32'h07FF_8B93;
  localparam logic [NCO_W-1:0] PLAIN_MAX = 32'h0800_746D;
  localparam logic [NCO_W-1:0] PHASE_MAX = NCO_W'((LEADIN_SLOTS << NCO_FRAC_W) - 1);

  // ---------------------------------------------------------------------------
  // Reset and time base
  // ---------------------------------------------------------------------------
  logic                  init_r = 1'b1;
  logic                  rst_n;
  logic [TIMEBASE_W-1:0] timebase_r;

  always_ff @(posedge i_clk) begin
    init_r     <= 1'b0;
    timebase_r <= timebase_r + 1'b1;
  end

  assign rst_n = !init_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Window source
  // ---------------------------------------------------------------------------
  // The NCO rules of the timing chapter with every choice left free. The
  // first window of a symbol takes any step within the limits, as a
  // correction would give, and sets the plain step of the windows after it.
  // The PPM order and beat enable of every symbol are free, and so are loads
  // with any phase, stops and the end of a frame.
  nco_win_t                  win_r;
  logic     [     NCO_W-1:0] step_r;
  logic     [    DONE_W-1:0] done_r;
  logic                      first_r;
  logic     [     NCO_W-1:0] sum;
  logic     [SLOT_IDX_W-1:0] sum_int;
  logic                      wrap;
  logic     [SLOT_IDX_W-1:0] next_m;
  nco_win_t                  win_nxt;

  assign next_m  = SLOT_IDX_W'(FRAME_M << i_next_m);
  assign sum     = win_r.pos + i_step;
  assign sum_int = sum[NCO_W-1:NCO_FRAC_W];
  assign wrap    = sum_int >= win_r.sym_len;

  always_comb begin
    assume ((i_step >= STEP_MIN) && (i_step <= STEP_MAX));
    assume ((i_step_after >= PLAIN_MIN) && (i_step_after <= PLAIN_MAX));
    assume (!win_r.active || first_r || (i_step == step_r));
  end

  always_comb begin
    win_nxt               = win_r;
    win_nxt.flush         = 1'b0;
    win_nxt.stop          = 1'b0;
    win_nxt.pos           = wrap ? {sum_int - win_r.sym_len, sum[NCO_FRAC_W-1:0]} : sum;
    win_nxt.next_data_len = next_m;
    win_nxt.next_emit     = i_next_emit;
    win_nxt.next_field    = i_next_emit ? i_field : FIELD_NONE;
    if (wrap) begin
      win_nxt.data_len = win_r.next_data_len;
      win_nxt.sym_len  = win_r.next_data_len + (win_r.next_data_len >> 2);
      win_nxt.emit     = win_r.next_emit;
      win_nxt.field    = win_r.next_field;
      if (!win_r.next_emit) begin
        win_nxt.active = 1'b0;
        win_nxt.stop   = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_r) begin
      step_r <= i_step_after;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || srst) begin
      win_r       <= '0;
      win_r.flush <= 1'b1;
      done_r      <= '0;
      first_r     <= 1'b0;
    end else if (i_load) begin
      win_r               <= '0;
      win_r.active        <= 1'b1;
      win_r.flush         <= 1'b1;
      win_r.pos           <= (i_load_phase > PHASE_MAX) ? PHASE_MAX : i_load_phase;
      win_r.sym_len       <= SLOT_IDX_W'(FRAME_SYM_SLOTS);
      win_r.data_len      <= SLOT_IDX_W'(FRAME_M);
      win_r.next_data_len <= SLOT_IDX_W'(FRAME_M);
      win_r.next_emit     <= 1'b1;
      win_r.next_field    <= FIELD_HEADER;
      done_r              <= '0;
      first_r             <= 1'b1;
    end else if (i_stop) begin
      win_r       <= '0;
      win_r.flush <= 1'b1;
      done_r      <= '0;
      first_r     <= 1'b0;
    end else if (win_r.active) begin
      win_r   <= win_nxt;
      done_r  <= DONE_W'(sum_int - win_r.pos[NCO_W-1:NCO_FRAC_W]);
      first_r <= wrap;
    end else begin
      win_r.flush <= 1'b0;
      win_r.stop  <= 1'b0;
      done_r      <= '0;
      first_r     <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                               beat;
  logic   [          3:0]              evt_count;
  logic   [          3:0]              win_err_count;
  logic   [WIN_SLOTS-1:0]              slot_valid;
  logic   [WIN_SLOTS-1:0][COUNT_W-1:0] slot_count;
  logic   [WIN_SLOTS-1:0][ TSUM_W-1:0] slot_tsum;
  logic   [WIN_SLOTS-1:0]              slot_last;
  field_e [WIN_SLOTS-1:0]              slot_field;
  logic                                frame_end;
  /* verilator lint_on UNUSEDSIGNAL */

  cpd_ingest u_ingest (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_srst_nxt     (i_srst_nxt),
      .i_fe_valid     ('0),
      .i_fe_ts        ('0),
      .i_win_num      (timebase_r[WIN_W-1:0]),
      .i_nco          (win_r),
      .i_nco_done     (done_r),
      .o_beat         (beat),
      .o_evt_count    (evt_count),
      .o_win_err_count(win_err_count),
      .o_slot_valid   (slot_valid),
      .o_slot_count   (slot_count),
      .o_slot_tsum    (slot_tsum),
      .o_slot_last    (slot_last),
      .o_slot_field   (slot_field),
      .o_frame_end    (frame_end)
  );

  // ---------------------------------------------------------------------------
  // Packing properties
  // ---------------------------------------------------------------------------
  // The properties at the end of cpd_ingest_pack, with its disable condition.
  // They read slot flags only, so the harness presents no events.
  logic                  pack_on;
  logic [EBUF_PTR_W-1:0] pack_fill;

  assign pack_on   = rst_n && !u_ingest.u_pack.i_clear;
  assign pack_fill = u_ingest.u_pack.fill;

  always_comb begin
    if (pack_on) begin
      a_no_overflow : assert ((int'(pack_fill) + int'(u_ingest.u_pack.data_num)) <= EBUF_SLOTS);
      a_beat_aligned : assert (u_ingest.u_pack.rd_ptr_r[2:0] == '0);
      a_guard_once : assert (!u_ingest.u_pack.sym_end || !u_ingest.u_pack.guard_ready_r);
    end
  end

endmodule
