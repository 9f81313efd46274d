// =============================================================================
// cpd_pnr_outer.sv : one outer engine with its phase control, for layout
// =============================================================================

// The phase control and stage pipeline follow cpd_outer. Read data, the
// neighbour metrics and the decision outputs are ports, because the address
// generators and the LLR routing serve all sixteen engines.
module cpd_pnr_outer
  import cpd_pkg::*;
#(
    localparam int WIN_ADDR_W = $clog2(2 * WIN_LEN),
    localparam int DEC_WORD_W = 2 * WIN_LEN,
    localparam int DEC_IDX_W  = $clog2(DEC_WORD_W)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_srst,
    input  logic                             i_start,
    input  rate_e                            i_rate,
    input  logic                             i_first_iter,
    output logic                             o_busy,
    output logic                             o_done,
    input  logic [           2:0][LLR_W-1:0] i_llr,
    input  logic [           2:0][ SM_W-1:0] i_alpha_prev,
    input  logic [           2:0][ SM_W-1:0] i_beta_next,
    output logic [           2:0][ SM_W-1:0] o_alpha_end,
    output logic [           2:0][ SM_W-1:0] o_beta0,
    output logic [           2:0][LLR_W-1:0] o_ext,
    output logic                             o_dec_wr_en,
    output logic [DEC_WORD_W-1:0]            o_dec_word
);

  localparam int STEP_W = 10;
  localparam int SLOT_W = 5;
  localparam int CYC_W = 10;
  localparam int BF_ADDR_W = 5;

  localparam int ST_ROUTE = 1 + LLR_RD_LAT;
  localparam int ST_FWD = ST_ROUTE + 2;
  localparam int ST_BRD = ST_FWD;
  localparam int ST_BWD = ST_BRD + 2;
  localparam int ST_EXT = ST_BWD + 4;
  localparam int ST_LAST = ST_EXT + 1;

  // ---------------------------------------------------------------------------
  // Phase control
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              fwd_valid;
    logic [STEP_W-1:0] fwd_step;
    logic              bwd_valid;
    logic [STEP_W-1:0] bwd_step;
    logic              sub_last;
    logic [SLOT_W-1:0] slot;
  } ctl_t;

  logic               run_r;
  logic  [ CYC_W-1:0] cyc_r;
  rate_e              rate_r;
  logic               first_r;
  logic  [STEP_W-1:0] steps;
  logic  [SLOT_W-1:0] windows;
  logic  [ CYC_W-1:0] cyc_end;
  logic               phase_end;

  always_comb begin
    unique case (rate_r)
      RATE_1_2: begin
        steps   = STEP_W'(525);
        windows = SLOT_W'(17);
      end
      RATE_2_3: begin
        steps   = STEP_W'(700);
        windows = SLOT_W'(22);
      end
      default: begin
        steps   = STEP_W'(350);
        windows = SLOT_W'(11);
      end
    endcase
  end

  assign cyc_end   = CYC_W'({windows + SLOT_W'(1), 5'd0}) + CYC_W'(ST_LAST - 1);
  assign phase_end = run_r && (cyc_r == cyc_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      run_r   <= 1'b0;
      cyc_r   <= '0;
      rate_r  <= RATE_1_3;
      first_r <= 1'b0;
    end else if (i_start && !run_r) begin
      run_r   <= 1'b1;
      cyc_r   <= '0;
      rate_r  <= i_rate;
      first_r <= i_first_iter;
    end else if (run_r) begin
      cyc_r <= cyc_r + CYC_W'(1);
      if (phase_end) begin
        run_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_done <= 1'b0;
    end else begin
      o_done <= phase_end;
    end
  end

  assign o_busy = run_r;

  // ---------------------------------------------------------------------------
  // Stage pipeline
  // ---------------------------------------------------------------------------
  ctl_t              ctl;
  logic [SLOT_W-1:0] slot;
  logic [       4:0] sub;
  logic [STEP_W-1:0] bwd_step;

  assign slot     = SLOT_W'(cyc_r >> 5);
  assign sub      = cyc_r[4:0];
  assign bwd_step = {slot - SLOT_W'(1), ~sub};

  always_comb begin
    ctl.fwd_valid = run_r && (slot < windows) && (STEP_W'(cyc_r) < steps);
    ctl.fwd_step  = STEP_W'(cyc_r);
    ctl.bwd_valid = run_r && (slot != '0) && (slot <= windows) && (bwd_step < steps);
    ctl.bwd_step  = bwd_step;
    ctl.sub_last  = run_r && (sub == 5'd31);
    ctl.slot      = slot;
  end

  ctl_t ctl_d[ST_LAST+1];

  assign ctl_d[0] = ctl;

  for (genvar k = 1; k <= ST_LAST; k++) begin : g_ctl_pipe
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_srst) begin
        ctl_d[k] <= '0;
      end else begin
        ctl_d[k] <= ctl_d[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engine controls
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t              c_fwd;
  ctl_t              c_brd;
  ctl_t              c_bwd;
  ctl_t              c_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              binit_rd_en;
  logic              bwd_last;
  logic              bwd_store;
  logic              binit_nbr;
  logic              dec_flush;
  logic [SLOT_W-1:0] ext_win;
  logic [       2:0][SM_W-1:0] alpha_init;
  logic [       2:0][SM_W-1:0] beta_nbr;

  assign c_fwd = ctl_d[ST_FWD];
  assign c_brd = ctl_d[ST_BRD];
  assign c_bwd = ctl_d[ST_BWD];
  assign c_ext = ctl_d[ST_EXT];

  assign binit_rd_en = c_brd.sub_last && (c_brd.slot + SLOT_W'(1) < windows);
  assign bwd_last = c_bwd.sub_last && (c_bwd.slot < windows);
  assign bwd_store = c_bwd.sub_last && (c_bwd.slot != '0) && (c_bwd.slot <= windows);
  assign binit_nbr = (c_bwd.slot + SLOT_W'(1) == windows);
  assign ext_win = c_ext.slot - SLOT_W'(1);
  assign dec_flush   = c_ext.sub_last && (c_ext.slot != '0) && (c_ext.slot <= windows)
                     && (ext_win[0] || (c_ext.slot == windows));

  assign alpha_init = i_first_iter ? '0 : i_alpha_prev;
  assign beta_nbr   = first_r ? '0 : i_beta_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_dec_wr_en <= 1'b0;
    end else begin
      o_dec_wr_en <= dec_flush;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  cpd_outer_engine u_engine (
      .i_clk          (i_clk),
      .i_first_iter   (first_r),
      .i_phase_end    (phase_end),
      .i_fwd_load     (i_start && !run_r),
      .i_alpha_init   (alpha_init),
      .i_llr          (i_llr),
      .i_fwd_valid    (c_fwd.fwd_valid),
      .i_fwd_addr     (c_fwd.fwd_step[WIN_ADDR_W-1:0]),
      .i_bwd_rd_en    (c_brd.bwd_valid),
      .i_bwd_rd_addr  (c_brd.bwd_step[WIN_ADDR_W-1:0]),
      .i_binit_rd_en  (binit_rd_en),
      .i_binit_rd_idx (BF_ADDR_W'(c_brd.slot + SLOT_W'(1))),
      .i_bwd_valid    (c_bwd.bwd_valid),
      .i_bwd_last     (bwd_last),
      .i_bwd_store    (bwd_store),
      .i_bwd_store_idx(BF_ADDR_W'(c_bwd.slot - SLOT_W'(1))),
      .i_binit_nbr    (binit_nbr),
      .i_beta_nbr     (beta_nbr),
      .i_dec_en       (c_ext.bwd_valid),
      .i_dec_idx      (c_ext.bwd_step[DEC_IDX_W-1:0]),
      .i_dec_flush    (dec_flush),
      .o_alpha_end    (o_alpha_end),
      .o_beta0        (o_beta0),
      .o_ext          (o_ext),
      .o_dec_word     (o_dec_word)
  );

endmodule
