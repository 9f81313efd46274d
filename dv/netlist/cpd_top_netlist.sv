// =============================================================================
// cpd_top_netlist.sv : cpd_top shell around the synthesized netlist
// =============================================================================

// The netlist module is renamed cpd_top_gate when it is copied into the
// build folder. The shell keeps the parameters the testbench sets, and only
// the default build may be selected.
module cpd_top
  import cpd_pkg::*;
#(
    parameter int EN_ACQ = 1,
    parameter int MAX_M  = 128
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic [     FE_LANES-1:0]           i_fe_valid,
    input  logic [     FE_LANES-1:0][TS_W-1:0] i_fe_ts,
    input  logic                               i_axil_awvalid,
    output logic                               o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0]           i_axil_awaddr,
    input  logic [              2:0]           i_axil_awprot,
    input  logic                               i_axil_wvalid,
    output logic                               o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0]           i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0]           i_axil_wstrb,
    output logic                               o_axil_bvalid,
    input  logic                               i_axil_bready,
    output logic [              1:0]           o_axil_bresp,
    input  logic                               i_axil_arvalid,
    output logic                               o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0]           i_axil_araddr,
    input  logic [              2:0]           i_axil_arprot,
    output logic                               o_axil_rvalid,
    input  logic                               i_axil_rready,
    output logic [  AXIL_DATA_W-1:0]           o_axil_rdata,
    output logic [              1:0]           o_axil_rresp,
    output logic                               o_axis_tvalid,
    input  logic                               i_axis_tready,
    output logic [  AXIS_DATA_W-1:0]           o_axis_tdata,
    output logic                               o_axis_tlast,
    output logic                               o_axis_tuser
);

  initial begin
    if (EN_ACQ != 1 || MAX_M != 128) begin
      $fatal(1, "the netlist holds the default build only");
    end
  end

  cpd_top_gate u_gate (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fe_valid    (i_fe_valid),
      .i_fe_ts       (i_fe_ts),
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
      .o_axis_tvalid (o_axis_tvalid),
      .i_axis_tready (i_axis_tready),
      .o_axis_tdata  (o_axis_tdata),
      .o_axis_tlast  (o_axis_tlast),
      .o_axis_tuser  (o_axis_tuser)
  );

endmodule
