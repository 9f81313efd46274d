// =============================================================================
// cpd_inner_ext.sv : inner candidate trees and extrinsic LLRs
// =============================================================================

module cpd_inner_ext
  import cpd_pkg::*;
  import cpd_inner_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  m_code_e                         i_m_code,
    input  tok_t                            i_tok,
    input  xsum_t    [CHUNK_SLOTS-1:0]      i_x,
    input  esum_t    [            1:0][1:0] i_e,
    input  sm_t                             i_alpha,
    input  sm_t                             i_beta,
    input  sym_llr_t                        i_out_llr,
    output logic                            o_valid,
    output logic                            o_tail,
    output sym_llr_t                        o_ext
);

  localparam int STAGES = 8;
  localparam int SPAN = CHUNK_SLOTS / 2;

  // ---------------------------------------------------------------------------
  // Token pipeline
  // ---------------------------------------------------------------------------
  tok_t tok_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < STAGES; k++) begin
        tok_r[k] <= '0;
      end
    end else begin
      tok_r[0] <= i_tok;
      for (int k = 1; k < STAGES; k++) begin
        tok_r[k] <= tok_r[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate metrics
  // ---------------------------------------------------------------------------
  mu_t mu_r[2][CHUNK_SLOTS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int u = 0; u < CHUNK_SLOTS; u++) begin
        mu_r[s][u] <= MU_W'($signed(i_x[u])) + MU_W'($signed(i_e[s][u/SPAN])) +
            ((s == 1) ? MU_W'(i_alpha) : '0) + (u[0] ? MU_W'(i_beta) : '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trees, one max* level a cycle
  // ---------------------------------------------------------------------------
  // The 16-value tree of each start state gives the pair, quad and half nodes.
  // The bit sets of u0 XOR u1 (last) are built from the candidates, those of
  // u1 XOR u2 (mid) from pair nodes and those of u2 XOR u3 (top) from quads.
  mu_t pair_r[2][8];
  mu_t last1_r[2][2][4];
  mu_t quad_r[2][4];
  mu_t mid2_r[2][2][2];
  mu_t last2_r[2][2][2];
  mu_t half_r[2][2];
  mu_t top3_r[2][2];
  mu_t mid3_r[2][2];
  mu_t last3_r[2][2];

  mu_t pair_nxt[2][8];
  mu_t last1_nxt[2][2][4];
  mu_t quad_nxt[2][4];
  mu_t mid2_nxt[2][2][2];
  mu_t last2_nxt[2][2][2];
  mu_t half_nxt[2][2];
  mu_t top3_nxt[2][2];
  mu_t mid3_nxt[2][2];
  mu_t last3_nxt[2][2];

  for (genvar s = 0; s < 2; s++) begin : g_state
    // level 1
    for (genvar i = 0; i < 8; i++) begin : g_pair
      cpd_maxstar #(
          .W(MU_W)
      ) u_pair (
          .i_a(mu_r[s][2*i]),
          .i_b(mu_r[s][2*i+1]),
          .o_y(pair_nxt[s][i])
      );
    end
    for (genvar i = 0; i < 4; i++) begin : g_last1
      cpd_maxstar #(
          .W(MU_W)
      ) u_zero (
          .i_a(mu_r[s][4*i]),
          .i_b(mu_r[s][4*i+3]),
          .o_y(last1_nxt[s][0][i])
      );
      cpd_maxstar #(
          .W(MU_W)
      ) u_one (
          .i_a(mu_r[s][4*i+1]),
          .i_b(mu_r[s][4*i+2]),
          .o_y(last1_nxt[s][1][i])
      );
    end

    // level 2
    for (genvar i = 0; i < 4; i++) begin : g_quad
      cpd_maxstar #(
          .W(MU_W)
      ) u_quad (
          .i_a(pair_r[s][2*i]),
          .i_b(pair_r[s][2*i+1]),
          .o_y(quad_nxt[s][i])
      );
    end
    for (genvar i = 0; i < 2; i++) begin : g_level2
      cpd_maxstar #(
          .W(MU_W)
      ) u_mid_zero (
          .i_a(pair_r[s][4*i]),
          .i_b(pair_r[s][4*i+3]),
          .o_y(mid2_nxt[s][0][i])
      );
      cpd_maxstar #(
          .W(MU_W)
      ) u_mid_one (
          .i_a(pair_r[s][4*i+1]),
          .i_b(pair_r[s][4*i+2]),
          .o_y(mid2_nxt[s][1][i])
      );
      for (genvar b = 0; b < 2; b++) begin : g_last2
        cpd_maxstar #(
            .W(MU_W)
        ) u_last (
            .i_a(last1_r[s][b][2*i]),
            .i_b(last1_r[s][b][2*i+1]),
            .o_y(last2_nxt[s][b][i])
        );
      end
    end

    // level 3
    for (genvar i = 0; i < 2; i++) begin : g_half
      cpd_maxstar #(
          .W(MU_W)
      ) u_half (
          .i_a(quad_r[s][2*i]),
          .i_b(quad_r[s][2*i+1]),
          .o_y(half_nxt[s][i])
      );
    end
    cpd_maxstar #(
        .W(MU_W)
    ) u_top_zero (
        .i_a(quad_r[s][0]),
        .i_b(quad_r[s][3]),
        .o_y(top3_nxt[s][0])
    );
    cpd_maxstar #(
        .W(MU_W)
    ) u_top_one (
        .i_a(quad_r[s][1]),
        .i_b(quad_r[s][2]),
        .o_y(top3_nxt[s][1])
    );
    for (genvar b = 0; b < 2; b++) begin : g_level3
      cpd_maxstar #(
          .W(MU_W)
      ) u_mid (
          .i_a(mid2_r[s][b][0]),
          .i_b(mid2_r[s][b][1]),
          .o_y(mid3_nxt[s][b])
      );
      cpd_maxstar #(
          .W(MU_W)
      ) u_last (
          .i_a(last2_r[s][b][0]),
          .i_b(last2_r[s][b][1]),
          .o_y(last3_nxt[s][b])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r  <= pair_nxt;
    last1_r <= last1_nxt;
    quad_r  <= quad_nxt;
    mid2_r  <= mid2_nxt;
    last2_r <= last2_nxt;
    half_r  <= half_nxt;
    top3_r  <= top3_nxt;
    mid3_r  <= mid3_nxt;
    last3_r <= last3_nxt;
  end

  // ---------------------------------------------------------------------------
  // Both start states, level 4
  // ---------------------------------------------------------------------------
  int unsigned base;
  logic        chunk4;
  logic        prev_bit  [       2];
  mu_t         full_nxt  [       2];
  mu_t         full_r    [       2];
  mu_t         low_nxt   [LOW_BITS] [2];
  mu_t         low_r     [LOW_BITS] [2];
  mu_t         first_half[       2] [2];

  assign base   = int'(i_m_code);
  assign chunk4 = tok_r[3].chunk[0];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      prev_bit[s] = (base == 0) ? s[0] : chunk4;
      for (int b = 0; b < 2; b++) begin
        first_half[s][b] = half_r[s][b^int'(prev_bit[s])];
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_full
    cpd_maxstar #(
        .W(MU_W)
    ) u_full (
        .i_a(half_r[s][0]),
        .i_b(half_r[s][1]),
        .o_y(full_nxt[s])
    );
  end

  for (genvar b = 0; b < 2; b++) begin : g_low
    cpd_maxstar #(
        .W(MU_W)
    ) u_low0 (
        .i_a(first_half[0][b]),
        .i_b(first_half[1][b]),
        .o_y(low_nxt[0][b])
    );
    cpd_maxstar #(
        .W(MU_W)
    ) u_low1 (
        .i_a(top3_r[0][b]),
        .i_b(top3_r[1][b]),
        .o_y(low_nxt[1][b])
    );
    cpd_maxstar #(
        .W(MU_W)
    ) u_low2 (
        .i_a(mid3_r[0][b]),
        .i_b(mid3_r[1][b]),
        .o_y(low_nxt[2][b])
    );
    cpd_maxstar #(
        .W(MU_W)
    ) u_low3 (
        .i_a(last3_r[0][b]),
        .i_b(last3_r[1][b]),
        .o_y(low_nxt[3][b])
    );
  end

  always_ff @(posedge i_clk) begin
    full_r <= full_nxt;
    low_r  <= low_nxt;
  end

  // ---------------------------------------------------------------------------
  // Partial results per bit, level 5
  // ---------------------------------------------------------------------------
  // Bits above the chunk are fixed in it. Bit 0 takes the 16-value tree of one
  // start state, and a higher bit all 32 candidates for one value only.
  logic [CHUNK_W-1:0] chunk5;
  mu_t                every;
  mu_t                part_nxt[SYM_BITS_MAX][2];
  logic               have_nxt[SYM_BITS_MAX][2];
  mu_t                part_r  [SYM_BITS_MAX][2];
  logic               have_r  [SYM_BITS_MAX][2];

  assign chunk5 = tok_r[4].chunk;

  cpd_maxstar #(
      .W(MU_W)
  ) u_every (
      .i_a(full_r[0]),
      .i_b(full_r[1]),
      .o_y(every)
  );

  always_comb begin
    for (int k = 0; k < SYM_BITS_MAX; k++) begin
      for (int b = 0; b < 2; b++) begin
        part_nxt[k][b] = '0;
        have_nxt[k][b] = 1'b0;
        if (k < base) begin
          if (k == 0) begin
            part_nxt[k][b] = full_r[b^int'(chunk5[base-1])];
            have_nxt[k][b] = 1'b1;
          end else begin
            part_nxt[k][b] = every;
            have_nxt[k][b] = ((chunk5[base-1-k] ^ chunk5[base-k]) == b[0]);
          end
        end else if (k < base + LOW_BITS) begin
          part_nxt[k][b] = low_r[k-base][b];
          have_nxt[k][b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    part_r <= part_nxt;
    have_r <= have_nxt;
  end

  // ---------------------------------------------------------------------------
  // Accumulation over chunks
  // ---------------------------------------------------------------------------
  mu_t  acc_r [SYM_BITS_MAX][2];
  logic held_r[SYM_BITS_MAX][2];
  mu_t  merged[SYM_BITS_MAX][2];

  for (genvar k = 0; k < SYM_BITS_MAX; k++) begin : g_acc_bit
    for (genvar b = 0; b < 2; b++) begin : g_acc_value
      cpd_maxstar #(
          .W(MU_W)
      ) u_acc (
          .i_a(acc_r[k][b]),
          .i_b(part_r[k][b]),
          .o_y(merged[k][b])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SYM_BITS_MAX; k++) begin
      for (int b = 0; b < 2; b++) begin
        if (tok_r[5].first || !held_r[k][b]) begin
          acc_r[k][b]  <= part_r[k][b];
          held_r[k][b] <= have_r[k][b];
        end else if (have_r[k][b]) begin
          acc_r[k][b] <= merged[k][b];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Extrinsic output
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SYM_BITS_MAX; k++) begin
      o_ext[k] <= sat_llr((MU_W + 2)'(acc_r[k][0]) - (MU_W + 2)'($signed(i_out_llr[k])) -
                          (MU_W + 2)'(acc_r[k][1]));
    end
  end

  assign o_valid = tok_r[STAGES-1].valid && tok_r[STAGES-1].last;
  assign o_tail  = tok_r[STAGES-1].tail;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Every bit of a symbol has candidates of both values
  for (genvar k = 0; k < SYM_BITS_MAX; k++) begin : g_check_bit
    a_both_values :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (tok_r[STAGES-2].valid && tok_r[STAGES-2].last && k < base + LOW_BITS) |->
        (held_r[k][0] && held_r[k][1]));
  end
`endif

endmodule
