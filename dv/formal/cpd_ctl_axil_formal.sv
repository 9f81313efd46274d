// =============================================================================
// cpd_ctl_axil_formal.sv : AXI4-Lite response bound harness
// =============================================================================

module cpd_ctl_axil_formal
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_axil_awvalid,
    input logic [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic [              2:0] i_axil_awprot,
    input logic                     i_axil_wvalid,
    input logic [  AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    input logic                     i_axil_arvalid,
    input logic [  AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic [              2:0] i_axil_arprot,
    input logic                     i_wr_err,
    input logic [  AXIL_DATA_W-1:0] i_rd_data,
    input logic                     i_rd_err
);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic awready;
  logic wready;
  logic bvalid;
  logic arready;
  logic rvalid;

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
      .i_axil_bready (1'b1),
      .o_axil_bresp  (),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (1'b1),
      .o_axil_rdata  (),
      .o_axil_rresp  (),
      .o_wr_en       (),
      .o_wr_addr     (),
      .o_wr_data     (),
      .o_wr_strb     (),
      .i_wr_err      (i_wr_err),
      .o_rd_en       (),
      .o_rd_addr     (),
      .i_rd_data     (i_rd_data),
      .i_rd_err      (i_rd_err)
  );

  // ---------------------------------------------------------------------------
  // Master
  // ---------------------------------------------------------------------------
  // The master takes every response at once and holds each valid until its
  // handshake.
  logic init_r;
  logic aw_wait_r;
  logic w_wait_r;
  logic ar_wait_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r    <= 1'b0;
    aw_wait_r <= i_rst_n && i_axil_awvalid && !awready;
    w_wait_r  <= i_rst_n && i_axil_wvalid && !wready;
    ar_wait_r <= i_rst_n && i_axil_arvalid && !arready;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (aw_wait_r && i_rst_n) assume (i_axil_awvalid);
    if (w_wait_r && i_rst_n) assume (i_axil_wvalid);
    if (ar_wait_r && i_rst_n) assume (i_axil_arvalid);
  end

  // ---------------------------------------------------------------------------
  // Response bound
  // ---------------------------------------------------------------------------
  // Cycles from a read address, or from the later of write address and data,
  // to the response
  logic [2:0] read_age_r;
  logic [2:0] write_age_r;
  logic       read_open_r;
  logic       aw_open_r;
  logic       w_open_r;
  logic       read_open;
  logic       write_open;

  assign read_open  = read_open_r || i_axil_arvalid;
  assign write_open = (aw_open_r || i_axil_awvalid) && (w_open_r || i_axil_wvalid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_age_r  <= '0;
      write_age_r <= '0;
      read_open_r <= 1'b0;
      aw_open_r   <= 1'b0;
      w_open_r    <= 1'b0;
    end else begin
      // A request presented in the cycle of the previous response opens the next
      read_open_r <= rvalid ? i_axil_arvalid : read_open;
      aw_open_r   <= bvalid ? i_axil_awvalid : (aw_open_r || i_axil_awvalid);
      w_open_r    <= bvalid ? i_axil_wvalid : (w_open_r || i_axil_wvalid);
      if (rvalid) read_age_r <= 3'(i_axil_arvalid);
      else if (read_open && (read_age_r != 3'd7)) read_age_r <= read_age_r + 1'b1;
      if (bvalid) write_age_r <= 3'(i_axil_awvalid && i_axil_wvalid);
      else if (write_open && (write_age_r != 3'd7)) write_age_r <= write_age_r + 1'b1;
    end
  end

  a_read_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (read_age_r < 3'd3) || rvalid);
  a_write_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (write_age_r < 3'd3) || bvalid);

  // Helper invariants: an open request is still presented or has been taken
  a_read_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !read_open_r || ar_wait_r || rvalid || i_axil_arvalid);
  a_aw_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !aw_open_r || aw_wait_r || u_axil.aw_held_r || bvalid);
  a_w_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !w_open_r || w_wait_r || u_axil.w_held_r || bvalid);

endmodule
