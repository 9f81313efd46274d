// =============================================================================
// cpd_inner_engine.sv : one inner decoder engine
// =============================================================================

module cpd_inner_engine
  import cpd_pkg::*;
  import cpd_inner_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_srst_nxt,
    input  logic                          i_clear,
    input  m_code_e                       i_m_code,
    input  logic                          i_first_iter,
    input  metric_table_t                 i_metric,
    input  logic                          i_odd,
    input  tok_t                          i_fwd,
    input  tok_t                          i_bwd,
    output logic                          o_cb_rd_en,
    output logic          [CB_ADDR_W-1:0] o_cb_rd_addr,
    input  logic          [CB_WORD_W-1:0] i_cb_rd_data,
    output llr_req_t      [    PORTS-1:0] o_rd_req,
    input  llr_t          [LLR_LANES-1:0] i_rd_own,
    input  llr_t          [LLR_LANES-1:0] i_rd_next,
    output llr_req_t      [    PORTS-1:0] o_wr_req,
    output llr_t          [    PORTS-1:0] o_wr_data,
    output logic          [     WB_W-1:0] o_wb_wr_data,
    input  logic          [     WB_W-1:0] i_wb_rd_data,
    output sm_t                           o_alpha_wr_data,
    input  sm_t                           i_alpha_rd_data,
    input  sm_t                           i_alpha_prev,
    output sm_t                           o_alpha_end,
    input  sm_t                           i_beta_next,
    output sm_t                           o_beta_first,
    output logic                          o_wr_last
);

  // ---------------------------------------------------------------------------
  // Pipeline depths
  // ---------------------------------------------------------------------------
  localparam int CB_LAT = CB_RD_LAT;
  localparam int X_DELAY = EXT_IN - BWD_IN - 1;
  localparam int WB_DELAY = EXT_OUT - BWD_IN;
  localparam int FWD_DEPTH = FWD_REC + 1;
  localparam int BWD_DEPTH = BWD_REC + 1;
  localparam int FWD_MET_DELAY = FWD_IN - FWD_MET - 1;
  localparam int BWD_MET_DELAY = BWD_IN - BWD_MET - 1;

  localparam logic ODD_ENGINE = ENGINE[0];
  localparam logic LAST_ENGINE = (ENGINE == ENGINES - 1);

  // ---------------------------------------------------------------------------
  // Soft reset copy
  // ---------------------------------------------------------------------------
  logic srst_r;
  logic flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srst_r <= 1'b0;
    end else begin
      srst_r <= i_srst_nxt;
    end
  end

  assign flush = !i_rst_n || srst_r;

  // ---------------------------------------------------------------------------
  // Mode
  // ---------------------------------------------------------------------------
  // A local copy keeps the mode off a block-wide net
  m_code_e mode_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      mode_r <= i_m_code;
    end
  end

  logic [         2:0] sym_bits_m;
  logic [  STEP_W-1:0] steps_m;
  logic [WINDOW_W-1:0] last_win_m;

  assign sym_bits_m = 3'(sym_bits(mode_r));
  assign steps_m    = STEP_W'(seg_steps(mode_r, ODD_ENGINE));
  assign last_win_m = WINDOW_W'(win_count(mode_r) - 1);

  function automatic logic [CB_ADDR_W-1:0] word_of(input logic [STEP_W-1:0] step,
                                                   input logic [CHUNK_W-1:1] pair);
    case (mode_r)
      M_16:    return CB_ADDR_W'(step >> 1);
      M_32:    return CB_ADDR_W'(step);
      M_64:    return CB_ADDR_W'({step, pair[1]});
      default: return CB_ADDR_W'({step, pair});
    endcase
  endfunction

  function automatic logic half_of(input logic step_lsb, input logic chunk_lsb);
    return (mode_r == M_16) ? step_lsb : chunk_lsb;
  endfunction

  // ---------------------------------------------------------------------------
  // Token pipelines
  // ---------------------------------------------------------------------------
  tok_t fwd_tok[FWD_DEPTH];
  tok_t bwd_tok[BWD_DEPTH];
  logic bwd_top[BWD_DEPTH];

  always_comb begin
    fwd_tok[0] = i_fwd;
    fwd_tok[0].valid = i_fwd.valid && (i_fwd.step < steps_m);
    bwd_tok[0] = i_bwd;
    bwd_tok[0].valid = i_bwd.valid && (i_bwd.step < steps_m);
    bwd_top[0]       = bwd_tok[0].valid &&
        ((i_bwd.step[4:0] == 5'(WIN_LEN - 1)) || (i_bwd.step == steps_m - 1'b1));
  end

  always_ff @(posedge i_clk) begin
    if (flush) begin
      for (int k = 1; k < FWD_DEPTH; k++) begin
        fwd_tok[k] <= '0;
      end
      for (int k = 1; k < BWD_DEPTH; k++) begin
        bwd_tok[k] <= '0;
        bwd_top[k] <= 1'b0;
      end
    end else begin
      for (int k = 1; k < FWD_DEPTH; k++) begin
        fwd_tok[k] <= fwd_tok[k-1];
      end
      for (int k = 1; k < BWD_DEPTH; k++) begin
        bwd_tok[k] <= bwd_tok[k-1];
        bwd_top[k] <= bwd_top[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count words
  // ---------------------------------------------------------------------------
  // The two passes share the single-port bank. The forward pass reads on even
  // schedule cycles and the backward pass on odd ones. Requests leave from
  // registers and the data returns three cycles after the schedule cycle.
  logic [     CB_LAT:0] fwd_read_r;
  logic [     CB_LAT:0] bwd_read_r;
  logic [CB_ADDR_W-1:0] fwd_word;
  logic [CB_ADDR_W-1:0] bwd_word;
  logic [CB_WORD_W-1:0] fwd_word_r;
  logic [CB_WORD_W-1:0] bwd_word_r;
  logic                 fwd_half;
  logic                 bwd_half;

  assign fwd_word = word_of(fwd_tok[0].step, fwd_tok[0].chunk[CHUNK_W-1:1]);
  assign bwd_word = word_of(bwd_tok[0].step, bwd_tok[0].chunk[CHUNK_W-1:1]);
  always_ff @(posedge i_clk) begin
    if (flush) begin
      o_cb_rd_en <= 1'b0;
    end else begin
      o_cb_rd_en <= i_odd ? bwd_tok[0].valid : fwd_tok[0].valid;
    end
    o_cb_rd_addr <= i_odd ? bwd_word : fwd_word;
  end

  always_ff @(posedge i_clk) begin
    if (flush) begin
      fwd_read_r <= '0;
      bwd_read_r <= '0;
    end else begin
      fwd_read_r <= {fwd_read_r[CB_LAT-1:0], !i_odd && fwd_tok[0].valid};
      bwd_read_r <= {bwd_read_r[CB_LAT-1:0], i_odd && bwd_tok[0].valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwd_read_r[CB_LAT]) begin
      fwd_word_r <= i_cb_rd_data;
    end
    if (bwd_read_r[CB_LAT]) begin
      bwd_word_r <= i_cb_rd_data;
    end
  end

  // Channel metrics of one chunk
  function automatic chunk_met_t chunk_metrics(input logic [CB_WORD_W-1:0] word, input logic half);
    chunk_met_t met;
    for (int u = 0; u < CHUNK_SLOTS; u++) begin
      met[u] = i_metric[word[(int'(half)*CHUNK_SLOTS+u)*COUNT_W+:COUNT_W]];
    end
    return met;
  endfunction

  chunk_met_t fwd_met_r[FWD_MET_DELAY+1];
  chunk_met_t bwd_met_r[BWD_MET_DELAY+1];

  assign fwd_half = half_of(fwd_tok[FWD_MET].step[0], fwd_tok[FWD_MET].chunk[0]);
  assign bwd_half = half_of(bwd_tok[BWD_MET].step[0], bwd_tok[BWD_MET].chunk[0]);

  // Metrics wait here for the LLRs, which come from further away
  always_ff @(posedge i_clk) begin
    fwd_met_r[0] <= chunk_metrics(fwd_word_r, fwd_half);
    bwd_met_r[0] <= chunk_metrics(bwd_word_r, bwd_half);
    for (int k = 1; k <= FWD_MET_DELAY; k++) begin
      fwd_met_r[k] <= fwd_met_r[k-1];
    end
    for (int k = 1; k <= BWD_MET_DELAY; k++) begin
      bwd_met_r[k] <= bwd_met_r[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Prior reads
  // ---------------------------------------------------------------------------
  llr_pos_t             fwd_pos_r;
  llr_pos_t             fwd_pos_nxt;
  llr_pos_t             fwd_pos_d   [FWD_IN+1];
  llr_req_t [PORTS-1:0] low_req_r;
  llr_req_t [PORTS-1:0] high_req_r;
  logic                 read_low;
  logic                 read_high;

  always_comb begin
    fwd_pos_nxt = fwd_pos_r;
    if (i_clear) begin
      fwd_pos_nxt.row  = '0;
      fwd_pos_nxt.lane = (ODD_ENGINE && i_m_code == M_16) ? LANE_W'(2) : '0;
    end else if (fwd_tok[0].valid && fwd_tok[0].last) begin
      fwd_pos_nxt = pos_add(fwd_pos_r, sym_bits_m);
    end
  end

  // Requests of the next step are formed a cycle ahead
  always_ff @(posedge i_clk) begin
    fwd_pos_r <= fwd_pos_nxt;
    for (int p = 0; p < PORTS; p++) begin
      low_req_r[p]  <= pos_req(1'b1, pos_add(fwd_pos_nxt, 3'(p)));
      high_req_r[p] <= pos_req(1'b1, pos_add(fwd_pos_nxt, 3'(p + PORTS)));
    end
  end

  assign fwd_pos_d[0] = fwd_pos_r;

  always_ff @(posedge i_clk) begin
    for (int k = 1; k <= FWD_IN; k++) begin
      fwd_pos_d[k] <= fwd_pos_d[k-1];
    end
  end

  assign read_low  = fwd_tok[0].valid && fwd_tok[0].first && !i_first_iter;
  assign read_high = fwd_tok[0].valid && (fwd_tok[0].chunk == CHUNK_W'(1)) && !i_first_iter;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (read_low) begin
        o_rd_req[p] <= low_req_r[p];
      end else begin
        o_rd_req[p]    <= high_req_r[p];
        o_rd_req[p].en <= read_high && (p + PORTS < int'(sym_bits_m));
      end
      if (flush) begin
        o_rd_req[p].en <= 1'b0;
      end
    end
  end

  // Returned LLRs, steered by the lane of each request. The route of
  // cpd_inner holds each request a cycle on its way to the LLR memory.
  llr_req_t [PRIOR_LAT-1:0][PORTS-1:0] rd_req_r;
  llr_t                                port_data [PORTS];
  llr_t                                low_r     [PORTS];
  sym_llr_t                            fwd_llr_r;

  always_ff @(posedge i_clk) begin
    rd_req_r <= {rd_req_r[PRIOR_LAT-2:0], o_rd_req};
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      if (rd_req_r[PRIOR_LAT-1][p].next) begin
        port_data[p] = i_rd_next[rd_req_r[PRIOR_LAT-1][p].lane];
      end else begin
        port_data[p] = i_rd_own[rd_req_r[PRIOR_LAT-1][p].lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    low_r <= port_data;
  end

  // Bits 4 and up arrive a cycle after bits 0 to 3
  always_ff @(posedge i_clk) begin
    if (fwd_tok[FWD_IN-1].valid && fwd_tok[FWD_IN-1].first) begin
      for (int k = 0; k < SYM_BITS_MAX; k++) begin
        if (i_first_iter || k >= int'(sym_bits_m)) begin
          fwd_llr_r[k] <= '0;
        end else if (k < PORTS) begin
          fwd_llr_r[k] <= low_r[k];
        end else begin
          fwd_llr_r[k] <= port_data[k-PORTS];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window buffer slice of this engine
  // ---------------------------------------------------------------------------
  // The shared RAM is read a cycle early and its data registered here, so the
  // wires from the RAM to every engine have a cycle of their own
  logic     [WB_W-1:0] wb_rd_data;
  sym_llr_t            bwd_llr;

  assign o_wb_wr_data = {fwd_llr_r, fwd_pos_d[FWD_IN]};
  assign bwd_llr      = wb_rd_data[WB_W-1-:SYM_BITS_MAX*LLR_W];

  always_ff @(posedge i_clk) begin
    wb_rd_data <= i_wb_rd_data;
  end

  // ---------------------------------------------------------------------------
  // Forward recursion
  // ---------------------------------------------------------------------------
  gamma_t [            1:0][1:0] fwd_gamma;
  xsum_t  [CHUNK_SLOTS-1:0]      fwd_x_unused;
  esum_t  [            1:0][1:0] fwd_e_unused;
  sm_t                           alpha_in;
  sm_t                           alpha_out;
  sm_t                           alpha_load;
  sm_t                           alpha_end_r;
  logic                          alpha_step;

  cpd_inner_branch u_fwd_branch (
      .i_clk   (i_clk),
      .i_rst_n (!flush),
      .i_check (fwd_tok[FWD_IN].valid && fwd_tok[FWD_IN].last),
      .i_m_code(mode_r),
      .i_chunk (fwd_tok[FWD_IN].chunk),
      .i_first (fwd_tok[FWD_IN].first),
      .i_met   (fwd_met_r[FWD_MET_DELAY]),
      .i_llr   (fwd_llr_r),
      .o_x     (fwd_x_unused),
      .o_e     (fwd_e_unused),
      .o_gamma (fwd_gamma)
  );

  always_comb begin
    if (ENGINE == 0) begin
      alpha_load = sm_t'(SM_KNOWN_NEG);
    end else if (i_first_iter) begin
      alpha_load = '0;
    end else begin
      alpha_load = i_alpha_prev;
    end
  end

  assign alpha_step = fwd_tok[FWD_REC].valid && fwd_tok[FWD_REC].last;

  cpd_inner_recur u_alpha (
      .i_clk       (i_clk),
      .i_rst_n     (!flush),
      .i_load      (i_clear),
      .i_load_value(alpha_load),
      .i_direct    ({fwd_gamma[0][1], fwd_gamma[0][0]}),
      .i_cross     ({fwd_gamma[1][1], fwd_gamma[1][0]}),
      .i_step      (alpha_step),
      .i_use_init  (1'b0),
      .i_init      ('0),
      .o_metric_in (alpha_in),
      .o_metric_out(alpha_out)
  );

  always_ff @(posedge i_clk) begin
    if (alpha_step && fwd_tok[FWD_REC].step == steps_m - 1'b1) begin
      alpha_end_r <= alpha_out;
    end
  end

  assign o_alpha_end = alpha_end_r;

  // Forward metric of each step for the backward pass, read like the window
  // buffer a cycle early
  sm_t alpha_rd;

  assign o_alpha_wr_data = alpha_in;

  always_ff @(posedge i_clk) begin
    alpha_rd <= i_alpha_rd_data;
  end

  // ---------------------------------------------------------------------------
  // Backward recursion
  // ---------------------------------------------------------------------------
  gamma_t [            1:0][1:0] bwd_gamma;
  xsum_t  [CHUNK_SLOTS-1:0]      bwd_x;
  esum_t  [            1:0][1:0] bwd_e;
  sm_t                           beta_in;
  sm_t                           beta_out;
  sm_t                           beta_init_r;
  logic   [   WINDOW_W-1:0]      init_win;
  sm_t                           bound_r      [WINS_MAX];
  sm_t                           beta_first_r;
  logic                          beta_step;
  logic   [   WINDOW_W-1:0]      bwd_win;

  cpd_inner_branch u_bwd_branch (
      .i_clk   (i_clk),
      .i_rst_n (!flush),
      .i_check (bwd_tok[BWD_IN].valid && bwd_tok[BWD_IN].last),
      .i_m_code(mode_r),
      .i_chunk (bwd_tok[BWD_IN].chunk),
      .i_first (bwd_tok[BWD_IN].first),
      .i_met   (bwd_met_r[BWD_MET_DELAY]),
      .i_llr   (bwd_llr),
      .o_x     (bwd_x),
      .o_e     (bwd_e),
      .o_gamma (bwd_gamma)
  );

  assign bwd_win   = bwd_tok[BWD_REC].step[STEP_W-1:5];
  assign beta_step = bwd_tok[BWD_REC].valid && bwd_tok[BWD_REC].last;

  // Start of each window from the previous phase, picked a cycle ahead. The
  // window number of an idle slot can lie past the stored boundaries, and the
  // value is then held rather than read out of range.
  assign init_win  = bwd_tok[BWD_REC-1].step[STEP_W-1:5];

  always_ff @(posedge i_clk) begin
    if (i_first_iter) begin
      beta_init_r <= '0;
    end else if (init_win == last_win_m) begin
      beta_init_r <= LAST_ENGINE ? '0 : i_beta_next;
    end else if (init_win < WINDOW_W'(WINS_MAX - 1)) begin
      beta_init_r <= bound_r[init_win+1'b1];
    end
  end

  cpd_inner_recur u_beta (
      .i_clk       (i_clk),
      .i_rst_n     (!flush),
      .i_load      (1'b0),
      .i_load_value('0),
      .i_direct    ({bwd_gamma[1][0], bwd_gamma[0][0]}),
      .i_cross     ({bwd_gamma[1][1], bwd_gamma[0][1]}),
      .i_step      (beta_step),
      .i_use_init  (bwd_top[BWD_REC]),
      .i_init      (beta_init_r),
      .o_metric_in (beta_in),
      .o_metric_out(beta_out)
  );

  // A window start is overwritten one window slot after its last use
  always_ff @(posedge i_clk) begin
    if (beta_step && bwd_tok[BWD_REC].step[4:0] == '0) begin
      bound_r[bwd_win] <= beta_out;
    end
    if (i_clear) begin
      beta_first_r <= bound_r[0];
    end
  end

  assign o_beta_first = beta_first_r;

  // ---------------------------------------------------------------------------
  // Extrinsic output
  // ---------------------------------------------------------------------------
  xsum_t    [CHUNK_SLOTS-1:0]      x_r       [ X_DELAY];
  esum_t    [            1:0][1:0] e_r       [ X_DELAY];
  logic     [       WB_W-1:0]      wb_d      [WB_DELAY];
  sym_llr_t                        out_llr;
  llr_pos_t                        ext_pos;
  llr_pos_t                        out_pos;
  logic                            ext_valid;
  logic                            ext_tail;
  sym_llr_t                        ext;

  always_ff @(posedge i_clk) begin
    x_r[0] <= bwd_x;
    e_r[0] <= bwd_e;
    for (int k = 1; k < X_DELAY; k++) begin
      x_r[k] <= x_r[k-1];
      e_r[k] <= e_r[k-1];
    end
    wb_d[0] <= wb_rd_data;
    for (int k = 1; k < WB_DELAY; k++) begin
      wb_d[k] <= wb_d[k-1];
    end
  end

  assign out_llr = wb_d[EXT_LLR-BWD_IN-1][WB_W-1-:SYM_BITS_MAX*LLR_W];
  assign ext_pos = wb_d[EXT_OUT-BWD_IN-2][LLR_ROW_W+LANE_W-1:0];
  assign out_pos = wb_d[EXT_OUT-BWD_IN-1][LLR_ROW_W+LANE_W-1:0];

  cpd_inner_ext u_ext (
      .i_clk    (i_clk),
      .i_rst_n  (!flush),
      .i_m_code (mode_r),
      .i_tok    (bwd_tok[EXT_IN]),
      .i_x      (x_r[X_DELAY-1]),
      .i_e      (e_r[X_DELAY-1]),
      .i_alpha  (alpha_rd),
      .i_beta   (beta_in),
      .i_out_llr(out_llr),
      .o_valid  (ext_valid),
      .o_tail   (ext_tail),
      .o_ext    (ext)
  );

  // ---------------------------------------------------------------------------
  // Extrinsic writes
  // ---------------------------------------------------------------------------
  // Bits 4 and up go a cycle after bits 0 to 3, as they were read
  logic                 write_low;
  logic                 write_high_r;
  logic                 tail_high_r;
  llr_req_t [PORTS-1:0] low_wr_req_r;
  llr_req_t [PORTS-1:0] high_wr_req_r;
  llr_t                 high_ext_r    [SYM_BITS_MAX-PORTS];

  assign write_low = ext_valid;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      write_high_r <= 1'b0;
      tail_high_r  <= 1'b0;
    end else begin
      write_high_r <= write_low && (sym_bits_m > 3'(PORTS));
      tail_high_r  <= write_low && ext_tail && (sym_bits_m > 3'(PORTS));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      low_wr_req_r[p]  <= pos_req(1'b1, pos_add(ext_pos, 3'(p)));
      high_wr_req_r[p] <= pos_req(1'b1, pos_add(out_pos, 3'(p + PORTS)));
    end
    for (int k = 0; k < SYM_BITS_MAX - PORTS; k++) begin
      high_ext_r[k] <= ext[PORTS+k];
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      if (write_high_r) begin
        o_wr_req[p]    = high_wr_req_r[p];
        o_wr_req[p].en = (p + PORTS < int'(sym_bits_m));
        o_wr_data[p]   = (p < SYM_BITS_MAX - PORTS) ? high_ext_r[p] : '0;
      end else begin
        o_wr_req[p]    = low_wr_req_r[p];
        o_wr_req[p].en = write_low;
        o_wr_data[p]   = ext[p];
      end
    end
  end

  assign o_wr_last = tail_high_r || (write_low && ext_tail && (sym_bits_m == 3'(PORTS)));

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < SYM_BITS_MAX; k++) begin : g_check_prior
    llr_t prior;
    assign prior = fwd_llr_r[k];
    a_prior_range :
    assert property (@(posedge i_clk) disable iff (flush)
        (fwd_tok[FWD_IN].valid && fwd_tok[FWD_IN].first) |-> (int'(prior) >= -LLR_MAX));
  end
  a_write_overlap :
  assert property (@(posedge i_clk) disable iff (flush) !(write_low && write_high_r));
`endif

endmodule
