// =============================================================================
// cpd_pnr_outer.sv : one outer engine with its phase control, for layout
// =============================================================================

// Read data, the neighbour metrics and the decision outputs are ports,
// because the address generators and the LLR routing serve all sixteen
// engines.
module cpd_pnr_outer
  import cpd_pkg::*;
  import cpd_outer_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_srst_nxt,
    input  logic                              i_start,
    input  rate_e                             i_rate,
    input  logic                              i_first_iter,
    output logic                              o_busy,
    output logic                              o_done,
    input  logic  [           2:0][LLR_W-1:0] i_llr,
    input  logic  [           2:0][ SM_W-1:0] i_alpha_prev,
    input  logic  [           2:0][ SM_W-1:0] i_beta_next,
    output logic  [           2:0][ SM_W-1:0] o_alpha_end,
    output logic  [           2:0][ SM_W-1:0] o_beta0,
    output logic  [           2:0][LLR_W-1:0] o_ext,
    output logic                              o_dec_wr_en,
    output logic  [DEC_WORD_W-1:0]            o_dec_word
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
  // Phase control and stage pipeline
  // ---------------------------------------------------------------------------
  // The address generators and the decision word address have no use here
  /* verilator lint_off UNUSEDSIGNAL */
  rate_e                  rate;
  logic  [    STEP_W-1:0] steps;
  logic                   odd;
  logic                   snap;
  logic                   bwd_load;
  logic                   addr_valid;
  logic  [    STEP_W-1:0] ext_step;
  logic  [    SLOT_W-1:0] ext_win;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   load;
  logic                   phase_end;
  logic                   first;
  logic                   fwd_valid;
  logic  [WIN_ADDR_W-1:0] fwd_addr;
  logic                   bwd_rd_en;
  logic  [WIN_ADDR_W-1:0] bwd_rd_addr;
  logic                   binit_rd_en;
  logic  [ BF_ADDR_W-1:0] binit_rd_idx;
  logic                   bwd_valid;
  logic                   bwd_last;
  logic                   bwd_store;
  logic  [ BF_ADDR_W-1:0] bwd_store_idx;
  logic                   binit_nbr;
  logic                   ext_valid;
  logic                   dec_flush;

  cpd_outer_schedule u_schedule (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_srst         (srst_r),
      .i_start        (i_start),
      .i_rate         (i_rate),
      .i_first_iter   (i_first_iter),
      .o_busy         (o_busy),
      .o_done         (o_done),
      .o_load         (load),
      .o_phase_end    (phase_end),
      .o_rate         (rate),
      .o_first_iter   (first),
      .o_steps        (steps),
      .o_odd          (odd),
      .o_snap         (snap),
      .o_bwd_load     (bwd_load),
      .o_addr_valid   (addr_valid),
      .o_fwd_valid    (fwd_valid),
      .o_fwd_addr     (fwd_addr),
      .o_bwd_rd_en    (bwd_rd_en),
      .o_bwd_rd_addr  (bwd_rd_addr),
      .o_binit_rd_en  (binit_rd_en),
      .o_binit_rd_idx (binit_rd_idx),
      .o_bwd_valid    (bwd_valid),
      .o_bwd_last     (bwd_last),
      .o_bwd_store    (bwd_store),
      .o_bwd_store_idx(bwd_store_idx),
      .o_binit_nbr    (binit_nbr),
      .o_ext_valid    (ext_valid),
      .o_ext_step     (ext_step),
      .o_ext_win      (ext_win),
      .o_dec_flush    (dec_flush)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      o_dec_wr_en <= 1'b0;
    end else begin
      o_dec_wr_en <= dec_flush;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  logic [2:0][SM_W-1:0] alpha_init;
  logic [2:0][SM_W-1:0] beta_nbr;

  assign alpha_init = i_first_iter ? '0 : i_alpha_prev;
  assign beta_nbr   = first ? '0 : i_beta_next;

  cpd_outer_engine u_engine (
      .i_clk          (i_clk),
      .i_first_iter   (first),
      .i_phase_end    (phase_end),
      .i_fwd_load     (load),
      .i_alpha_init   (alpha_init),
      .i_llr          (i_llr),
      .i_fwd_valid    (fwd_valid),
      .i_fwd_addr     (fwd_addr),
      .i_bwd_rd_en    (bwd_rd_en),
      .i_bwd_rd_addr  (bwd_rd_addr),
      .i_binit_rd_en  (binit_rd_en),
      .i_binit_rd_idx (binit_rd_idx),
      .i_bwd_valid    (bwd_valid),
      .i_bwd_last     (bwd_last),
      .i_bwd_store    (bwd_store),
      .i_bwd_store_idx(bwd_store_idx),
      .i_binit_nbr    (binit_nbr),
      .i_beta_nbr     (beta_nbr),
      .i_dec_en       (ext_valid),
      .i_dec_idx      (ext_step[DEC_IDX_W-1:0]),
      .i_dec_flush    (dec_flush),
      .o_alpha_end    (o_alpha_end),
      .o_beta0        (o_beta0),
      .o_ext          (o_ext),
      .o_dec_word     (o_dec_word)
  );

endmodule
