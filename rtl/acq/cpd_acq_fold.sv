// =============================================================================
// cpd_acq_fold.sv : hypothesis NCOs and quarter-slot fold bins
// =============================================================================

module cpd_acq_fold
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
  import cpd_acq_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Window now on the time base
    input  logic                            i_restart,
    input  logic                            i_fold_en,
    // Events of the previous window
    input  logic [FE_LANES-1:0]             i_ev_valid,
    input  logic [FE_LANES-1:0][TICK_W-1:0] i_ev_tick,
    // Peak search stream
    input  logic                            i_shift,
    input  logic                            i_side_in,
    input  logic                            i_side_out,
    output logic [    HYPS-1:0][ BIN_W-1:0] o_stream,
    // Hypothesis positions
    output logic [    HYPS-1:0][ NCO_W-1:0] o_phi
);

  localparam int POS_W = NCO_INT_W + 4 + 1;
  localparam logic [POS_W-1:0] SYM_TICKS = POS_W'(FRAME_SYM_SLOTS * TICKS_PER_SLOT);

  // ---------------------------------------------------------------------------
  // Hypothesis NCOs
  // ---------------------------------------------------------------------------
  logic [HYPS-1:0][NCO_W-1:0] phi_r;
  logic [HYPS-1:0][NCO_W-1:0] phi_cur;
  logic [HYPS-1:0][NCO_W-1:0] phi_nxt;
  logic [HYPS-1:0][POS_W-1:0] phi_tick_r;
  logic [HYPS-1:0]            phi_half_r;

  always_comb begin
    for (int h = 0; h < HYPS; h++) begin
      logic [NCO_W-1:0] sum;
      phi_cur[h] = i_restart ? '0 : phi_r[h];
      sum        = phi_cur[h] + NCO_W'(RATE_NOMINAL + HYP_DELTA[h]);
      phi_nxt[h] = (sum >= SYM_NCO) ? sum - SYM_NCO : sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phi_r <= '0;
    end else begin
      phi_r <= phi_nxt;
    end
  end

  assign o_phi = phi_cur;

  // Position of each window in ticks, for the lane stage a cycle later
  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HYPS; h++) begin
      phi_tick_r[h] <= POS_W'(phi_cur[h][NCO_W-1:NCO_FRAC_W-4]);
      phi_half_r[h] <= phi_cur[h][NCO_FRAC_W-5];
    end
  end

  // ---------------------------------------------------------------------------
  // Lane stage: bin of every event in every hypothesis
  // ---------------------------------------------------------------------------
  logic [    HYPS-1:0][FE_LANES-1:0][BIN_IDX_W-1:0] bin_idx_r;
  logic [FE_LANES-1:0]                              lane_en_r;
  logic                                             clear_r;
  logic                                             clear_d_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HYPS; h++) begin
      for (int l = 0; l < FE_LANES; l++) begin
        logic [POS_W-1:0] pos;
        pos = phi_tick_r[h] + POS_W'(i_ev_tick[l]) + POS_W'(phi_half_r[h]);
        if (pos >= SYM_TICKS) begin
          pos = pos - SYM_TICKS;
        end
        bin_idx_r[h][l] <= BIN_IDX_W'(pos >> 2);
      end
    end
  end

  logic fold_en_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_en_d_r <= 1'b0;
      lane_en_r   <= '0;
      clear_r     <= 1'b1;
      clear_d_r   <= 1'b1;
    end else begin
      fold_en_d_r <= i_fold_en;
      lane_en_r   <= fold_en_d_r ? i_ev_valid : '0;
      clear_d_r   <= i_restart;
      clear_r     <= clear_d_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Bins
  // ---------------------------------------------------------------------------
  logic [HYPS-1:0][BINS-1:0][BIN_W-1:0] bin_r;
  logic [HYPS-1:0][BINS-1:0][BIN_W-1:0] bin_nxt;

  function automatic logic [BIN_W-1:0] bin_update(
      input logic [BIN_W-1:0] value, input logic clear, input logic [FE_LANES-1:0] lane_en,
      input logic [FE_LANES-1:0][BIN_IDX_W-1:0] index, input logic [BIN_IDX_W-1:0] bin);
    logic [INC_W-1:0] inc;
    logic [  BIN_W:0] sum;
    inc = '0;
    for (int l = 0; l < FE_LANES; l++) begin
      inc = inc + INC_W'(lane_en[l] && (index[l] == bin));
    end
    sum = (clear ? '0 : {1'b0, value}) + (BIN_W + 1)'(inc);
    return sum[BIN_W] ? BIN_W'(BIN_MAX) : sum[BIN_W-1:0];
  endfunction

  for (genvar h = 0; h < HYPS; h++) begin : g_hyp
    for (genvar b = 0; b < BINS; b++) begin : g_bin
      assign bin_nxt[h][b] = bin_update(
          bin_r[h][b], clear_r, lane_en_r, bin_idx_r[h], BIN_IDX_W'(b)
      );
    end
  end

  // The search rotates every hypothesis by one bin a cycle and reads bin 0,
  // so after 80 shifts the bins are back in place for a second epoch.
  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      for (int h = 0; h < HYPS; h++) begin
        bin_r[h] <= {bin_r[h][0], bin_r[h][BINS-1:1]};
      end
    end else begin
      bin_r <= bin_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Wrap copy of the first bins
  // ---------------------------------------------------------------------------
  logic [HYPS-1:0][STREAM_EXTRA-1:0][BIN_W-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (i_side_in || i_side_out) begin
      for (int h = 0; h < HYPS; h++) begin
        side_r[h] <= {bin_r[h][0], side_r[h][STREAM_EXTRA-1:1]};
      end
    end
  end

  always_comb begin
    for (int h = 0; h < HYPS; h++) begin
      o_stream[h] = i_side_out ? side_r[h][0] : bin_r[h][0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_fold_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shift |-> (lane_en_r == '0));

  a_side_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_side_in && i_side_out));

  a_bin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lane_en_r[0] |-> (bin_idx_r[0][0] < BIN_IDX_W'(BINS)));
`endif

endmodule
