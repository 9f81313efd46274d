// =============================================================================
// cpd_fpc_axil_formal.sv : controller host port response harness
// =============================================================================

module cpd_fpc_axil_formal
  import cpd_fpc_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    // AXI4-Lite master
    input logic                          i_axil_awvalid,
    input logic       [  FPC_ADDR_W-1:0] i_axil_awaddr,
    input logic       [             2:0] i_axil_awprot,
    input logic                          i_axil_wvalid,
    input logic       [  FPC_DATA_W-1:0] i_axil_wdata,
    input logic       [FPC_DATA_W/8-1:0] i_axil_wstrb,
    input logic                          i_axil_bready,
    input logic                          i_axil_arvalid,
    input logic       [  FPC_ADDR_W-1:0] i_axil_araddr,
    input logic       [             2:0] i_axil_arprot,
    input logic                          i_axil_rready,
    // rest of the controller
    input logic                          i_take_set,
    input logic                          i_req_taken,
    input fpc_mode_e                     i_mode,
    input logic                          i_hold_los,
    input logic                          i_busy,
    input fpc_event_t                    i_events,
    input fpc_cent_t                     i_cent,
    input logic                          i_drive_valid,
    input fpc_drive_t                    i_drive
);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                    awready;
  logic                    wready;
  logic                    bvalid;
  logic [             1:0] bresp;
  logic                    arready;
  logic                    rvalid;
  logic [  FPC_DATA_W-1:0] rdata;
  logic [             1:0] rresp;

  logic                    wr_en;
  logic [  FPC_ADDR_W-1:0] wr_addr;
  logic [  FPC_DATA_W-1:0] wr_data;
  logic [FPC_DATA_W/8-1:0] wr_strb;
  logic                    wr_err;
  logic                    rd_en;
  logic [  FPC_ADDR_W-1:0] rd_addr;
  logic [  FPC_DATA_W-1:0] rd_data;
  logic                    rd_err;

  cpd_ctl_axil u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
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
      .o_cfg         (),
      .o_pend_valid  (),
      .o_pend_spu    (),
      .o_pend_tick_to(),
      .i_take_set    (i_take_set),
      .o_req_valid   (),
      .o_req_mode    (),
      .i_req_taken   (i_req_taken),
      .o_open        (),
      .i_mode        (i_mode),
      .i_hold_los    (i_hold_los),
      .o_srst_hold   (),
      .o_srst_clear  (),
      .i_busy        (i_busy),
      .i_events      (i_events),
      .i_cent        (i_cent),
      .i_drive_valid (i_drive_valid),
      .i_drive       (i_drive),
      .o_irq         ()
  );

  // ---------------------------------------------------------------------------
  // Master
  // ---------------------------------------------------------------------------
  // The master keeps each valid and its payload until the handshake, drives
  // no valid in reset and takes responses at will. The rest of the
  // controller is free.
  logic                    init_r;
  logic                    aw_wait_r;
  logic                    w_wait_r;
  logic                    ar_wait_r;
  logic [  FPC_ADDR_W-1:0] awaddr_r;
  logic [  FPC_DATA_W-1:0] wdata_r;
  logic [FPC_DATA_W/8-1:0] wstrb_r;
  logic [  FPC_ADDR_W-1:0] araddr_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r    <= 1'b0;
    aw_wait_r <= i_rst_n && i_axil_awvalid && !awready;
    w_wait_r  <= i_rst_n && i_axil_wvalid && !wready;
    ar_wait_r <= i_rst_n && i_axil_arvalid && !arready;
    awaddr_r  <= i_axil_awaddr;
    wdata_r   <= i_axil_wdata;
    wstrb_r   <= i_axil_wstrb;
    araddr_r  <= i_axil_araddr;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!i_rst_n) assume (!(i_axil_awvalid || i_axil_wvalid || i_axil_arvalid));
    if (aw_wait_r && i_rst_n) assume (i_axil_awvalid && (i_axil_awaddr == awaddr_r));
    if (w_wait_r && i_rst_n)
      assume (i_axil_wvalid && (i_axil_wdata == wdata_r) && (i_axil_wstrb == wstrb_r));
    if (ar_wait_r && i_rst_n) assume (i_axil_arvalid && (i_axil_araddr == araddr_r));
  end

  // ---------------------------------------------------------------------------
  // Requests and responses
  // ---------------------------------------------------------------------------
  // Addresses and data taken and not yet written to the registers, and
  // register accesses not yet answered
  logic                  aw_hs;
  logic                  w_hs;
  logic                  ar_hs;
  logic                  b_hs;
  logic                  r_hs;
  logic [           1:0] aw_taken_r;
  logic [           1:0] w_taken_r;
  logic [           1:0] writes_open_r;
  logic [           1:0] reads_open_r;
  logic                  b_stall_r;
  logic                  r_stall_r;
  logic [           1:0] bresp_r;
  logic [           1:0] rresp_r;
  logic [FPC_DATA_W-1:0] rdata_r;

  assign aw_hs = i_axil_awvalid && awready;
  assign w_hs  = i_axil_wvalid && wready;
  assign ar_hs = i_axil_arvalid && arready;
  assign b_hs  = bvalid && i_axil_bready;
  assign r_hs  = rvalid && i_axil_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_taken_r    <= '0;
      w_taken_r     <= '0;
      writes_open_r <= '0;
      reads_open_r  <= '0;
      b_stall_r     <= 1'b0;
      r_stall_r     <= 1'b0;
    end else begin
      aw_taken_r    <= aw_taken_r + 2'(aw_hs) - 2'(wr_en);
      w_taken_r     <= w_taken_r + 2'(w_hs) - 2'(wr_en);
      writes_open_r <= writes_open_r + 2'(wr_en) - 2'(b_hs);
      reads_open_r  <= reads_open_r + 2'(ar_hs) - 2'(r_hs);
      b_stall_r     <= bvalid && !i_axil_bready;
      r_stall_r     <= rvalid && !i_axil_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    bresp_r <= bresp;
    rresp_r <= rresp;
    rdata_r <= rdata;
  end

  // Every read is sent to the registers in the cycle it is taken and
  // answered in the next cycle, once. A read waits only while the master
  // holds back the previous response.
  a_read_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en == ar_hs);
  a_read_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (reads_open_r <= 2'd1) && (rvalid == (reads_open_r == 2'd1)));
  a_read_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arready || rvalid);

  // Every write is sent to the registers once in the cycle its address and
  // data are both taken, and answered in the next cycle. Either half waits
  // only for the other half or while the master holds back a response.
  a_write_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_en == (((aw_taken_r != '0) || aw_hs) && ((w_taken_r != '0) || w_hs)));
  a_write_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (aw_taken_r <= 2'd1) && (w_taken_r <= 2'd1) && !((aw_taken_r != '0) && (w_taken_r != '0)));
  a_write_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (writes_open_r <= 2'd1) && (bvalid == (writes_open_r == 2'd1)));
  a_aw_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awready || bvalid || (aw_taken_r != '0));
  a_w_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wready || bvalid || (w_taken_r != '0));

  // Responses held unchanged under backpressure
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_stall_r || (bvalid && (bresp == bresp_r)));
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !r_stall_r || (rvalid && (rresp == rresp_r) && (rdata == rdata_r)));

  // Nothing taken or answered in reset
  a_quiet_in_reset :
  assert property (@(posedge i_clk) i_rst_n || !(awready || wready || arready || bvalid || rvalid));

  // Helper invariants on the slave's own state
  a_aw_held_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_axil.aw_held_r == (aw_taken_r != '0));
  a_w_held_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_axil.w_held_r == (w_taken_r != '0));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_read_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_stall_r && rvalid && i_axil_arvalid);
  c_write_split :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr_en && w_hs && (aw_taken_r != '0));
  c_write_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    b_stall_r && (bresp == FRESP_SLVERR) && i_axil_awvalid && i_axil_wvalid);

endmodule
