// =============================================================================
// cpd_ctl_axil_bfm.sv : AXI4-Lite master for the control unit testbench
// =============================================================================

module cpd_ctl_axil_bfm
  import cpd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    output logic                     o_awvalid,
    input  logic                     i_awready,
    output logic [  AXIL_ADDR_W-1:0] o_awaddr,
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
    input  logic                     i_rvalid,
    output logic                     o_rready,
    input  logic [  AXIL_DATA_W-1:0] i_rdata,
    input  logic [              1:0] i_rresp
);

  localparam int TIMEOUT = 2000;

  int errors = 0;
  int max_skew = 3;

  // Completion cycles of the last write, for first-cycle checks
  longint aw_cycle;
  longint w_cycle;
  longint ar_cycle;
  longint cycle = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_rready  = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  // Address and data start with a random skew of up to max_skew cycles, so
  // both orders and the joint handshake are exercised. The caller starts in
  // the cycle it wants the first valid to be seen.
  task automatic write_strb(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    int aw_delay;
    int w_delay;
    int count;
    bit aw_done;
    bit w_done;
    aw_delay = (max_skew > 0) ? $urandom_range(max_skew, 0) : 0;
    w_delay  = (max_skew > 0) ? $urandom_range(max_skew, 0) : 0;
    aw_done  = 1'b0;
    w_done   = 1'b0;
    count    = 0;
    o_bready = 1'b0;
    while (!(aw_done && w_done)) begin
      if (!aw_done && count >= aw_delay) begin
        o_awvalid = 1'b1;
        o_awaddr  = addr;
      end
      if (!w_done && count >= w_delay) begin
        o_wvalid = 1'b1;
        o_wdata  = data;
        o_wstrb  = strb;
      end
      @(posedge i_clk);
      if (o_awvalid && i_awready) begin
        aw_done  = 1'b1;
        aw_cycle = cycle;
      end
      if (o_wvalid && i_wready) begin
        w_done  = 1'b1;
        w_cycle = cycle;
      end
      @(negedge i_clk);
      if (aw_done) o_awvalid = 1'b0;
      if (w_done) o_wvalid = 1'b0;
      if (++count > TIMEOUT) begin
        $display("ERROR: write to %03h not accepted", addr);
        errors++;
        o_awvalid = 1'b0;
        o_wvalid  = 1'b0;
        resp      = 2'bxx;
        return;
      end
    end
    o_bready = ($urandom_range(1, 0) == 1);
    count = 0;
    forever begin
      @(posedge i_clk);
      if (i_bvalid && o_bready) begin
        resp = i_bresp;
        break;
      end
      @(negedge i_clk);
      o_bready = 1'b1;
      if (++count > TIMEOUT) begin
        $display("ERROR: no write response from %03h", addr);
        errors++;
        resp = 2'bxx;
        break;
      end
    end
    @(negedge i_clk);
    o_bready = 1'b0;
  endtask

  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [1:0] exp_resp = 2'b00);
    logic [1:0] resp;
    write_strb(addr, data, 4'hF, resp);
    if (resp !== exp_resp) begin
      $display("ERROR: write %03h resp %0d, expected %0d", addr, resp, exp_resp);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  task automatic read_resp(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int count;
    o_arvalid = 1'b1;
    o_araddr  = addr;
    o_rready  = 1'b0;
    count     = 0;
    forever begin
      @(posedge i_clk);
      if (i_arready) begin
        ar_cycle = cycle;
        break;
      end
      if (++count > TIMEOUT) begin
        $display("ERROR: read of %03h not accepted", addr);
        errors++;
        break;
      end
    end
    @(negedge i_clk);
    o_arvalid = 1'b0;
    o_rready  = ($urandom_range(1, 0) == 1);
    count     = 0;
    forever begin
      @(posedge i_clk);
      if (i_rvalid && o_rready) begin
        data = i_rdata;
        resp = i_rresp;
        break;
      end
      @(negedge i_clk);
      o_rready = 1'b1;
      if (++count > TIMEOUT) begin
        $display("ERROR: no read data from %03h", addr);
        errors++;
        data = 'x;
        resp = 2'bxx;
        break;
      end
    end
    @(negedge i_clk);
    o_rready = 1'b0;
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                      input logic [1:0] exp_resp = 2'b00);
    logic [1:0] resp;
    read_resp(addr, data, resp);
    if (resp !== exp_resp) begin
      $display("ERROR: read %03h resp %0d, expected %0d", addr, resp, exp_resp);
      errors++;
    end
  endtask

  task automatic expect_read(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = '1, input logic [1:0] exp_resp = 2'b00);
    logic [31:0] data;
    read(addr, data, exp_resp);
    if ((data & mask) !== (expected & mask)) begin
      $display("ERROR: read %03h = %08h, expected %08h (mask %08h)", addr, data, expected, mask);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Protocol checks
  // ---------------------------------------------------------------------------
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_bvalid && !o_bready) |=> (i_bvalid && $stable(
      i_bresp
  )));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rvalid && !o_rready) |=> (i_rvalid && $stable(
      i_rdata
  ) && $stable(
      i_rresp
  )));
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(i_awready || i_wready || i_arready || i_bvalid || i_rvalid));

endmodule
