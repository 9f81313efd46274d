// =============================================================================
// cpd_chest.sv : per-codeword channel estimate and metric table
// =============================================================================

module cpd_chest
  import cpd_pkg::*;
  import cpd_chest_table_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_srst_nxt,
    // Framing flags and field are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t                     i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_cw_first,
    input  logic                      i_cw_last,
    input  m_code_e                   i_m_code,
    output logic                      o_est_valid,
    output metric_table_t             o_metric,
    output logic          [EST_W-1:0] o_ns,
    output logic          [EST_W-1:0] o_nb
);

  // ---------------------------------------------------------------------------
  // Widths and mode constants
  // ---------------------------------------------------------------------------
  localparam int BEAT_SUM_W = COUNT_W + 3;
  localparam int SUM_W = 24;
  localparam int DIFF_W = SUM_W + 3;
  localparam int POS_W = 5;
  localparam int LOG_W = 13;
  localparam int HALF_W = 12;
  localparam int CONST_W = 16;
  localparam int PROD_W = SUM_W + CONST_W;
  localparam int NS_SHIFT = 19;
  localparam int NB_SHIFT = 18;
  localparam int IDX_BIAS = 64;
  localparam int IDX_MAX = 255;
  localparam int MET_MAX = 63;
  localparam int SLOPE_FRAC = 6;
  localparam int K_W = 4;

  typedef logic [CONST_W-1:0] mode_const_t;
  localparam mode_const_t NS_CONST[4] = '{16'd31957, 16'd39946, 16'd47935, 16'd55924};
  localparam mode_const_t NB_CONST[4] = '{16'd63913, 16'd39946, 16'd23967, 16'd13981};

  // Leading one position of a nonzero value
  function automatic logic [POS_W-1:0] lead_one(input logic [SUM_W-1:0] value);
    logic [POS_W-1:0] pos;
    pos = '0;
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (value[bit_index]) pos = POS_W'(bit_index);
    end
    return pos;
  endfunction

  // Bits after the leading one
  function automatic logic [MANT_BITS-1:0] mant_field(input logic [SUM_W-1:0] value,
                                                      input logic [POS_W-1:0] pos);
    return MANT_BITS'({value, {MANT_BITS{1'b0}}} >> pos);
  endfunction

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
  // Beat sums
  // ---------------------------------------------------------------------------
  logic                      in_valid_r;
  logic                      in_first_r;
  logic                      in_last_r;
  logic    [ BEAT_SUM_W-1:0] in_data_r;
  logic    [GUARD_SUM_W-1:0] in_guard_r;
  m_code_e                   in_m_r;
  logic    [ BEAT_SUM_W-1:0] beat_sum;

  always_comb begin
    beat_sum = '0;
    for (int lane = 0; lane < BEAT_SLOTS; lane++) begin
      beat_sum = beat_sum + BEAT_SUM_W'(i_beat.count[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_beat.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat.valid) begin
      in_first_r <= i_cw_first;
      in_last_r  <= i_cw_last;
      in_data_r  <= beat_sum;
      in_guard_r <= i_beat.sym_last ? i_beat.guard_sum : '0;
      in_m_r     <= i_m_code;
    end
  end

  // ---------------------------------------------------------------------------
  // Codeword sums
  // ---------------------------------------------------------------------------
  logic                sum_done_r;
  logic    [SUM_W-1:0] data_sum_r;
  logic    [SUM_W-1:0] guard_sum_r;
  m_code_e             sum_m_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      sum_done_r  <= 1'b0;
      data_sum_r  <= '0;
      guard_sum_r <= '0;
    end else begin
      sum_done_r <= in_valid_r && in_last_r;
      if (in_valid_r) begin
        data_sum_r  <= (in_first_r ? '0 : data_sum_r) + SUM_W'(in_data_r);
        guard_sum_r <= (in_first_r ? '0 : guard_sum_r) + SUM_W'(in_guard_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r && in_last_r) begin
      sum_m_r <= in_m_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Floors
  // ---------------------------------------------------------------------------
  logic signed [DIFF_W-1:0] signal_diff;
  logic                     floor_valid_r;
  logic                     floor_nosig_r;
  logic        [ SUM_W-1:0] floor_x_r;
  logic        [ SUM_W-1:0] floor_y_r;
  m_code_e                  floor_m_r;

  assign signal_diff = $signed({3'b000, data_sum_r}) - $signed({1'b0, guard_sum_r, 2'b00});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      floor_valid_r <= 1'b0;
    end else begin
      floor_valid_r <= sum_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_done_r) begin
      floor_nosig_r <= (signal_diff <= 0);
      floor_x_r     <= (signal_diff <= 0) ? SUM_W'(1) : signal_diff[SUM_W-1:0];
      floor_y_r     <= (guard_sum_r == '0) ? SUM_W'(1) : guard_sum_r;
      floor_m_r     <= sum_m_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Leading ones and partial products
  // ---------------------------------------------------------------------------
  logic                         lod_valid_r;
  logic                         lod_nosig_r;
  logic    [         SUM_W-1:0] lod_x_r;
  logic    [         SUM_W-1:0] lod_y_r;
  logic    [         POS_W-1:0] lod_x_pos_r;
  logic    [         POS_W-1:0] lod_y_pos_r;
  m_code_e                      lod_m_r;
  logic    [HALF_W+CONST_W-1:0] ns_part_high_r;
  logic    [HALF_W+CONST_W-1:0] ns_part_low_r;
  logic    [HALF_W+CONST_W-1:0] nb_part_high_r;
  logic    [HALF_W+CONST_W-1:0] nb_part_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      lod_valid_r <= 1'b0;
    end else begin
      lod_valid_r <= floor_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (floor_valid_r) begin
      lod_nosig_r    <= floor_nosig_r;
      lod_x_r        <= floor_x_r;
      lod_y_r        <= floor_y_r;
      lod_x_pos_r    <= lead_one(floor_x_r);
      lod_y_pos_r    <= lead_one(floor_y_r);
      lod_m_r        <= floor_m_r;
      ns_part_high_r <= floor_x_r[SUM_W-1:HALF_W] * NS_CONST[floor_m_r];
      ns_part_low_r  <= floor_x_r[HALF_W-1:0] * NS_CONST[floor_m_r];
      nb_part_high_r <= floor_y_r[SUM_W-1:HALF_W] * NB_CONST[floor_m_r];
      nb_part_low_r  <= floor_y_r[HALF_W-1:0] * NB_CONST[floor_m_r];
    end
  end

  // ---------------------------------------------------------------------------
  // Mantissas and products
  // ---------------------------------------------------------------------------
  logic                    norm_valid_r;
  logic                    norm_nosig_r;
  logic    [    POS_W-1:0] norm_x_pos_r;
  logic    [    POS_W-1:0] norm_y_pos_r;
  logic    [MANT_BITS-1:0] norm_x_mant_r;
  logic    [MANT_BITS-1:0] norm_y_mant_r;
  m_code_e                 norm_m_r;
  logic    [   PROD_W-1:0] ns_prod_r;
  logic    [   PROD_W-1:0] nb_prod_r;


  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      norm_valid_r <= 1'b0;
    end else begin
      norm_valid_r <= lod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lod_valid_r) begin
      norm_nosig_r  <= lod_nosig_r;
      norm_x_pos_r  <= lod_x_pos_r;
      norm_y_pos_r  <= lod_y_pos_r;
      norm_x_mant_r <= mant_field(lod_x_r, lod_x_pos_r);
      norm_y_mant_r <= mant_field(lod_y_r, lod_y_pos_r);
      norm_m_r      <= lod_m_r;
      ns_prod_r     <= (PROD_W'(ns_part_high_r) << HALF_W) + PROD_W'(ns_part_low_r);
      nb_prod_r     <= (PROD_W'(nb_part_high_r) << HALF_W) + PROD_W'(nb_part_low_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Log ratio and rounded estimates
  // ---------------------------------------------------------------------------
  logic                     ratio_valid_r;
  logic                     ratio_nosig_r;
  logic signed [ LOG_W-1:0] ratio_log_r;
  logic        [ EST_W-1:0] ratio_ns_r;
  logic        [ EST_W-1:0] ratio_nb_r;
  logic signed [ LOG_W-1:0] x_log;
  logic signed [ LOG_W-1:0] y_log;
  logic signed [ LOG_W-1:0] mode_log;
  logic        [PROD_W-1:0] ns_round;
  logic        [PROD_W-1:0] nb_round;

  assign x_log = $signed({2'b00, norm_x_pos_r, 6'b0}) + $signed(LOG_W'(chest_mant(norm_x_mant_r)));
  assign y_log = $signed({2'b00, norm_y_pos_r, 6'b0}) + $signed(LOG_W'(chest_mant(norm_y_mant_r)));
  assign mode_log = $signed(LOG_W'({norm_m_r, 6'b0}) + LOG_W'(128));
  assign ns_round = (ns_prod_r + PROD_W'(1 << (NS_SHIFT - 1))) >> NS_SHIFT;
  assign nb_round = (nb_prod_r + PROD_W'(1 << (NB_SHIFT - 1))) >> NB_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      ratio_valid_r <= 1'b0;
    end else begin
      ratio_valid_r <= norm_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (norm_valid_r) begin
      ratio_nosig_r <= norm_nosig_r;
      ratio_log_r   <= x_log - y_log + mode_log;
      ratio_ns_r    <= (ns_round > PROD_W'({EST_W{1'b1}})) ? '1 : ns_round[EST_W-1:0];
      ratio_nb_r    <= (nb_round > PROD_W'({EST_W{1'b1}})) ? '1 : nb_round[EST_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Table index
  // ---------------------------------------------------------------------------
  logic                        index_valid_r;
  logic        [SLOPE_IDX-1:0] index_r;
  logic        [    EST_W-1:0] index_ns_r;
  logic        [    EST_W-1:0] index_nb_r;
  logic signed [    LOG_W-1:0] index_raw;

  assign index_raw = ((ratio_log_r + $signed(LOG_W'(4))) >>> 3) + $signed(LOG_W'(IDX_BIAS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      index_valid_r <= 1'b0;
    end else begin
      index_valid_r <= ratio_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ratio_valid_r) begin
      if (ratio_nosig_r || index_raw < 0) begin
        index_r <= '0;
      end else if (index_raw > $signed(LOG_W'(IDX_MAX))) begin
        index_r <= SLOPE_IDX'(IDX_MAX);
      end else begin
        index_r <= index_raw[SLOPE_IDX-1:0];
      end
      index_ns_r <= ratio_ns_r;
      index_nb_r <= ratio_nb_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Slope lookup
  // ---------------------------------------------------------------------------
  logic               slope_valid_r;
  logic [SLOPE_W-1:0] slope_r;
  logic [  EST_W-1:0] slope_ns_r;
  logic [  EST_W-1:0] slope_nb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      slope_valid_r <= 1'b0;
    end else begin
      slope_valid_r <= index_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (index_valid_r) begin
      slope_r    <= chest_slope(index_r);
      slope_ns_r <= index_ns_r;
      slope_nb_r <= index_nb_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Metric table
  // ---------------------------------------------------------------------------
  localparam int TERM_W = SLOPE_W + K_W;

  logic          est_valid_r;
  metric_table_t metric_nxt;

  always_comb begin
    for (int k = 0; k < MET_ENTRIES; k++) begin
      logic [TERM_W-1:0] term;
      term = (TERM_W'(slope_r) * TERM_W'(k) + TERM_W'(1 << (SLOPE_FRAC - 1))) >> SLOPE_FRAC;
      metric_nxt[k] = (term > TERM_W'(MET_MAX)) ? MET_W'(MET_MAX) : term[MET_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      est_valid_r <= 1'b0;
    end else begin
      est_valid_r <= slope_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slope_valid_r) begin
      o_metric <= metric_nxt;
      o_ns     <= slope_ns_r;
      o_nb     <= slope_nb_r;
    end
  end

  assign o_est_valid = est_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_x_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    floor_valid_r |-> (floor_x_r != '0 && floor_y_r != '0));
  a_metric_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_est_valid |-> (o_metric[0] == '0));
  a_metric_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_est_valid |-> (o_metric[1] <= o_metric[MET_ENTRIES-1]));
`endif

endmodule
