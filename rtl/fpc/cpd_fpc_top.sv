// =============================================================================
// cpd_fpc_top.sv : fine-pointing controller top level
// =============================================================================

module cpd_fpc_top
  import cpd_fpc_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // quadrant detector samples
    input  logic                    i_qd_valid,
    input  logic [    SAMPLE_W-1:0] i_qd_a,
    input  logic [    SAMPLE_W-1:0] i_qd_b,
    input  logic [    SAMPLE_W-1:0] i_qd_c,
    input  logic [    SAMPLE_W-1:0] i_qd_d,
    // mirror drive
    output logic                    o_fsm_valid,
    output logic [     DRIVE_W-1:0] o_fsm_x,
    output logic [     DRIVE_W-1:0] o_fsm_y,
    // offload
    output logic                    o_off_valid,
    output logic [     DRIVE_W-1:0] o_off_x,
    output logic [     DRIVE_W-1:0] o_off_y,
    // telemetry
    output logic                    o_tlm_tvalid,
    input  logic                    i_tlm_tready,
    output logic [  TLM_DATA_W-1:0] o_tlm_tdata,
    output logic                    o_tlm_tlast,
    // AXI4-Lite
    input  logic                    i_axil_awvalid,
    output logic                    o_axil_awready,
    input  logic [  FPC_ADDR_W-1:0] i_axil_awaddr,
    input  logic [             2:0] i_axil_awprot,
    input  logic                    i_axil_wvalid,
    output logic                    o_axil_wready,
    input  logic [  FPC_DATA_W-1:0] i_axil_wdata,
    input  logic [FPC_DATA_W/8-1:0] i_axil_wstrb,
    output logic                    o_axil_bvalid,
    input  logic                    i_axil_bready,
    output logic [             1:0] o_axil_bresp,
    input  logic                    i_axil_arvalid,
    output logic                    o_axil_arready,
    input  logic [  FPC_ADDR_W-1:0] i_axil_araddr,
    input  logic [             2:0] i_axil_arprot,
    output logic                    o_axil_rvalid,
    input  logic                    i_axil_rready,
    output logic [  FPC_DATA_W-1:0] o_axil_rdata,
    output logic [             1:0] o_axil_rresp,
    // interrupt
    output logic                    o_irq
);

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  logic                    wr_en;
  logic [  FPC_ADDR_W-1:0] wr_addr;
  logic [  FPC_DATA_W-1:0] wr_data;
  logic [FPC_DATA_W/8-1:0] wr_strb;
  logic                    wr_err;
  logic                    rd_en;
  logic [  FPC_ADDR_W-1:0] rd_addr;
  logic [  FPC_DATA_W-1:0] rd_data;
  logic                    rd_err;

  fpc_cfg_t                cfg;
  logic                    pend_valid;
  logic [       SPU_W-1:0] pend_spu;
  logic [   TICK_TO_W-1:0] pend_tick_to;
  logic                    take_set;
  logic                    req_valid;
  fpc_mode_e               req_mode;
  logic                    req_taken;
  logic [NUM_AXES-1:0][DRIVE_W-1:0] open_drive;
  logic                    srst_hold;
  logic                    srst_clear;

  logic                    tick_valid;
  fpc_tick_t               tick;
  logic                    overrun;
  logic                    busy;
  logic                    cent_valid;
  fpc_cent_t               cent;
  logic                    plan_valid;
  fpc_plan_t               plan;
  fpc_mode_e               mode;
  logic                    hold_los;
  logic                    acq;
  logic                    los;
  logic                    scan_fail;
  logic                    drive_valid;
  fpc_drive_t              drive;
  logic                    tlm_drop;
  fpc_event_t              events;

  // ---------------------------------------------------------------------------
  // Host port
  // ---------------------------------------------------------------------------
  cpd_ctl_axil u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_wr_en       (wr_en),
      .o_wr_addr     (wr_addr),
      .o_wr_data     (wr_data),
      .o_wr_strb     (wr_strb),
      .i_wr_err      (wr_err),
      .o_rd_en       (rd_en),
      .o_rd_addr     (rd_addr),
      .i_rd_data     (rd_data),
      .i_rd_err      (rd_err)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  assign events = '{
          tick: tick_valid,
          dark: cent_valid && cent.dark,
          timeout: tick_valid && tick.timeout,
          overrun: overrun,
          tlm_drop: tlm_drop,
          limit: drive_valid && (|{drive.over_hi, drive.under_lo}),
          acq: acq,
          los: los,
          scan_fail: scan_fail
      };

  cpd_fpc_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (wr_en),
      .i_wr_addr     (wr_addr),
      .i_wr_data     (wr_data),
      .i_wr_strb     (wr_strb),
      .o_wr_err      (wr_err),
      .i_rd_en       (rd_en),
      .i_rd_addr     (rd_addr),
      .o_rd_data     (rd_data),
      .o_rd_err      (rd_err),
      .o_cfg         (cfg),
      .o_pend_valid  (pend_valid),
      .o_pend_spu    (pend_spu),
      .o_pend_tick_to(pend_tick_to),
      .i_take_set    (take_set),
      .o_req_valid   (req_valid),
      .o_req_mode    (req_mode),
      .i_req_taken   (req_taken),
      .o_open        (open_drive),
      .i_mode        (mode),
      .i_hold_los    (hold_los),
      .o_srst_hold   (srst_hold),
      .o_srst_clear  (srst_clear),
      .i_busy        (busy),
      .i_events      (events),
      .i_cent        (cent),
      .i_drive_valid (drive_valid),
      .i_drive       (drive),
      .o_irq         (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Front
  // ---------------------------------------------------------------------------
  cpd_fpc_front u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_qd_valid    (i_qd_valid),
      .i_qd_a        (i_qd_a),
      .i_qd_b        (i_qd_b),
      .i_qd_c        (i_qd_c),
      .i_qd_d        (i_qd_d),
      .i_cfg         (cfg),
      .i_pend_valid  (pend_valid),
      .i_pend_spu    (pend_spu),
      .i_pend_tick_to(pend_tick_to),
      .i_busy        (busy),
      .i_srst_hold   (srst_hold),
      .i_srst_clear  (srst_clear),
      .o_tick_valid  (tick_valid),
      .o_tick        (tick),
      .o_overrun     (overrun)
  );

  // ---------------------------------------------------------------------------
  // Centroid
  // ---------------------------------------------------------------------------
  cpd_fpc_cent u_cent (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (cfg),
      .i_tick_valid(tick_valid),
      .i_tick      (tick),
      .o_valid     (cent_valid),
      .o_cent      (cent)
  );

  // ---------------------------------------------------------------------------
  // Mode and engine steps
  // ---------------------------------------------------------------------------
  cpd_fpc_mode u_mode (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (cfg),
      .i_tick_valid(tick_valid),
      .i_tick      (tick),
      .i_cent      (cent),
      .i_req_valid (req_valid),
      .i_req_mode  (req_mode),
      .o_req_taken (req_taken),
      .i_open      (open_drive),
      .i_srst_clear(srst_clear),
      .o_busy      (busy),
      .o_take_set  (take_set),
      .o_plan_valid(plan_valid),
      .o_plan      (plan),
      .o_mode      (mode),
      .o_hold_los  (hold_los),
      .o_acq       (acq),
      .o_los       (los),
      .o_scan_fail (scan_fail)
  );

  // ---------------------------------------------------------------------------
  // Control law and drive stage
  // ---------------------------------------------------------------------------
  cpd_fpc_law u_law (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_plan_valid (plan_valid),
      .i_plan       (plan),
      .i_cent       (cent),
      .i_srst_clear (srst_clear),
      .o_drive_valid(drive_valid),
      .o_drive      (drive)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  cpd_fpc_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_drive_valid(drive_valid),
      .i_drive      (drive),
      .i_cent       (cent),
      .i_plan       (plan),
      .i_srst_clear (srst_clear),
      .o_fsm_valid  (o_fsm_valid),
      .o_fsm_x      (o_fsm_x),
      .o_fsm_y      (o_fsm_y),
      .o_off_valid  (o_off_valid),
      .o_off_x      (o_off_x),
      .o_off_y      (o_off_y),
      .o_tlm_tvalid (o_tlm_tvalid),
      .i_tlm_tready (i_tlm_tready),
      .o_tlm_tdata  (o_tlm_tdata),
      .o_tlm_tlast  (o_tlm_tlast),
      .o_tlm_drop   (tlm_drop)
  );

endmodule
