// =============================================================================
// cpd_outer_schedule.sv : outer phase control and stage pipeline
// =============================================================================

module cpd_outer_schedule
  import cpd_pkg::*;
  import cpd_outer_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_srst,
    input  logic                   i_start,
    input  rate_e                  i_rate,
    input  logic                   i_first_iter,
    output logic                   o_busy,
    output logic                   o_done,
    output logic                   o_load,
    output logic                   o_phase_end,
    output rate_e                  o_rate,
    output logic                   o_first_iter,
    output logic  [    STEP_W-1:0] o_steps,
    output logic                   o_odd,
    output logic                   o_snap,
    output logic                   o_bwd_load,
    output logic                   o_addr_valid,
    output logic                   o_fwd_valid,
    output logic  [WIN_ADDR_W-1:0] o_fwd_addr,
    output logic                   o_bwd_rd_en,
    output logic  [WIN_ADDR_W-1:0] o_bwd_rd_addr,
    output logic                   o_binit_rd_en,
    output logic  [ BF_ADDR_W-1:0] o_binit_rd_idx,
    output logic                   o_bwd_valid,
    output logic                   o_bwd_last,
    output logic                   o_bwd_store,
    output logic  [ BF_ADDR_W-1:0] o_bwd_store_idx,
    output logic                   o_binit_nbr,
    output logic                   o_ext_valid,
    output logic  [    STEP_W-1:0] o_ext_step,
    output logic  [    SLOT_W-1:0] o_ext_win,
    output logic                   o_dec_flush
);

  localparam int CYC_W = 10;

  // Stage of each step relative to its address cycle
  localparam int ST_FWD = ST_ENGINE + 2;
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

  assign o_busy       = run_r;
  assign o_load       = i_start && !run_r;
  assign o_phase_end  = phase_end;
  assign o_rate       = rate_r;
  assign o_first_iter = first_r;
  assign o_steps      = steps;
  assign o_odd        = cyc_r[0];

  // ---------------------------------------------------------------------------
  // Stage pipeline
  // ---------------------------------------------------------------------------
  // Window slot n and sub-slot j of the address cycle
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

  // Address generator controls
  assign o_addr_valid = ctl.fwd_valid;
  assign o_snap       = (sub == 5'd31);
  assign o_bwd_load   = run_r && (cyc_r >= CYC_W'(WIN_LEN)) && (sub == 5'(ST_EXT - 1));

  // ---------------------------------------------------------------------------
  // Engine controls
  // ---------------------------------------------------------------------------
  // Each stage uses only some fields of the control word
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t              c_fwd;
  ctl_t              c_brd;
  ctl_t              c_bwd;
  ctl_t              c_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOT_W-1:0] ext_win;

  assign c_fwd = ctl_d[ST_FWD];
  assign c_brd = ctl_d[ST_BRD];
  assign c_bwd = ctl_d[ST_BWD];
  assign c_ext = ctl_d[ST_EXT];

  assign ext_win = c_ext.slot - SLOT_W'(1);

  assign o_fwd_valid = c_fwd.fwd_valid;
  assign o_fwd_addr = c_fwd.fwd_step[WIN_ADDR_W-1:0];
  assign o_bwd_rd_en = c_brd.bwd_valid;
  assign o_bwd_rd_addr = c_brd.bwd_step[WIN_ADDR_W-1:0];
  assign o_binit_rd_en = c_brd.sub_last && (c_brd.slot + SLOT_W'(1) < windows);
  assign o_binit_rd_idx = BF_ADDR_W'(c_brd.slot + SLOT_W'(1));
  assign o_bwd_valid = c_bwd.bwd_valid;
  assign o_bwd_last = c_bwd.sub_last && (c_bwd.slot < windows);
  assign o_bwd_store = c_bwd.sub_last && (c_bwd.slot != '0) && (c_bwd.slot <= windows);
  assign o_bwd_store_idx = BF_ADDR_W'(c_bwd.slot - SLOT_W'(1));
  assign o_binit_nbr = (c_bwd.slot + SLOT_W'(1) == windows);
  assign o_ext_valid = c_ext.bwd_valid;
  assign o_ext_step = c_ext.bwd_step;
  assign o_ext_win = ext_win;
  assign o_dec_flush     = c_ext.sub_last && (c_ext.slot != '0) && (c_ext.slot <= windows)
                         && (ext_win[0] || (c_ext.slot == windows));

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) i_start |-> !run_r);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) o_done |=> !o_done);
`endif

endmodule
