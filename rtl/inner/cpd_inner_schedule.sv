// =============================================================================
// cpd_inner_schedule.sv : inner phase control and window schedule
// =============================================================================

module cpd_inner_schedule
  import cpd_pkg::*;
  import cpd_inner_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_srst,
    input  logic                          i_start,
    input  m_code_e                       i_m_code,
    input  logic                          i_first_iter,
    input  metric_table_t                 i_metric,
    input  logic                          i_wr_last,
    output logic                          o_busy,
    output logic                          o_done,
    output logic                          o_clear,
    output m_code_e                       o_m_code,
    output logic                          o_first_iter,
    output metric_table_t                 o_metric,
    output logic                          o_odd,
    output tok_t                          o_fwd,
    output tok_t                          o_bwd,
    output logic                          o_wb_wr_en,
    output logic          [WB_ADDR_W-1:0] o_wb_wr_addr,
    output logic                          o_wb_rd_en,
    output logic          [WB_ADDR_W-1:0] o_wb_rd_addr,
    output logic                          o_alpha_wr_en,
    output logic          [WB_ADDR_W-1:0] o_alpha_wr_addr,
    output logic                          o_alpha_rd_en,
    output logic          [WB_ADDR_W-1:0] o_alpha_rd_addr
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
      done_r  <= i_wr_last;
      if (i_start && !busy_r) begin
        busy_r <= 1'b1;
      end else if (i_wr_last) begin
        busy_r <= 1'b0;
      end
      if (clear_r) begin
        run_r <= 1'b1;
      end else if (tail) begin
        run_r <= 1'b0;
      end
    end
  end

  assign o_busy       = busy_r;
  assign o_done       = done_r;
  assign o_clear      = clear_r;
  assign o_m_code     = m_code_r;
  assign o_first_iter = first_iter_r;
  assign o_metric     = metric_r;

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

  assign o_fwd = fwd_tok;
  assign o_bwd = bwd_tok;

  // A slot lasts an even number of cycles, so this is the cycle parity
  assign o_odd = (m_code_r == M_16) ? sub_r[0] : chunk_r[0];

  // ---------------------------------------------------------------------------
  // Window buffer ports
  // ---------------------------------------------------------------------------
  // Every engine uses the same window buffer address in a cycle. Steps past
  // the end of a segment write entries that no real step reads. Reads leave a
  // cycle ahead of use, because every engine registers the data it gets.
  tok_t fwd_d[FWD_REC+1];
  tok_t bwd_d[ALPHA_RD+1];
  logic wb_wr_en;
  logic wb_rd_en;
  logic alpha_wr_en;
  logic alpha_rd_en;

  assign fwd_d[0]        = fwd_tok;
  assign bwd_d[0]        = bwd_tok;

  assign o_wb_wr_en      = wb_wr_en;
  assign o_wb_wr_addr    = fwd_d[FWD_IN].step[WB_ADDR_W-1:0];
  assign o_wb_rd_en      = wb_rd_en;
  assign o_wb_rd_addr    = bwd_d[WB_RD].step[WB_ADDR_W-1:0];
  assign o_alpha_wr_en   = alpha_wr_en;
  assign o_alpha_wr_addr = fwd_d[FWD_REC].step[WB_ADDR_W-1:0];
  assign o_alpha_rd_en   = alpha_rd_en;
  assign o_alpha_rd_addr = bwd_d[ALPHA_RD].step[WB_ADDR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      for (int k = 1; k <= FWD_REC; k++) begin
        fwd_d[k] <= '0;
      end
      for (int k = 1; k <= ALPHA_RD; k++) begin
        bwd_d[k] <= '0;
      end
    end else begin
      for (int k = 1; k <= FWD_REC; k++) begin
        fwd_d[k] <= fwd_d[k-1];
      end
      for (int k = 1; k <= ALPHA_RD; k++) begin
        bwd_d[k] <= bwd_d[k-1];
      end
    end
  end

  assign wb_wr_en    = fwd_d[FWD_IN].valid && fwd_d[FWD_IN].first;
  assign wb_rd_en    = bwd_d[WB_RD].valid && bwd_d[WB_RD].first;
  assign alpha_wr_en = fwd_d[FWD_REC].valid && fwd_d[FWD_REC].last;
  assign alpha_rd_en = bwd_d[ALPHA_RD].valid && bwd_d[ALPHA_RD].first;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) i_start |-> !busy_r);
  a_wb_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
      !(wb_wr_en && wb_rd_en && o_wb_wr_addr == o_wb_rd_addr));
  a_alpha_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
      !(alpha_wr_en && alpha_rd_en && o_alpha_wr_addr == o_alpha_rd_addr));
  // Engines end a phase after the schedule stops, never as it starts
  a_done_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
      !i_wr_last || !(run_r || clear_r));
`endif

endmodule
