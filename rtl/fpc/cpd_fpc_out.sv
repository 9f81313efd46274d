// =============================================================================
// cpd_fpc_out.sv : drive words, offload filter and telemetry
// =============================================================================

module cpd_fpc_out
  import cpd_fpc_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  fpc_cfg_t                    i_cfg,
    // tick results
    input  logic                        i_drive_valid,
    input  fpc_drive_t                  i_drive,
    input  fpc_cent_t                   i_cent,
    input  fpc_plan_t                   i_plan,
    input  logic                        i_srst_clear,
    // mirror drive
    output logic                        o_fsm_valid,
    output logic       [   DRIVE_W-1:0] o_fsm_x,
    output logic       [   DRIVE_W-1:0] o_fsm_y,
    // offload
    output logic                        o_off_valid,
    output logic       [   DRIVE_W-1:0] o_off_x,
    output logic       [   DRIVE_W-1:0] o_off_y,
    // telemetry
    output logic                        o_tlm_tvalid,
    input  logic                        i_tlm_tready,
    output logic       [TLM_DATA_W-1:0] o_tlm_tdata,
    output logic                        o_tlm_tlast,
    output logic                        o_tlm_drop
);

  localparam int OFF_DIFF_W = OFF_STATE_W + 1;
  localparam int DEC_MASK_W = 2 ** OFF_DEC_W - 1;
  localparam int TICK_LOW_W = 24;

  // Tick number
  logic        [  TICK_NUM_W-1:0]              tick_r;
  logic        [  DEC_MASK_W-1:0]              off_mask;
  logic        [  DEC_MASK_W-1:0]              tlm_mask;

  // Drive words
  logic                                        fsm_valid_r;
  logic        [    NUM_AXES-1:0][DRIVE_W-1:0] fsm_word_r;

  // Offload
  logic                                        off_diff_valid_r;
  logic                                        off_step_valid_r;
  logic                                        off_show_diff_r;
  logic                                        off_show_step_r;
  logic signed [  OFF_DIFF_W-1:0]              off_diff_r       [NUM_AXES];
  logic signed [  OFF_DIFF_W-1:0]              off_step_r       [NUM_AXES];
  logic signed [ OFF_STATE_W-1:0]              off_state_r      [NUM_AXES];
  logic signed [ OFF_STATE_W-1:0]              off_state_nxt    [NUM_AXES];
  logic        [    NUM_AXES-1:0][DRIVE_W-1:0] off_word_r;
  logic                                        off_valid_r;

  // Telemetry
  logic                                        tlm_write_r;
  logic        [2*TLM_DATA_W-1:0]              record_r;
  logic        [  TLM_DATA_W-1:0]              beat0;
  logic        [  TLM_DATA_W-1:0]              beat1;

  // ---------------------------------------------------------------------------
  // Tick number
  // ---------------------------------------------------------------------------
  // Tick n is the count before the increment at its drive words, and a soft
  // reset keeps it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= '0;
    end else if (i_drive_valid) begin
      tick_r <= tick_r + 1'b1;
    end
  end

  assign off_mask = DEC_MASK_W'((1 << i_cfg.off_dec) - 1);
  assign tlm_mask = DEC_MASK_W'((1 << i_cfg.tlm_dec) - 1);

  // ---------------------------------------------------------------------------
  // Drive words
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fsm_valid_r <= 1'b0;
      fsm_word_r  <= '0;
    end else begin
      fsm_valid_r <= i_drive_valid;
      if (i_drive_valid) begin
        for (int axis = 0; axis < NUM_AXES; axis++) begin
          fsm_word_r[axis] <= i_drive.word[axis] ^ {i_cfg.dac_offset, {(DRIVE_W - 1) {1'b0}}};
        end
      end
    end
  end

  assign o_fsm_valid = i_rst_n && fsm_valid_r;
  assign o_fsm_x     = fsm_word_r[0];
  assign o_fsm_y     = fsm_word_r[1];

  // ---------------------------------------------------------------------------
  // Offload filter
  // ---------------------------------------------------------------------------
  // Three stages, each one adder: the difference at the drive words, the
  // rounded shift, then the new state and its rounded word.
  always_comb begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      off_state_nxt[axis] = off_state_r[axis] + OFF_STATE_W'(off_step_r[axis]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_diff_valid_r <= 1'b0;
      off_step_valid_r <= 1'b0;
      off_show_diff_r  <= 1'b0;
      off_show_step_r  <= 1'b0;
      off_valid_r      <= 1'b0;
      off_state_r      <= '{default: '0};
      off_word_r       <= '0;
    end else begin
      off_diff_valid_r <= i_drive_valid;
      off_step_valid_r <= off_diff_valid_r;
      off_show_diff_r  <= i_drive_valid && ((tick_r[DEC_MASK_W-1:0] & off_mask) == '0);
      off_show_step_r  <= off_diff_valid_r && off_show_diff_r;
      off_valid_r      <= off_step_valid_r && off_show_step_r;
      if (off_step_valid_r) begin
        off_state_r <= off_state_nxt;
        if (off_show_step_r) begin
          for (int axis = 0; axis < NUM_AXES; axis++) begin
            off_word_r[axis] <= DRIVE_W'((off_state_nxt[axis] + (1 <<< (OFF_FRAC - 1))) >>> OFF_FRAC);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      if (i_drive_valid) begin
        off_diff_r[axis] <= ($signed({i_drive.word[axis], {OFF_FRAC{1'b0}}}) - off_state_r[axis]);
      end
      if (off_diff_valid_r) begin
        off_step_r[axis] <= (off_diff_r[axis] + OFF_DIFF_W'((1 << i_cfg.off_k) >> 1)) >>> i_cfg.off_k;
      end
    end
  end

  assign o_off_valid = i_rst_n && off_valid_r;
  assign o_off_x = off_word_r[0];
  assign o_off_y = off_word_r[1];

  // ---------------------------------------------------------------------------
  // Telemetry record
  // ---------------------------------------------------------------------------
  assign beat0 = {
    i_cent.ey, i_cent.ex, i_cent.timeout, i_cent.dark || i_cent.timeout, i_cent.sigma
  };

  assign beat1 = {
    tick_r[TICK_LOW_W-1:0],
    1'b0,
    i_plan.took_set,
    i_drive.over_hi[1] || i_drive.under_lo[1],
    i_drive.over_hi[0] || i_drive.under_lo[0],
    i_drive.ran,
    i_plan.mode,
    i_drive.word[1],
    i_drive.word[0]
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tlm_write_r <= 1'b0;
    end else begin
      tlm_write_r <= i_drive_valid && i_cfg.tlm_en && ((tick_r[DEC_MASK_W-1:0] & tlm_mask) == '0);
    end
  end

  // Held until the next tick, which the FIFO reads for the cycle after a write
  always_ff @(posedge i_clk) begin
    if (i_drive_valid) begin
      record_r <= {beat1, beat0};
    end
  end

  cpd_fpc_tlm_fifo u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_en    (tlm_write_r),
      .i_wr_record(record_r),
      .i_flush    (i_srst_clear),
      .o_drop     (o_tlm_drop),
      .o_tvalid   (o_tlm_tvalid),
      .i_tready   (i_tlm_tready),
      .o_tdata    (o_tlm_tdata),
      .o_tlast    (o_tlm_tlast)
  );

  logic unused_drive;
  assign unused_drive = ^{i_drive.err, i_plan.run, i_plan.load, i_plan.target, i_plan.given};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_fsm_after_drive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fsm_valid || $past(i_drive_valid));
  a_off_after_drive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_off_valid || $past(
      i_drive_valid, FPC_OFF_LAT - FPC_LATENCY + 1
  ));
  a_write_after_drive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !tlm_write_r || $past(i_drive_valid));
`ifndef FORMAL
  // Sequence form, which the formal front end does not take
  a_drive_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drive_valid |=> !i_drive_valid [* (FPC_OFF_LAT - FPC_LATENCY + 1)]);
`endif
`endif

endmodule
