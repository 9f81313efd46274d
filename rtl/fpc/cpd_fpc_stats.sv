// =============================================================================
// cpd_fpc_stats.sv : mean square error over a window of law updates
// =============================================================================

module cpd_fpc_stats
  import cpd_fpc_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_clear,
    input  logic        [  STAT_W_W-1:0]                 i_stat_w,
    input  logic                                         i_valid,
    input  logic signed [  NUM_AXES-1:0][     ERR_W-1:0] i_err,
    output logic        [  NUM_AXES-1:0][FPC_DATA_W-1:0] o_mean_square,
    output logic        [FPC_DATA_W-1:0]                 o_seq
);

  localparam int STAT_W_MAX = 16;
  localparam int SQUARE_W = 2 * ERR_W - 1;
  localparam int ACCUM_W = SQUARE_W + STAT_W_MAX;
  localparam int COUNT_W = STAT_W_MAX + 1;

  logic                                         err_valid_r;
  logic signed [  NUM_AXES-1:0][     ERR_W-1:0] err_r;
  logic                                         square_valid_r;
  logic        [  NUM_AXES-1:0][  SQUARE_W-1:0] square_r;
  logic        [  NUM_AXES-1:0][   ACCUM_W-1:0] sum_r;
  logic        [   COUNT_W-1:0]                 count_r;
  logic                                         window_done_r;
  logic        [  NUM_AXES-1:0][FPC_DATA_W-1:0] mean_square_r;
  logic        [FPC_DATA_W-1:0]                 seq_r;

  logic        [  STAT_W_W-1:0]                 shift;
  logic        [   COUNT_W-1:0]                 count_last;
  logic        [  NUM_AXES-1:0][   ACCUM_W-1:0] shifted;
  logic signed [  NUM_AXES-1:0][  SQUARE_W-1:0] product;

  // Window length
  assign shift      = (i_stat_w > STAT_W_W'(STAT_W_MAX)) ? STAT_W_W'(STAT_W_MAX) : i_stat_w;
  assign count_last = (COUNT_W'(1) << shift) - COUNT_W'(1);

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  // The multiplier has registered operands and a registered product.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r    <= 1'b0;
      square_valid_r <= 1'b0;
    end else begin
      err_valid_r    <= i_valid && !i_clear;
      square_valid_r <= err_valid_r && !i_clear;
    end
  end

  always_comb begin
    for (int a = 0; a < NUM_AXES; a++) begin
      product[a] = $signed(err_r[a]) * $signed(err_r[a]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      err_r <= i_err;
    end
    if (err_valid_r) begin
      square_r <= product;
    end
  end

  // ---------------------------------------------------------------------------
  // Sums and window
  // ---------------------------------------------------------------------------
  // The mean squares are latched one cycle after the last sum of a window,
  // which law updates at least FPC_BUSY cycles apart leave free.
  always_comb begin
    for (int a = 0; a < NUM_AXES; a++) begin
      shifted[a] = sum_r[a] >> shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r         <= '0;
      count_r       <= '0;
      window_done_r <= 1'b0;
      mean_square_r <= '0;
      seq_r         <= '0;
    end else if (i_clear) begin
      sum_r         <= '0;
      count_r       <= '0;
      window_done_r <= 1'b0;
    end else if (window_done_r) begin
      for (int a = 0; a < NUM_AXES; a++) begin
        mean_square_r[a] <= (|shifted[a][ACCUM_W-1:FPC_DATA_W]) ? '1 : shifted[a][FPC_DATA_W-1:0];
      end
      seq_r         <= seq_r + FPC_DATA_W'(1);
      sum_r         <= '0;
      window_done_r <= 1'b0;
    end else if (square_valid_r) begin
      for (int a = 0; a < NUM_AXES; a++) begin
        sum_r[a] <= sum_r[a] + ACCUM_W'(square_r[a]);
      end
      if (count_r == count_last) begin
        count_r       <= '0;
        window_done_r <= 1'b1;
      end else begin
        count_r <= count_r + COUNT_W'(1);
      end
    end
  end

  assign o_mean_square = mean_square_r;
  assign o_seq         = seq_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_update_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(window_done_r && square_valid_r));
  a_count_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= count_last);
`endif

endmodule
