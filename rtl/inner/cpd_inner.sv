// =============================================================================
// cpd_inner.sv : accumulate-PPM APP decoder, 16 engines
// =============================================================================

module cpd_inner
  import cpd_pkg::*;
  import cpd_inner_pkg::*;
#(
    parameter int MAX_M = 128
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic                                                        i_srst,
    input  logic                                                        i_start,
    input  m_code_e                                                     i_m_code,
    input  logic                                                        i_first_iter,
    input  metric_table_t                                               i_metric,
    output logic                                                        o_busy,
    output logic                                                        o_done,
    output logic          [  ENGINES-1:0]                               o_cb_rd_en,
    output logic          [  ENGINES-1:0][CB_ADDR_W-1:0]                o_cb_rd_addr,
    input  logic          [  ENGINES-1:0][CB_WORD_W-1:0]                i_cb_rd_data,
    output logic          [LLR_BANKS-1:0][LLR_LANES-1:0]                o_llr_rd_en,
    output logic          [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] o_llr_rd_row,
    input  logic          [LLR_BANKS-1:0][LLR_LANES-1:0][    LLR_W-1:0] i_llr_rd_data,
    output logic          [LLR_BANKS-1:0][LLR_LANES-1:0]                o_llr_wr_en,
    output logic          [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] o_llr_wr_row,
    output logic          [LLR_BANKS-1:0][LLR_LANES-1:0][    LLR_W-1:0] o_llr_wr_data
);

  // ---------------------------------------------------------------------------
  // Phase control
  // ---------------------------------------------------------------------------
  m_code_e                     m_code_r;
  logic                        first_iter_r;
  metric_table_t               metric_r;
  logic                        busy_r;
  logic                        clear_r;
  logic                        run_r;
  logic                        done_r;
  logic                        tail;
  logic          [ENGINES-1:0] wr_last;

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
      done_r  <= &wr_last;
      if (i_start && !busy_r) begin
        busy_r <= 1'b1;
      end else if (&wr_last) begin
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
  // Window schedule shared by every engine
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

  // A slot lasts an even number of cycles, so this is the cycle parity
  assign odd = (m_code_r == M_16) ? sub_r[0] : chunk_r[0];

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  llr_req_t [ENGINES-1:0][PORTS-1:0] rd_req;
  llr_req_t [ENGINES-1:0][PORTS-1:0] wr_req;
  llr_t     [ENGINES-1:0][PORTS-1:0] wr_data;
  logic     [ENGINES-1:0][ WB_W-1:0] wb_wr_data;
  logic     [ENGINES-1:0][ WB_W-1:0] wb_rd_data;
  sm_t      [ENGINES-1:0]            alpha_wr_data;
  sm_t      [ENGINES-1:0]            alpha_rd_data;
  // The last engine's end metric and the first engine's start metric have no
  // neighbour to take them.
  // verilator lint_off UNUSEDSIGNAL
  sm_t      [ENGINES-1:0]            alpha_end;
  sm_t      [ENGINES-1:0]            beta_first;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    llr_t [LLR_LANES-1:0] rd_next;
    sm_t                  alpha_prev;
    sm_t                  beta_next;

    if (e + 1 < ENGINES) begin : g_inside
      assign rd_next   = i_llr_rd_data[e+1];
      assign beta_next = beta_first[e+1];
    end else begin : g_edge
      assign rd_next   = '0;
      assign beta_next = '0;
    end
    if (e > 0) begin : g_after
      assign alpha_prev = alpha_end[e-1];
    end else begin : g_head
      assign alpha_prev = '0;
    end

    cpd_inner_engine #(
        .ENGINE(e)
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
        .o_cb_rd_en     (o_cb_rd_en[e]),
        .o_cb_rd_addr   (o_cb_rd_addr[e]),
        .i_cb_rd_data   (i_cb_rd_data[e]),
        .o_rd_req       (rd_req[e]),
        .i_rd_own       (i_llr_rd_data[e]),
        .i_rd_next      (rd_next),
        .o_wr_req       (wr_req[e]),
        .o_wr_data      (wr_data[e]),
        .o_wb_wr_data   (wb_wr_data[e]),
        .i_wb_rd_data   (wb_rd_data[e]),
        .o_alpha_wr_data(alpha_wr_data[e]),
        .i_alpha_rd_data(alpha_rd_data[e]),
        .i_alpha_prev   (alpha_prev),
        .o_alpha_end    (alpha_end[e]),
        .i_beta_next    (beta_next),
        .o_beta_first   (beta_first[e]),
        .o_wr_last      (wr_last[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Window buffers
  // ---------------------------------------------------------------------------
  // On the position-locked schedule every engine uses the same window buffer
  // address in a cycle, and one wide RAM serves them all. Steps past the end
  // of a segment write entries that no real step reads.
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
      .WIDTH(ENGINES * WB_W)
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
      .WIDTH(ENGINES * SM_W)
  ) u_alpha (
      .i_clk    (i_clk),
      .i_rd_en  (alpha_rd_en),
      .i_rd_addr(bwd_d[EXT_IN-1].step[WB_ADDR_W-1:0]),
      .o_rd_data(alpha_rd_data),
      .i_wr_en  (alpha_wr_en),
      .i_wr_addr(fwd_d[FWD_REC].step[WB_ADDR_W-1:0]),
      .i_wr_data(alpha_wr_data)
  );

  // ---------------------------------------------------------------------------
  // LLR memory requests by bank and lane
  // ---------------------------------------------------------------------------
  // An engine reaches into the next bank only for the straddling symbol of an
  // even engine at M=16, in a slot where the owner of that bank is idle.
  always_comb begin
    o_llr_rd_en   = '0;
    o_llr_rd_row  = '0;
    o_llr_wr_en   = '0;
    o_llr_wr_row  = '0;
    o_llr_wr_data = '0;
    for (int e = 0; e < ENGINES; e++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int bank = e; bank <= e + 1 && bank < LLR_BANKS; bank++) begin
          for (int lane = 0; lane < LLR_LANES; lane++) begin
            if (rd_req[e][p].en && (bank == e + int'(rd_req[e][p].next)) &&
                (int'(rd_req[e][p].lane) == lane)) begin
              o_llr_rd_en[bank][lane]  = 1'b1;
              o_llr_rd_row[bank][lane] = rd_req[e][p].row;
            end
            if (wr_req[e][p].en && (bank == e + int'(wr_req[e][p].next)) &&
                (int'(wr_req[e][p].lane) == lane)) begin
              o_llr_wr_en[bank][lane]   = 1'b1;
              o_llr_wr_row[bank][lane]  = wr_req[e][p].row;
              o_llr_wr_data[bank][lane] = wr_data[e][p];
            end
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic rd_clash;
  logic wr_clash;

  always_comb begin
    int rd_count[LLR_BANKS][LLR_LANES];
    int wr_count[LLR_BANKS][LLR_LANES];
    rd_clash = 1'b0;
    wr_clash = 1'b0;
    for (int bank = 0; bank < LLR_BANKS; bank++) begin
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        rd_count[bank][lane] = 0;
        wr_count[bank][lane] = 0;
      end
    end
    for (int e = 0; e < ENGINES; e++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (rd_req[e][p].en) begin
          rd_count[(e+int'(rd_req[e][p].next))%LLR_BANKS][rd_req[e][p].lane] += 1;
        end
        if (wr_req[e][p].en) begin
          wr_count[(e+int'(wr_req[e][p].next))%LLR_BANKS][wr_req[e][p].lane] += 1;
        end
      end
    end
    for (int bank = 0; bank < LLR_BANKS; bank++) begin
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        if (rd_count[bank][lane] > 1) rd_clash = 1'b1;
        if (wr_count[bank][lane] > 1) wr_clash = 1'b1;
      end
    end
  end

  a_rd_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) !rd_clash);
  a_wr_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) !wr_clash);
  a_last_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
      !(rd_req[ENGINES-1][0].en && rd_req[ENGINES-1][0].next));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) i_start |-> !busy_r);
  a_wb_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
      !(wb_wr_en && wb_rd_en &&
        fwd_d[FWD_IN].step[WB_ADDR_W-1:0] == bwd_d[BWD_IN-1].step[WB_ADDR_W-1:0]));
  a_alpha_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
      !(alpha_wr_en && alpha_rd_en &&
        fwd_d[FWD_REC].step[WB_ADDR_W-1:0] == bwd_d[EXT_IN-1].step[WB_ADDR_W-1:0]));
  a_mode_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
      i_start |-> (16 << int'(i_m_code)) <= MAX_M);
  // Engines end a phase after the schedule stops
  a_done_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) !(&wr_last) || !run_r);
`endif

endmodule
