// =============================================================================
// cpd_tb_top.sv : top-level testbench of cpd_top
// =============================================================================

module cpd_tb_top
  import cpd_pkg::*;
#(
    parameter int EN_ACQ = 1,
    parameter int MAX_M  = 128
);

  // ---------------------------------------------------------------------------
  // Clock, reset and time base
  // ---------------------------------------------------------------------------
  logic          clk;
  logic          rst_n;
  logic   [31:0] timebase;
  int            epoch;
  longint        cycle;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    epoch = -1;
  end

  // Mirror of the block's time base, which counts from 0 in the first
  // cycle after i_rst_n is released.
  always @(posedge clk) begin
    timebase <= rst_n ? timebase + 1 : 32'd0;
    cycle    <= cycle + 1;
  end

  initial cycle = 0;

  always @(posedge rst_n) epoch++;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  logic [     FE_LANES-1:0]           fe_valid;
  logic [     FE_LANES-1:0][TS_W-1:0] fe_ts;

  logic                               awvalid;
  logic                               awready;
  logic [  AXIL_ADDR_W-1:0]           awaddr;
  logic [              2:0]           awprot;
  logic                               wvalid;
  logic                               wready;
  logic [  AXIL_DATA_W-1:0]           wdata;
  logic [AXIL_DATA_W/8-1:0]           wstrb;
  logic                               bvalid;
  logic                               bready;
  logic [              1:0]           bresp;
  logic                               arvalid;
  logic                               arready;
  logic [  AXIL_ADDR_W-1:0]           araddr;
  logic [              2:0]           arprot;
  logic                               rvalid;
  logic                               rready;
  logic [  AXIL_DATA_W-1:0]           rdata;
  logic [              1:0]           rresp;

  logic                               tvalid;
  logic                               tready;
  logic [  AXIS_DATA_W-1:0]           tdata;
  logic                               tlast;
  logic                               tuser;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  cpd_top #(
      .EN_ACQ(EN_ACQ),
      .MAX_M (MAX_M)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_fe_valid    (fe_valid),
      .i_fe_ts       (fe_ts),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr (awaddr),
      .i_axil_awprot (awprot),
      .i_axil_wvalid (wvalid),
      .o_axil_wready (wready),
      .i_axil_wdata  (wdata),
      .i_axil_wstrb  (wstrb),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (bready),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr (araddr),
      .i_axil_arprot (arprot),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (rready),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_axis_tvalid (tvalid),
      .i_axis_tready (tready),
      .o_axis_tdata  (tdata),
      .o_axis_tlast  (tlast),
      .o_axis_tuser  (tuser)
  );

  // ---------------------------------------------------------------------------
  // Bus-functional models
  // ---------------------------------------------------------------------------
  cpd_fe_bfm u_fe (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_timebase(timebase),
      .i_epoch   (epoch),
      .o_fe_valid(fe_valid),
      .o_fe_ts   (fe_ts)
  );

  cpd_axil_master u_axil (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awaddr (awaddr),
      .o_awprot (awprot),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bresp  (bresp),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_araddr (araddr),
      .o_arprot (arprot),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rdata  (rdata),
      .i_rresp  (rresp)
  );

  cpd_axis_sink u_sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(tvalid),
      .o_tready(tready),
      .i_tdata (tdata),
      .i_tlast (tlast),
      .i_tuser (tuser)
  );

  cpd_scoreboard u_sb (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_timebase(timebase),
      .i_epoch   (epoch),
      .i_tvalid  (tvalid),
      .i_tready  (tready),
      .i_tdata   (tdata),
      .i_tlast   (tlast),
      .i_tuser   (tuser)
  );

  cpd_cover u_cover ();

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  longint max_cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
  end

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      $display("WATCHDOG: %0d cycles passed, %0d beats outstanding in epoch %0d", cycle,
               u_sb.outstanding(), epoch);
      final_report(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Command runner
  // ---------------------------------------------------------------------------
  int            errors;
  longint        busy_mark_cycle;
  logic   [31:0] busy_mark_value;

  task automatic idle(input longint cycles);
    repeat (cycles) @(posedge clk);
    #0.5;
  endtask

  task automatic hard_reset(input int cycles);
    @(posedge clk);
    #0.2;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    #0.3;
  endtask

  task automatic wait_until(input string what, input longint limit, input int kind,
                            input longint target);
    longint start = cycle;
    forever begin
      case (kind)
        0: if (longint'(timebase) >= target) break;
        1: if (u_sb.beats_seen >= target) break;
        2: if (u_sb.records_seen >= target) break;
        3: if (u_sb.all_received()) break;
        4: if (u_fe.drained()) break;
        default: break;
      endcase
      if (cycle - start > limit) begin
        $display("TB ERROR: %s not reached after %0d cycles", what, limit);
        errors++;
        break;
      end
      @(posedge clk);
      #0.5;
    end
  endtask

  task automatic check_read(input logic [31:0] addr, input logic [31:0] actual,
                            input logic [31:0] expected, input logic [31:0] mask);
    if ((actual & mask) !== (expected & mask)) begin
      $display("TB ERROR: read %03h gave %08h, expected %08h under mask %08h at cycle %0d", addr,
               actual, expected, mask, timebase);
      errors++;
    end
  endtask

  task automatic run_commands(input string path);
    int fd;
    int fields;
    string op;
    longint value;
    longint limit;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] expected;
    logic [31:0] actual;
    logic [31:0] read_addr;
    longint low;
    longint high;
    int resp;
    string name;
    longint span;
    real share;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TB ERROR: cannot open command file %s", path);
      errors++;
      return;
    end
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%s", op);
      if (fields != 1) break;
      if (op == "#") begin
        void'($fgets(name, fd));
      end else if (op == "rst") begin
        fields = $fscanf(fd, "%d\n", value);
        hard_reset(int'(value));
      end else if (op == "at") begin
        fields = $fscanf(fd, "%d\n", value);
        if (longint'(timebase) > value) begin
          $display("TB ERROR: command for cycle %0d reached at %0d", value, timebase);
          errors++;
        end
        wait_until("time base", value + 16, 0, value);
      end else if (op == "wait") begin
        fields = $fscanf(fd, "%d\n", value);
        idle(value);
      end else if (op == "wr") begin
        fields = $fscanf(fd, "%h %h %d\n", addr, data, resp);
        u_axil.write(addr[AXIL_ADDR_W-1:0], data, resp[1:0]);
      end else if (op == "rd") begin
        fields = $fscanf(fd, "%h %h %h %d\n", addr, expected, mask, resp);
        u_axil.read(addr[AXIL_ADDR_W-1:0], actual, resp[1:0]);
        check_read(addr, actual, expected, mask);
      end else if (op == "wrs") begin
        fields = $fscanf(fd, "%h %h %h %d\n", addr, data, mask, resp);
        u_axil.write(addr[AXIL_ADDR_W-1:0], data, resp[1:0], mask[AXIL_DATA_W/8-1:0]);
      end else if (op == "wr1") begin
        fields = $fscanf(fd, "%h %h %d\n", addr, data, resp);
        u_axil.write(addr[AXIL_ADDR_W-1:0], data, resp[1:0], '1, 1'b1);
      end else if (op == "rd1") begin
        fields = $fscanf(fd, "%h %h %h %d\n", addr, expected, mask, resp);
        u_axil.read(addr[AXIL_ADDR_W-1:0], actual, resp[1:0], 1'b1);
        check_read(addr, actual, expected, mask);
      end else if (op == "rw1") begin
        // write and read offered in one cycle, each accepted at once
        fields = $fscanf(fd, "%h %h %h %h %h\n", addr, data, read_addr, expected, mask);
        fork
          u_axil.write(addr[AXIL_ADDR_W-1:0], data, 2'b00, '1, 1'b1);
          u_axil.read(read_addr[AXIL_ADDR_W-1:0], actual, 2'b00, 1'b1);
        join
        check_read(read_addr, actual, expected, mask);
      end else if (op == "rdr") begin
        fields = $fscanf(fd, "%h %d %d\n", addr, low, high);
        u_axil.read(addr[AXIL_ADDR_W-1:0], actual);
        $display("REGISTER %03h = %0d, range %0d to %0d", addr, actual, low, high);
        if (longint'(actual) < low || longint'(actual) > high) begin
          $display("TB ERROR: read %03h gave %0d, outside %0d to %0d", addr, actual, low, high);
          errors++;
        end
      end else if (op == "show") begin
        fields = $fscanf(fd, "%s %h\n", name, addr);
        u_axil.read(addr[AXIL_ADDR_W-1:0], actual);
        $display("REGISTER %s = %0d (0x%08h) at cycle %0d", name, actual, actual, timebase);
      end else if (op == "ready") begin
        fields = $fscanf(fd, "%d\n", value);
        u_sink.set_ready(int'(value));
      end else if (op == "hold") begin
        fields = $fscanf(fd, "%d\n", value);
        u_sink.set_hold(value != 0);
      end else if (op == "wait_beats") begin
        fields = $fscanf(fd, "%d %d\n", value, limit);
        wait_until("beat count", limit, 1, value);
      end else if (op == "wait_records") begin
        fields = $fscanf(fd, "%d %d\n", value, limit);
        wait_until("record count", limit, 2, value);
      end else if (op == "wait_done") begin
        fields = $fscanf(fd, "%d\n", limit);
        wait_until("end of the expected stream", limit, 3, 0);
      end else if (op == "wait_events") begin
        fields = $fscanf(fd, "%d\n", limit);
        wait_until("end of the event file", limit, 4, 0);
      end else if (op == "busy_mark") begin
        fields = $fscanf(fd, "%h\n", addr);
        u_axil.read(addr[AXIL_ADDR_W-1:0], busy_mark_value);
        busy_mark_cycle = longint'(timebase);
      end else if (op == "busy_check") begin
        fields = $fscanf(fd, "%h %d\n", addr, limit);
        u_axil.read(addr[AXIL_ADDR_W-1:0], actual);
        value = longint'(actual - busy_mark_value);
        span  = longint'(timebase) - busy_mark_cycle;
        share = 100.0 * real'(value) / real'(span);
        $display("MEASURE occupancy %0d busy cycles in %0d = %0.1f%% (limit %0.1f%%)", value, span,
                 share, real'(limit) / 10.0);
        if (1000 * value > limit * span) begin
          $display("TB ERROR: decoder occupancy above the limit");
          errors++;
        end
      end else if (op == "end") begin
        break;
      end else begin
        $display("TB ERROR: unknown command '%s'", op);
        errors++;
        break;
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  task automatic final_report(input bit timed_out);
    int total;
    if (!u_sb.all_received()) begin
      $display("SCOREBOARD ERROR: %0d beats never arrived in epoch %0d", u_sb.outstanding(), epoch);
      u_sb.errors++;
    end
    if (!u_fe.drained()) begin
      $display("TB ERROR: the run ended before every event was played");
      errors++;
    end
    if (u_sb.epoch_last > epoch) begin
      $display("TB ERROR: the run ended in epoch %0d, the expected stream has later epochs", epoch);
      errors++;
    end
    total = errors + u_sb.errors + u_sb.mismatches + u_sb.latency_over + u_fe.errors
          + u_axil.errors + int'(timed_out);
    $display("MEASURE beats %0d records %0d events %0d stall_cycles %0d cycles %0d",
             u_sb.beats_seen, u_sb.records_seen, u_fe.events_sent, u_sink.stall_cycles, cycle);
    if (u_sb.latency_count > 0)
      $display(
          "MEASURE latency max %0d mean %0d over %0d codewords (limit %0d)",
          u_sb.latency_max,
          u_sb.latency_sum / u_sb.latency_count,
          u_sb.latency_count,
          u_sb.latency_limit
      );
    u_sb.report_records();
    if (u_sb.records_cut > 0) $display("MEASURE records cut by reset %0d", u_sb.records_cut);
    if (u_fe.lines_cut > 0) $display("MEASURE event cycles cut by reset %0d", u_fe.lines_cut);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors, %0d mismatches, %0d over latency%s",
               errors + u_sb.errors + u_fe.errors + u_axil.errors, u_sb.mismatches,
               u_sb.latency_over, timed_out ? ", watchdog" : "");
      $fatal(1, "TEST FAILED");
    end
  endtask

  initial begin
    string path;
    int unsigned seed;
    errors = 0;
    if ($value$plusargs("seed=%d", seed)) u_sink.set_seed(seed);
    if (!$value$plusargs("latency_limit=%d", u_sb.latency_limit)) u_sb.latency_limit = 0;
    if ($value$plusargs("expect=%s", path)) u_sb.load(path);
    else begin
      $display("TB ERROR: +expect= not given");
      errors++;
    end
    if ($value$plusargs("events=%s", path)) u_fe.open_file(path);
    else begin
      $display("TB ERROR: +events= not given");
      errors++;
    end
    if ($value$plusargs("cmd=%s", path)) run_commands(path);
    else begin
      $display("TB ERROR: +cmd= not given");
      errors++;
    end
    final_report(0);
  end

endmodule
