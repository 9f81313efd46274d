// =============================================================================
// cpd_pnr_inner.sv : one inner engine with its schedule, for layout
// =============================================================================

// The schedule and window buffers follow cpd_inner for a single engine. The
// engine index is even and inside the row, so it has both neighbours and the
// straddling reads of M=16.
module cpd_pnr_inner
  import cpd_pkg::*;
  import cpd_inner_pkg::*;
#(
    parameter int ENGINE = 2
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_srst,
    input  logic                                   i_start,
    input  m_code_e                                i_m_code,
    input  logic                                   i_first_iter,
    input  metric_table_t                          i_metric,
    output logic                                   o_busy,
    output logic                                   o_done,
    output logic                                   o_cb_rd_en,
    output logic                   [CB_ADDR_W-1:0] o_cb_rd_addr,
    input  logic                   [CB_WORD_W-1:0] i_cb_rd_data,
    output llr_req_t               [    PORTS-1:0] o_rd_req,
    input  llr_t                   [LLR_LANES-1:0] i_rd_own,
    input  llr_t                   [LLR_LANES-1:0] i_rd_next,
    output llr_req_t               [    PORTS-1:0] o_wr_req,
    output llr_t                   [    PORTS-1:0] o_wr_data,
    input  sm_t                                    i_alpha_prev,
    output sm_t                                    o_alpha_end,
    input  sm_t                                    i_beta_next,
    output sm_t                                    o_beta_first
);

  // ---------------------------------------------------------------------------
  // Phase control
  // ---------------------------------------------------------------------------
  m_code_e       m_code_r;
  logic          first_iter_r;
  metric_table_t metric_r;
  logic          busy_r;
  logic          clear_r;
  logic          run_r;
  logic          done_r;
  logic          tail;
  logic          wr_last;

  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      m_code_r     <= i_m_code;
      first_iter_r <= i_first_iter;
      metric_r     <= i_metric;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      busy_r  <= 1'b0;
      clear_r <= 1'b0;
      run_r   <= 1'b0;
      done_r  <= 1'b0;
    end else begin
      clear_r <= i_start && !busy_r;
      done_r  <= wr_last;
      if (i_start && !busy_r) begin
        busy_r <= 1'b1;
      end else if (wr_last) begin
        busy_r <= 1'b0;
      end
      if (clear_r) begin
        run_r <= 1'b1;
      end else if (tail) begin
        run_r <= 1'b0;
      end
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;

  // ---------------------------------------------------------------------------
  // Window schedule
  // ---------------------------------------------------------------------------
  logic [WINDOW_W-1:0] slot_r;
  logic [         4:0] sub_r;
  logic [ CHUNK_W-1:0] chunk_r;
  logic                chunk_end;
  logic                sub_end;
  logic [WINDOW_W-1:0] wins;
  tok_t                fwd_tok;
  tok_t                bwd_tok;
  logic                odd;

  assign wins      = WINDOW_W'(win_count(m_code_r));
  assign chunk_end = (chunk_r == CHUNK_W'((1 << int'(m_code_r)) - 1));
  assign sub_end   = (sub_r == 5'(WIN_LEN - 1));
  assign tail      = run_r && chunk_end && sub_end && (slot_r == wins);

  always_ff @(posedge i_clk) begin
    if (!run_r) begin
      slot_r  <= '0;
      sub_r   <= '0;
      chunk_r <= '0;
    end else if (chunk_end) begin
      chunk_r <= '0;
      sub_r   <= sub_r + 1'b1;
      if (sub_end) begin
        slot_r <= slot_r + 1'b1;
      end
    end else begin
      chunk_r <= chunk_r + 1'b1;
    end
  end

  always_comb begin
    fwd_tok.valid = run_r && (slot_r < wins);
    fwd_tok.step  = {slot_r, sub_r};
    fwd_tok.chunk = chunk_r;
    fwd_tok.first = (chunk_r == '0);
    fwd_tok.last  = chunk_end;
    fwd_tok.tail  = 1'b0;
    bwd_tok.valid = run_r && (slot_r != '0);
    bwd_tok.step  = {slot_r - 1'b1, ~sub_r};
    bwd_tok.chunk = chunk_r;
    bwd_tok.first = (chunk_r == '0);
    bwd_tok.last  = chunk_end;
    bwd_tok.tail  = tail;
  end

  assign odd = (m_code_r == M_16) ? sub_r[0] : chunk_r[0];

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  logic [WB_W-1:0] wb_wr_data;
  logic [WB_W-1:0] wb_rd_data;
  sm_t             alpha_wr_data;
  sm_t             alpha_rd_data;

  cpd_inner_engine #(
      .ENGINE(ENGINE)
  ) u_engine (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_srst         (i_srst),
      .i_clear        (clear_r),
      .i_m_code       (m_code_r),
      .i_first_iter   (first_iter_r),
      .i_metric       (metric_r),
      .i_odd          (odd),
      .i_fwd          (fwd_tok),
      .i_bwd          (bwd_tok),
      .o_cb_rd_en     (o_cb_rd_en),
      .o_cb_rd_addr   (o_cb_rd_addr),
      .i_cb_rd_data   (i_cb_rd_data),
      .o_rd_req       (o_rd_req),
      .i_rd_own       (i_rd_own),
      .i_rd_next      (i_rd_next),
      .o_wr_req       (o_wr_req),
      .o_wr_data      (o_wr_data),
      .o_wb_wr_data   (wb_wr_data),
      .i_wb_rd_data   (wb_rd_data),
      .o_alpha_wr_data(alpha_wr_data),
      .i_alpha_rd_data(alpha_rd_data),
      .i_alpha_prev   (i_alpha_prev),
      .o_alpha_end    (o_alpha_end),
      .i_beta_next    (i_beta_next),
      .o_beta_first   (o_beta_first),
      .o_wr_last      (wr_last)
  );

  // ---------------------------------------------------------------------------
  // Window buffers, one engine wide
  // ---------------------------------------------------------------------------
  tok_t fwd_d[FWD_REC+1];
  tok_t bwd_d[EXT_IN];
  logic wb_wr_en;
  logic wb_rd_en;
  logic alpha_wr_en;
  logic alpha_rd_en;

  assign fwd_d[0] = fwd_tok;
  assign bwd_d[0] = bwd_tok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      for (int k = 1; k <= FWD_REC; k++) begin
        fwd_d[k] <= '0;
      end
      for (int k = 1; k < EXT_IN; k++) begin
        bwd_d[k] <= '0;
      end
    end else begin
      for (int k = 1; k <= FWD_REC; k++) begin
        fwd_d[k] <= fwd_d[k-1];
      end
      for (int k = 1; k < EXT_IN; k++) begin
        bwd_d[k] <= bwd_d[k-1];
      end
    end
  end

  assign wb_wr_en    = fwd_d[FWD_IN].valid && fwd_d[FWD_IN].first;
  assign wb_rd_en    = bwd_d[BWD_IN-1].valid && bwd_d[BWD_IN-1].first;
  assign alpha_wr_en = fwd_d[FWD_REC].valid && fwd_d[FWD_REC].last;
  assign alpha_rd_en = bwd_d[EXT_IN-1].valid && bwd_d[EXT_IN-1].first;

  cpd_ram_1r1w #(
      .DEPTH(WB_DEPTH),
      .WIDTH(WB_W)
  ) u_window (
      .i_clk    (i_clk),
      .i_rd_en  (wb_rd_en),
      .i_rd_addr(bwd_d[BWD_IN-1].step[WB_ADDR_W-1:0]),
      .o_rd_data(wb_rd_data),
      .i_wr_en  (wb_wr_en),
      .i_wr_addr(fwd_d[FWD_IN].step[WB_ADDR_W-1:0]),
      .i_wr_data(wb_wr_data)
  );

  cpd_ram_1r1w #(
      .DEPTH(WB_DEPTH),
      .WIDTH(SM_W)
  ) u_alpha (
      .i_clk    (i_clk),
      .i_rd_en  (alpha_rd_en),
      .i_rd_addr(bwd_d[EXT_IN-1].step[WB_ADDR_W-1:0]),
      .o_rd_data(alpha_rd_data),
      .i_wr_en  (alpha_wr_en),
      .i_wr_addr(fwd_d[FWD_REC].step[WB_ADDR_W-1:0]),
      .i_wr_data(alpha_wr_data)
  );

endmodule
