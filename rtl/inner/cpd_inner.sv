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
    input  logic                                                        i_srst_nxt,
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
  // Phase control and window schedule
  // ---------------------------------------------------------------------------
  m_code_e                       m_code;
  logic                          first_iter;
  metric_table_t                 metric;
  logic                          clear;
  logic                          odd;
  tok_t                          fwd_tok;
  tok_t                          bwd_tok;
  logic                          wb_wr_en;
  logic          [WB_ADDR_W-1:0] wb_wr_addr;
  logic                          wb_rd_en;
  logic          [WB_ADDR_W-1:0] wb_rd_addr;
  logic                          alpha_wr_en;
  logic          [WB_ADDR_W-1:0] alpha_wr_addr;
  logic                          alpha_rd_en;
  logic          [WB_ADDR_W-1:0] alpha_rd_addr;
  logic          [  ENGINES-1:0] wr_last;
  logic                          wr_last_r;

  cpd_inner_schedule u_schedule (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_srst         (srst_r),
      .i_start        (i_start),
      .i_m_code       (i_m_code),
      .i_first_iter   (i_first_iter),
      .i_metric       (i_metric),
      .i_wr_last      (wr_last_r),
      .o_busy         (o_busy),
      .o_done         (o_done),
      .o_clear        (clear),
      .o_m_code       (m_code),
      .o_first_iter   (first_iter),
      .o_metric       (metric),
      .o_odd          (odd),
      .o_fwd          (fwd_tok),
      .o_bwd          (bwd_tok),
      .o_wb_wr_en     (wb_wr_en),
      .o_wb_wr_addr   (wb_wr_addr),
      .o_wb_rd_en     (wb_rd_en),
      .o_wb_rd_addr   (wb_rd_addr),
      .o_alpha_wr_en  (alpha_wr_en),
      .o_alpha_wr_addr(alpha_wr_addr),
      .o_alpha_rd_en  (alpha_rd_en),
      .o_alpha_rd_addr(alpha_rd_addr)
  );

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
        .i_srst_nxt     (i_srst_nxt),
        .i_clear        (clear),
        .i_m_code       (m_code),
        .i_first_iter   (first_iter),
        .i_metric       (metric),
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
  // On the position-locked schedule one wide RAM serves every engine
  cpd_ram_1r1w #(
      .DEPTH(WB_DEPTH),
      .WIDTH(ENGINES * WB_W)
  ) u_window (
      .i_clk    (i_clk),
      .i_rd_en  (wb_rd_en),
      .i_rd_addr(wb_rd_addr),
      .o_rd_data(wb_rd_data),
      .i_wr_en  (wb_wr_en),
      .i_wr_addr(wb_wr_addr),
      .i_wr_data(wb_wr_data)
  );

  cpd_ram_1r1w #(
      .DEPTH(WB_DEPTH),
      .WIDTH(ENGINES * SM_W)
  ) u_alpha (
      .i_clk    (i_clk),
      .i_rd_en  (alpha_rd_en),
      .i_rd_addr(alpha_rd_addr),
      .o_rd_data(alpha_rd_data),
      .i_wr_en  (alpha_wr_en),
      .i_wr_addr(alpha_wr_addr),
      .i_wr_data(alpha_wr_data)
  );

  // ---------------------------------------------------------------------------
  // LLR memory requests by bank and lane
  // ---------------------------------------------------------------------------
  // An engine reaches into the next bank only for the straddling symbol of an
  // even engine at M=16, in a slot where the owner of that bank is idle.
  logic [LLR_BANKS-1:0][LLR_LANES-1:0]                route_rd_en;
  logic [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] route_rd_row;
  logic [LLR_BANKS-1:0][LLR_LANES-1:0]                route_wr_en;
  logic [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] route_wr_row;
  logic [LLR_BANKS-1:0][LLR_LANES-1:0][    LLR_W-1:0] route_wr_data;

  always_comb begin
    route_rd_en   = '0;
    route_rd_row  = '0;
    route_wr_en   = '0;
    route_wr_row  = '0;
    route_wr_data = '0;
    for (int e = 0; e < ENGINES; e++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int bank = e; bank <= e + 1 && bank < LLR_BANKS; bank++) begin
          for (int lane = 0; lane < LLR_LANES; lane++) begin
            if (rd_req[e][p].en && (bank == e + int'(rd_req[e][p].next)) &&
                (int'(rd_req[e][p].lane) == lane)) begin
              route_rd_en[bank][lane]  = 1'b1;
              route_rd_row[bank][lane] = rd_req[e][p].row;
            end
            if (wr_req[e][p].en && (bank == e + int'(wr_req[e][p].next)) &&
                (int'(wr_req[e][p].lane) == lane)) begin
              route_wr_en[bank][lane]   = 1'b1;
              route_wr_row[bank][lane]  = wr_req[e][p].row;
              route_wr_data[bank][lane] = wr_data[e][p];
            end
          end
        end
      end
    end
  end

  // Route output register. The engines and the LLR memory lie far apart, so
  // every request takes a cycle on the way, and the phase ends a cycle later
  // to let its last write land.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      o_llr_rd_en <= '0;
      o_llr_wr_en <= '0;
      wr_last_r   <= 1'b0;
    end else begin
      o_llr_rd_en <= route_rd_en;
      o_llr_wr_en <= route_wr_en;
      wr_last_r   <= &wr_last;
    end
    o_llr_rd_row  <= route_rd_row;
    o_llr_wr_row  <= route_wr_row;
    o_llr_wr_data <= route_wr_data;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r) !rd_clash);
  a_wr_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r) !wr_clash);
  a_last_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
      !(rd_req[ENGINES-1][0].en && rd_req[ENGINES-1][0].next));
  a_mode_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
      i_start |-> (16 << int'(i_m_code)) <= MAX_M);
`endif

endmodule
