// =============================================================================
// cpd_inner_branch.sv : inner branch metrics and reduced metrics
// =============================================================================

module cpd_inner_branch
  import cpd_pkg::*;
  import cpd_inner_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_check,
    input  m_code_e                           i_m_code,
    input  logic       [    CHUNK_W-1:0]      i_chunk,
    input  logic                              i_first,
    input  chunk_met_t                        i_met,
    input  sym_llr_t                          i_llr,
    output xsum_t      [CHUNK_SLOTS-1:0]      o_x,
    output esum_t      [            1:0][1:0] o_e,
    output gamma_t     [            1:0][1:0] o_gamma
);

  localparam int LEVELS = 3;
  localparam int SPAN = CHUNK_SLOTS / 2;

  // ---------------------------------------------------------------------------
  // Prior sums
  // ---------------------------------------------------------------------------
  int unsigned               base;
  llr_t                      low_llr    [          3];
  llr_t                      top_llr;
  logic        [CHUNK_W-1:0] chunk_bits;
  logic signed [    E_W-1:0] high_sum   [          2];
  logic signed [    E_W-1:0] run_sum;
  logic                      prev_bit   [          2];
  xsum_t                     x_nxt      [CHUNK_SLOTS];
  esum_t                     e_nxt      [          2] [2];

  always_comb begin
    base       = int'(i_m_code);
    chunk_bits = i_chunk;
    top_llr    = i_llr[base];
    for (int k = 0; k < 3; k++) begin
      low_llr[k] = i_llr[base+1+k];
    end

    // Bit a[k] above the chunk is chunk bit base-1-k
    run_sum = '0;
    for (int k = 1; k < 3; k++) begin
      if (k < base && chunk_bits[base-1-k] == chunk_bits[base-k]) begin
        run_sum = run_sum + E_W'($signed(i_llr[k]));
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (base == 0) begin
        high_sum[s] = '0;
        prev_bit[s] = s[0];
      end else begin
        high_sum[s] = run_sum + ((chunk_bits[base-1] == s[0]) ? E_W'($signed(i_llr[0])) : '0);
        prev_bit[s] = chunk_bits[0];
      end
      for (int top = 0; top < 2; top++) begin
        e_nxt[s][top] = high_sum[s] + ((top[0] == prev_bit[s]) ? E_W'(top_llr) : '0);
      end
    end

    for (int u = 0; u < CHUNK_SLOTS; u++) begin
      x_nxt[u] = X_W'(i_met[u]);
      if (u[3] == u[2]) x_nxt[u] = x_nxt[u] + X_W'(low_llr[0]);
      if (u[2] == u[1]) x_nxt[u] = x_nxt[u] + X_W'(low_llr[1]);
      if (u[1] == u[0]) x_nxt[u] = x_nxt[u] + X_W'(low_llr[2]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int u = 0; u < CHUNK_SLOTS; u++) begin
      o_x[u] <= x_nxt[u];
    end
    for (int s = 0; s < 2; s++) begin
      for (int top = 0; top < 2; top++) begin
        o_e[s][top] <= e_nxt[s][top];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Branch metrics
  // ---------------------------------------------------------------------------
  gamma_t gamma_r[2][CHUNK_SLOTS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int u = 0; u < CHUNK_SLOTS; u++) begin
        gamma_r[s][u] <= GAMMA_W'($signed(o_x[u])) + GAMMA_W'($signed(o_e[s][u/SPAN]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trees over v with v AND 1 = e, one level a cycle
  // ---------------------------------------------------------------------------
  gamma_t node_r  [LEVELS][2][2][SPAN/2];
  gamma_t node_nxt[LEVELS][2][2][SPAN/2];

  for (genvar s = 0; s < 2; s++) begin : g_start
    for (genvar e = 0; e < 2; e++) begin : g_end
      for (genvar i = 0; i < SPAN / 2; i++) begin : g_leaf
        cpd_maxstar #(
            .W(GAMMA_W)
        ) u_leaf (
            .i_a(gamma_r[s][4*i+e]),
            .i_b(gamma_r[s][4*i+2+e]),
            .o_y(node_nxt[0][s][e][i])
        );
      end
      for (genvar level = 1; level < LEVELS; level++) begin : g_level
        for (genvar i = 0; i < (SPAN / 2) >> level; i++) begin : g_node
          cpd_maxstar #(
              .W(GAMMA_W)
          ) u_node (
              .i_a(node_r[level-1][s][e][2*i]),
              .i_b(node_r[level-1][s][e][2*i+1]),
              .o_y(node_nxt[level][s][e][i])
          );
        end
        for (genvar i = (SPAN / 2) >> level; i < SPAN / 2; i++) begin : g_unused
          assign node_nxt[level][s][e][i] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    node_r <= node_nxt;
  end

  // ---------------------------------------------------------------------------
  // Accumulation over the chunks of a symbol
  // ---------------------------------------------------------------------------
  localparam int FIRST_DELAY = 2 + LEVELS;

  logic   [FIRST_DELAY-1:0] first_r;
  gamma_t                   acc_r   [2][2];
  gamma_t                   acc_nxt [2][2];

  always_ff @(posedge i_clk) begin
    first_r <= {first_r[FIRST_DELAY-2:0], i_first};
  end

  for (genvar s = 0; s < 2; s++) begin : g_acc_start
    for (genvar e = 0; e < 2; e++) begin : g_acc_end
      gamma_t merged;
      cpd_maxstar #(
          .W(GAMMA_W)
      ) u_acc (
          .i_a(acc_r[s][e]),
          .i_b(node_r[LEVELS-1][s][e][0]),
          .o_y(merged)
      );
      assign acc_nxt[s][e] = first_r[FIRST_DELAY-1] ? node_r[LEVELS-1][s][e][0] : merged;
      assign o_gamma[s][e] = acc_r[s][e];
    end
  end

  always_ff @(posedge i_clk) begin
    acc_r <= acc_nxt;
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [FIRST_DELAY:0] check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= '0;
    end else begin
      check_r <= {check_r[FIRST_DELAY-1:0], i_check};
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_check_start
    for (genvar e = 0; e < 2; e++) begin : g_check_end
      a_gamma_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[FIRST_DELAY] |->
          (int'(acc_r[s][e]) >= GAMMA_MIN && int'(acc_r[s][e]) <= GAMMA_MAX));
    end
  end
`endif

endmodule
