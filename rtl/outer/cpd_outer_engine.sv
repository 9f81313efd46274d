// =============================================================================
// cpd_outer_engine.sv : outer BCJR window engine
// =============================================================================

module cpd_outer_engine
  import cpd_pkg::*;
  import cpd_outer_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_first_iter,
    input  logic                             i_phase_end,
    input  logic                             i_fwd_load,
    input  logic [           2:0][ SM_W-1:0] i_alpha_init,
    input  logic [           2:0][LLR_W-1:0] i_llr,
    input  logic                             i_fwd_valid,
    input  logic [WIN_ADDR_W-1:0]            i_fwd_addr,
    input  logic                             i_bwd_rd_en,
    input  logic [WIN_ADDR_W-1:0]            i_bwd_rd_addr,
    input  logic                             i_binit_rd_en,
    input  logic [ BF_ADDR_W-1:0]            i_binit_rd_idx,
    input  logic                             i_bwd_valid,
    input  logic                             i_bwd_last,
    input  logic                             i_bwd_store,
    input  logic [ BF_ADDR_W-1:0]            i_bwd_store_idx,
    input  logic                             i_binit_nbr,
    input  logic [           2:0][ SM_W-1:0] i_beta_nbr,
    input  logic                             i_dec_en,
    input  logic [ DEC_IDX_W-1:0]            i_dec_idx,
    input  logic                             i_dec_flush,
    output logic [           2:0][ SM_W-1:0] o_alpha_end,
    output logic [           2:0][ SM_W-1:0] o_beta0,
    output logic [           2:0][LLR_W-1:0] o_ext,
    output logic [DEC_WORD_W-1:0]            o_dec_word
);

  localparam int GAM_W = 8;
  localparam int EXT_W = MU_W + 2;
  localparam int WB_W = 3 * SM_W + 3 * LLR_W;

  typedef logic signed [GAM_W-1:0] gam_t;

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  function automatic mu_t ext_sm(input sm_t x);
    return mu_t'(x);
  endfunction

  function automatic mu_t ext_gam(input gam_t x);
    return mu_t'(x);
  endfunction

  // Branch metrics by (p0, p1); p2 repeats p1 and (1, 1) is zero
  function automatic logic [2:0][GAM_W-1:0] gammas(input logic [2:0][LLR_W-1:0] llr);
    gam_t l0;
    gam_t l1;
    gam_t l2;
    logic [2:0][GAM_W-1:0] g;
    l0   = gam_t'(llr_t'(llr[0]));
    l1   = gam_t'(llr_t'(llr[1]));
    l2   = gam_t'(llr_t'(llr[2]));
    g[0] = l0 + l1 + l2;
    g[1] = l0;
    g[2] = l1 + l2;
    return g;
  endfunction

  // ---------------------------------------------------------------------------
  // Forward inputs
  // ---------------------------------------------------------------------------
  logic [2:0][LLR_W-1:0] llr_r;
  logic [2:0][LLR_W-1:0] fwd_llr_r;
  logic [2:0][GAM_W-1:0] fwd_gam_r;

  always_ff @(posedge i_clk) begin
    llr_r     <= i_llr;
    fwd_llr_r <= llr_r;
    fwd_gam_r <= gammas(llr_r);
  end

  // ---------------------------------------------------------------------------
  // Forward recursion
  // ---------------------------------------------------------------------------
  sm_t  [3:0] alpha_r;
  sm_t  [3:0] alpha_nxt;
  mu_t  [3:0] fwd_x;
  mu_t  [3:0] fwd_a;
  mu_t  [3:0] fwd_b;
  gam_t       g00;
  gam_t       g01;
  gam_t       g10;

  assign g00 = gam_t'(fwd_gam_r[0]);
  assign g01 = gam_t'(fwd_gam_r[1]);
  assign g10 = gam_t'(fwd_gam_r[2]);

  assign fwd_a[0] = ext_sm(alpha_r[0]) + ext_gam(g00);
  assign fwd_b[0] = ext_sm(alpha_r[1]);
  assign fwd_a[1] = ext_sm(alpha_r[2]) + ext_gam(g01);
  assign fwd_b[1] = ext_sm(alpha_r[3]) + ext_gam(g10);
  assign fwd_a[2] = ext_sm(alpha_r[0]);
  assign fwd_b[2] = ext_sm(alpha_r[1]) + ext_gam(g00);
  assign fwd_a[3] = ext_sm(alpha_r[2]) + ext_gam(g10);
  assign fwd_b[3] = ext_sm(alpha_r[3]) + ext_gam(g01);

  for (genvar s = 0; s < 4; s++) begin : g_fwd_max
    cpd_maxstar #(
        .W(MU_W)
    ) u_maxstar (
        .i_a(fwd_a[s]),
        .i_b(fwd_b[s]),
        .o_y(fwd_x[s])
    );
  end

  always_comb begin
    alpha_nxt = alpha_r;
    if (i_fwd_load) begin
      alpha_nxt[0] = '0;
      for (int s = 1; s < 4; s++) begin
        alpha_nxt[s] = sm_t'(i_alpha_init[s-1]);
      end
    end else if (i_fwd_valid) begin
      for (int s = 0; s < 4; s++) begin
        alpha_nxt[s] = sat_sm((MU_W + 1)'(fwd_x[s]) - (MU_W + 1)'(fwd_x[0]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    alpha_r <= alpha_nxt;
  end

  // ---------------------------------------------------------------------------
  // Window buffer of alpha and LLRs
  // ---------------------------------------------------------------------------
  logic [WB_W-1:0] wb_rd_data;

  cpd_ram_1r1w #(
      .DEPTH(2 * WIN_LEN),
      .WIDTH(WB_W)
  ) u_window_buf (
      .i_clk    (i_clk),
      .i_rd_en  (i_bwd_rd_en),
      .i_rd_addr(i_bwd_rd_addr),
      .o_rd_data(wb_rd_data),
      .i_wr_en  (i_fwd_valid),
      .i_wr_addr(i_fwd_addr),
      .i_wr_data({alpha_r[3], alpha_r[2], alpha_r[1], fwd_llr_r})
  );

  // ---------------------------------------------------------------------------
  // Backward inputs
  // ---------------------------------------------------------------------------
  sm_t  [3:0]            bwd_alpha_r;
  logic [2:0][LLR_W-1:0] bwd_llr_r;
  logic [2:0][GAM_W-1:0] bwd_gam_r;
  logic [2:0][LLR_W-1:0] wb_llr;

  assign wb_llr = wb_rd_data[3*LLR_W-1:0];

  always_ff @(posedge i_clk) begin
    bwd_alpha_r <= {wb_rd_data[WB_W-1-:3*SM_W], sm_t'(0)};
    bwd_llr_r   <= wb_llr;
    bwd_gam_r   <= gammas(wb_llr);
  end

  // ---------------------------------------------------------------------------
  // Backward recursion
  // ---------------------------------------------------------------------------
  logic [3*SM_W-1:0] bf_rd_data;
  sm_t  [       3:0] beta_r;
  sm_t  [       3:0] beta_nxt;
  sm_t  [       3:0] beta_new;
  sm_t  [       3:0] beta_init;
  sm_t  [       3:1] beta0_cur_r;
  sm_t  [       3:1] beta0_pub_r;
  mu_t  [       3:0] bwd_x;
  mu_t  [       3:0] bwd_a;
  mu_t  [       3:0] bwd_b;
  gam_t              h00;
  gam_t              h01;
  gam_t              h10;

  assign h00 = gam_t'(bwd_gam_r[0]);
  assign h01 = gam_t'(bwd_gam_r[1]);
  assign h10 = gam_t'(bwd_gam_r[2]);

  assign bwd_a[0] = ext_gam(h00) + ext_sm(beta_r[0]);
  assign bwd_b[0] = ext_sm(beta_r[2]);
  assign bwd_a[1] = ext_sm(beta_r[0]);
  assign bwd_b[1] = ext_gam(h00) + ext_sm(beta_r[2]);
  assign bwd_a[2] = ext_gam(h01) + ext_sm(beta_r[1]);
  assign bwd_b[2] = ext_gam(h10) + ext_sm(beta_r[3]);
  assign bwd_a[3] = ext_gam(h10) + ext_sm(beta_r[1]);
  assign bwd_b[3] = ext_gam(h01) + ext_sm(beta_r[3]);

  for (genvar s = 0; s < 4; s++) begin : g_bwd_max
    cpd_maxstar #(
        .W(MU_W)
    ) u_maxstar (
        .i_a(bwd_a[s]),
        .i_b(bwd_b[s]),
        .o_y(bwd_x[s])
    );
  end

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      beta_new[s] = sat_sm((MU_W + 1)'(bwd_x[s]) - (MU_W + 1)'(bwd_x[0]));
    end
  end

  // Next window start: neighbour or stored boundary, uniform in the first phase
  always_comb begin
    beta_init[0] = '0;
    for (int s = 1; s < 4; s++) begin
      if (i_binit_nbr) begin
        beta_init[s] = sm_t'(i_beta_nbr[s-1]);
      end else if (i_first_iter) begin
        beta_init[s] = '0;
      end else begin
        beta_init[s] = sm_t'(bf_rd_data[(s-1)*SM_W+:SM_W]);
      end
    end
  end

  always_comb begin
    beta_nxt = beta_r;
    if (i_bwd_last) begin
      beta_nxt = beta_init;
    end else if (i_bwd_valid) begin
      beta_nxt = beta_new;
    end
  end

  always_ff @(posedge i_clk) begin
    beta_r <= beta_nxt;
  end

  // ---------------------------------------------------------------------------
  // Window boundary metrics
  // ---------------------------------------------------------------------------
  logic bf_wr_en;

  assign bf_wr_en = i_bwd_store && (i_bwd_store_idx != '0);

  cpd_ram_1r1w #(
      .DEPTH(BF_DEPTH),
      .WIDTH(3 * SM_W)
  ) u_boundary_buf (
      .i_clk    (i_clk),
      .i_rd_en  (i_binit_rd_en),
      .i_rd_addr(i_binit_rd_idx),
      .o_rd_data(bf_rd_data),
      .i_wr_en  (bf_wr_en),
      .i_wr_addr(i_bwd_store_idx),
      .i_wr_data({beta_new[3], beta_new[2], beta_new[1]})
  );

  sm_t [3:1] alpha_end_r;

  always_ff @(posedge i_clk) begin
    if (i_bwd_store && (i_bwd_store_idx == '0)) begin
      beta0_cur_r <= beta_new[3:1];
    end
    if (i_phase_end) begin
      beta0_pub_r <= beta0_cur_r;
      alpha_end_r <= alpha_r[3:1];
    end
  end

  assign o_alpha_end = {alpha_end_r[3], alpha_end_r[2], alpha_end_r[1]};
  assign o_beta0     = {beta0_pub_r[3], beta0_pub_r[2], beta0_pub_r[1]};

  // ---------------------------------------------------------------------------
  // Candidate metrics
  // ---------------------------------------------------------------------------
  mu_t  [7:0]            mu_r;
  logic [2:0][LLR_W-1:0] mu_llr_r;
  mu_t                   g_00;
  mu_t                   g_01;
  mu_t                   g_10;

  assign g_00 = ext_gam(h00);
  assign g_01 = ext_gam(h01);
  assign g_10 = ext_gam(h10);

  always_ff @(posedge i_clk) begin
    mu_r[0]  <= ext_sm(bwd_alpha_r[0]) + g_00 + ext_sm(beta_r[0]);
    mu_r[1]  <= ext_sm(bwd_alpha_r[0]) + ext_sm(beta_r[2]);
    mu_r[2]  <= ext_sm(bwd_alpha_r[1]) + ext_sm(beta_r[0]);
    mu_r[3]  <= ext_sm(bwd_alpha_r[1]) + g_00 + ext_sm(beta_r[2]);
    mu_r[4]  <= ext_sm(bwd_alpha_r[2]) + g_01 + ext_sm(beta_r[1]);
    mu_r[5]  <= ext_sm(bwd_alpha_r[2]) + g_10 + ext_sm(beta_r[3]);
    mu_r[6]  <= ext_sm(bwd_alpha_r[3]) + g_10 + ext_sm(beta_r[1]);
    mu_r[7]  <= ext_sm(bwd_alpha_r[3]) + g_01 + ext_sm(beta_r[3]);
    mu_llr_r <= bwd_llr_r;
  end

  // ---------------------------------------------------------------------------
  // Candidate trees
  // ---------------------------------------------------------------------------
  localparam int PAIRS = 8;
  localparam int PAIR_A[PAIRS] = '{0, 4, 1, 5, 0, 4, 1, 5};
  localparam int PAIR_B[PAIRS] = '{3, 7, 2, 6, 2, 6, 3, 7};

  mu_t  [PAIRS-1:0]            pair_y;
  mu_t  [PAIRS-1:0]            pair_r;
  logic [      2:0][LLR_W-1:0] pair_llr_r;

  for (genvar k = 0; k < PAIRS; k++) begin : g_pair
    cpd_maxstar #(
        .W(MU_W)
    ) u_maxstar (
        .i_a(mu_r[PAIR_A[k]]),
        .i_b(mu_r[PAIR_B[k]]),
        .o_y(pair_y[k])
    );
  end

  always_ff @(posedge i_clk) begin
    pair_r     <= pair_y;
    pair_llr_r <= mu_llr_r;
  end

  // Second level: p0 = 0, p0 = 1, p1 = 0, p1 = 1, u = 0, u = 1
  localparam int TREES = 6;
  localparam int TREE_A[TREES] = '{0, 2, 0, 2, 4, 6};
  localparam int TREE_B[TREES] = '{1, 3, 3, 1, 5, 7};

  mu_t  [TREES-1:0]            tree_y;
  mu_t  [TREES-1:0]            tree_r;
  logic [      2:0][LLR_W-1:0] tree_llr_r;

  for (genvar k = 0; k < TREES; k++) begin : g_tree
    cpd_maxstar #(
        .W(MU_W)
    ) u_maxstar (
        .i_a(pair_r[TREE_A[k]]),
        .i_b(pair_r[TREE_B[k]]),
        .o_y(tree_y[k])
    );
  end

  always_ff @(posedge i_clk) begin
    tree_r     <= tree_y;
    tree_llr_r <= pair_llr_r;
  end

  // ---------------------------------------------------------------------------
  // Extrinsics and decision
  // ---------------------------------------------------------------------------
  logic signed [EXT_W-1:0] diff_p0;
  logic signed [EXT_W-1:0] diff_p1;
  logic signed [EXT_W-1:0] diff_u;
  logic                    dec_r;

  assign diff_p0 = EXT_W'(tree_r[0]) - EXT_W'(tree_r[1]);
  assign diff_p1 = EXT_W'(tree_r[2]) - EXT_W'(tree_r[3]);
  assign diff_u  = EXT_W'(tree_r[4]) - EXT_W'(tree_r[5]);

  always_ff @(posedge i_clk) begin
    o_ext[0] <= sat_llr(diff_p0 - EXT_W'(llr_t'(tree_llr_r[0])));
    o_ext[1] <= sat_llr(diff_p1 - EXT_W'(llr_t'(tree_llr_r[1])));
    o_ext[2] <= sat_llr(diff_p1 - EXT_W'(llr_t'(tree_llr_r[2])));
    dec_r    <= diff_u[EXT_W-1];
  end

  // ---------------------------------------------------------------------------
  // Decision word
  // ---------------------------------------------------------------------------
  logic [DEC_WORD_W-1:0] dec_word_r;
  logic [DEC_WORD_W-1:0] dec_word_nxt;

  always_comb begin
    dec_word_nxt = dec_word_r;
    if (i_dec_en) begin
      dec_word_nxt[i_dec_idx] = dec_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fwd_load) begin
      dec_word_r <= '0;
    end else if (i_dec_flush) begin
      o_dec_word <= dec_word_nxt;
      dec_word_r <= '0;
    end else begin
      dec_word_r <= dec_word_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The engine has no reset, and its controls come from flops that take
  // their reset at the first clock edge, so every check starts one edge later

  // Normalization to state 0
  a_alpha_norm :
  assert property (@(posedge i_clk) 1'b1 ##1 (i_fwd_load || i_fwd_valid) |=> (alpha_r[0] == '0));
  a_beta_norm :
  assert property (@(posedge i_clk) 1'b1 ##1 (i_bwd_last || i_bwd_valid) |=> (beta_r[0] == '0));

  // Extrinsics saturate symmetrically, so -32 never leaves
  for (genvar k = 0; k < 3; k++) begin : g_ext_range
    a_ext_range :
    assert property (@(posedge i_clk) 1'b1 ##1 (llr_t'(o_ext[k]) >= llr_t'(-LLR_MAX)));
  end

  // Candidate sums never wrap
  for (genvar k = 0; k < 8; k++) begin : g_mu_range
    a_mu_range :
    assert property (@(posedge i_clk)
      1'b1 ##1 ((mu_r[k] < mu_t'(3 * SM_MAX)) && (mu_r[k] > mu_t'(3 * SM_MIN))));
  end

  // Boundary buffer addresses
  a_store_range :
  assert property (@(posedge i_clk) 1'b1 ##1 i_bwd_store |-> (int'(i_bwd_store_idx) < BF_DEPTH));
  a_binit_range :
  assert property (@(posedge i_clk)
    1'b1 ##1 i_binit_rd_en |-> (int'(i_binit_rd_idx) < BF_DEPTH));
`endif

endmodule
