// =============================================================================
// cpd_axil_master.sv : AXI4-Lite master with read and write tasks
// =============================================================================

module cpd_axil_master
  import cpd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    output logic                     o_awvalid,
    input  logic                     i_awready,
    output logic [  AXIL_ADDR_W-1:0] o_awaddr,
    output logic [              2:0] o_awprot,
    output logic                     o_wvalid,
    input  logic                     i_wready,
    output logic [  AXIL_DATA_W-1:0] o_wdata,
    output logic [AXIL_DATA_W/8-1:0] o_wstrb,
    input  logic                     i_bvalid,
    output logic                     o_bready,
    input  logic [              1:0] i_bresp,
    output logic                     o_arvalid,
    input  logic                     i_arready,
    output logic [  AXIL_ADDR_W-1:0] o_araddr,
    output logic [              2:0] o_arprot,
    input  logic                     i_rvalid,
    output logic                     o_rready,
    input  logic [  AXIL_DATA_W-1:0] i_rdata,
    input  logic [              1:0] i_rresp
);

  localparam int TIMEOUT = 1000;

  int errors;
  int writes;
  int reads;

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_awprot  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_arprot  = '0;
    o_rready  = 1'b0;
    errors    = 0;
    writes    = 0;
    reads     = 0;
  end

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  // Address and data are offered together and may complete in either order.
  // With at_once set, both must be accepted in the cycle they are offered.
  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                       input logic [1:0] exp_resp = 2'b00,
                       input logic [AXIL_DATA_W/8-1:0] strb = '1, input bit at_once = 1'b0);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int wait_cycles = 0;
    o_awvalid = 1'b1;
    o_awaddr  = addr;
    o_wvalid  = 1'b1;
    o_wdata   = data;
    o_wstrb   = strb;
    o_bready  = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge i_clk);
      if (o_awvalid && i_awready && i_rst_n) aw_done = 1'b1;
      if (o_wvalid && i_wready && i_rst_n) w_done = 1'b1;
      if (at_once && wait_cycles == 0 && !(aw_done && w_done)) begin
        $display("AXIL ERROR: write to %03h not accepted in its first cycle (aw %0b w %0b)", addr,
                 aw_done, w_done);
        errors++;
      end
      #0.5;
      if (aw_done) o_awvalid = 1'b0;
      if (w_done) o_wvalid = 1'b0;
      if (++wait_cycles > TIMEOUT) begin
        $display("AXIL ERROR: write to %03h not accepted", addr);
        errors++;
        o_awvalid = 1'b0;
        o_wvalid  = 1'b0;
        o_bready  = 1'b0;
        return;
      end
    end
    wait_cycles = 0;
    forever begin
      @(posedge i_clk);
      if (i_bvalid && i_rst_n) break;
      if (++wait_cycles > TIMEOUT) begin
        $display("AXIL ERROR: no write response from %03h", addr);
        errors++;
        break;
      end
    end
    if (i_bvalid && i_bresp !== exp_resp) begin
      $display("AXIL ERROR: write %03h response %0d, expected %0d", addr, i_bresp, exp_resp);
      errors++;
    end
    #0.5;
    o_bready = 1'b0;
    writes++;
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                      input logic [1:0] exp_resp = 2'b00, input bit at_once = 1'b0);
    int wait_cycles = 0;
    data      = 'x;
    o_arvalid = 1'b1;
    o_araddr  = addr;
    o_rready  = 1'b1;
    forever begin
      @(posedge i_clk);
      if (i_arready && i_rst_n) break;
      if (at_once && wait_cycles == 0) begin
        $display("AXIL ERROR: read of %03h not accepted in its first cycle", addr);
        errors++;
      end
      if (++wait_cycles > TIMEOUT) begin
        $display("AXIL ERROR: read of %03h not accepted", addr);
        errors++;
        #0.5;
        o_arvalid = 1'b0;
        o_rready  = 1'b0;
        return;
      end
    end
    #0.5;
    o_arvalid   = 1'b0;
    wait_cycles = 0;
    forever begin
      @(posedge i_clk);
      if (i_rvalid && i_rst_n) break;
      if (++wait_cycles > TIMEOUT) begin
        $display("AXIL ERROR: no read data from %03h", addr);
        errors++;
        break;
      end
    end
    data = i_rdata;
    if (i_rvalid && i_rresp !== exp_resp) begin
      $display("AXIL ERROR: read %03h response %0d, expected %0d", addr, i_rresp, exp_resp);
      errors++;
    end
    #0.5;
    o_rready = 1'b0;
    reads++;
  endtask

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(i_awready || i_wready || i_arready ||
                                                   i_bvalid || i_rvalid))
  else $error("AXIL: ready or response high in reset");
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && !o_bready |=> i_bvalid)
  else $error("AXIL: bvalid withdrawn");
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rvalid && !o_rready |=> i_rvalid && $stable(
      i_rdata
  ))
  else $error("AXIL: rvalid withdrawn or rdata changed");
  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_bvalid))
  else $error("AXIL: bvalid unknown");
  a_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_rvalid))
  else $error("AXIL: rvalid unknown");

endmodule
