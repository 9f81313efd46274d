// =============================================================================
// cpd_ctl_axil.sv : AXI4-Lite slave to register bus
// =============================================================================

module cpd_ctl_axil
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // AXI4-Lite
    input  logic                     i_axil_awvalid,
    output logic                     o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [              2:0] i_axil_awprot,
    input  logic                     i_axil_wvalid,
    output logic                     o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                     o_axil_bvalid,
    input  logic                     i_axil_bready,
    output logic [              1:0] o_axil_bresp,
    input  logic                     i_axil_arvalid,
    output logic                     o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [              2:0] i_axil_arprot,
    output logic                     o_axil_rvalid,
    input  logic                     i_axil_rready,
    output logic [  AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [              1:0] o_axil_rresp,
    // Register bus
    output logic                     o_wr_en,
    output logic [  AXIL_ADDR_W-1:0] o_wr_addr,
    output logic [  AXIL_DATA_W-1:0] o_wr_data,
    output logic [AXIL_DATA_W/8-1:0] o_wr_strb,
    input  logic                     i_wr_err,
    output logic                     o_rd_en,
    output logic [  AXIL_ADDR_W-1:0] o_rd_addr,
    input  logic [  AXIL_DATA_W-1:0] i_rd_data,
    input  logic                     i_rd_err
);

  logic                     aw_held_r;
  logic [  AXIL_ADDR_W-1:0] aw_addr_r;
  logic                     w_held_r;
  logic [  AXIL_DATA_W-1:0] w_data_r;
  logic [AXIL_DATA_W/8-1:0] w_strb_r;
  logic                     bvalid_r;
  logic [              1:0] bresp_r;
  logic                     rvalid_r;
  logic [  AXIL_DATA_W-1:0] rdata_r;
  logic [              1:0] rresp_r;

  logic                     aw_hs;
  logic                     w_hs;
  logic                     ar_hs;
  logic                     aw_have;
  logic                     w_have;

  // ---------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------
  // The readies are gated by i_rst_n directly so that nothing is taken in the
  // first cycle of a reset, before the registers below have cleared.
  assign o_axil_awready = i_rst_n && !aw_held_r && !bvalid_r;
  assign o_axil_wready  = i_rst_n && !w_held_r && !bvalid_r;

  assign aw_hs   = i_axil_awvalid && o_axil_awready;
  assign w_hs    = i_axil_wvalid && o_axil_wready;
  assign aw_have = aw_held_r || aw_hs;
  assign w_have  = w_held_r || w_hs;

  assign o_wr_en   = aw_have && w_have;
  assign o_wr_addr = aw_held_r ? aw_addr_r : i_axil_awaddr;
  assign o_wr_data = w_held_r ? w_data_r : i_axil_wdata;
  assign o_wr_strb = w_held_r ? w_strb_r : i_axil_wstrb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
    end else begin
      if (o_wr_en) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
        bvalid_r  <= 1'b1;
        bresp_r   <= i_wr_err ? RESP_SLVERR : RESP_OKAY;
      end else begin
        if (aw_hs) begin
          aw_held_r <= 1'b1;
        end
        if (w_hs) begin
          w_held_r <= 1'b1;
        end
        if (bvalid_r && i_axil_bready) begin
          bvalid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hs) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_hs) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  assign o_axil_bvalid  = i_rst_n && bvalid_r;
  assign o_axil_bresp   = bresp_r;

  // ---------------------------------------------------------------------------
  // Read channels
  // ---------------------------------------------------------------------------
  assign o_axil_arready = i_rst_n && !rvalid_r;
  assign ar_hs          = i_axil_arvalid && o_axil_arready;
  assign o_rd_en        = ar_hs;
  assign o_rd_addr      = i_axil_araddr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      rdata_r  <= '0;
      rresp_r  <= RESP_OKAY;
    end else if (ar_hs) begin
      rvalid_r <= 1'b1;
      rdata_r  <= i_rd_data;
      rresp_r  <= i_rd_err ? RESP_SLVERR : RESP_OKAY;
    end else if (i_axil_rready) begin
      rvalid_r <= 1'b0;
    end
  end

  assign o_axil_rvalid = i_rst_n && rvalid_r;

  logic unused_prot;
  assign unused_prot  = ^{i_axil_awprot, i_axil_arprot};
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = rresp_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Single-expression properties, also proved by make formal. A response
  // follows its request in the next cycle, and a ready is low only while a
  // response waits on the master or the other half of a write is awaited.
  a_read_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(ar_hs) || o_axil_rvalid);
  a_write_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_wr_en && i_rst_n
  ) || o_axil_bvalid);
  a_ar_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_arready || o_axil_rvalid);
  a_aw_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_awready || o_axil_bvalid || aw_held_r);
  a_w_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_wready || o_axil_bvalid || w_held_r);
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_axil_bvalid && !i_axil_bready
  ) || (o_axil_bvalid && (o_axil_bresp == $past(
      o_axil_bresp
  ))));
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_axil_rvalid && !i_axil_rready
  ) || (o_axil_rvalid && ({o_axil_rdata, o_axil_rresp} == $past(
      {o_axil_rdata, o_axil_rresp}
  ))));
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_wr_en || !bvalid_r);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk)
    i_rst_n || !(o_axil_awready || o_axil_wready || o_axil_arready || o_axil_bvalid || o_axil_rvalid));
`endif

endmodule
