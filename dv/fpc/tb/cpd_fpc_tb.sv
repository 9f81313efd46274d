// =============================================================================
// cpd_fpc_tb.sv : top-level testbench of cpd_fpc_top
// =============================================================================

module cpd_fpc_tb
  import cpd_fpc_pkg::*;
();

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  // Inside an edge, cycle is the number of that edge. Once the edge has
  // passed it is the number of the next one.
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint reset_end;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  initial begin
    rst_n     = 1'b0;
    cycle     = 0;
    reset_end = -1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) reset_end <= cycle;
  end

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  logic                    qd_valid;
  logic [    SAMPLE_W-1:0] qd_a;
  logic [    SAMPLE_W-1:0] qd_b;
  logic [    SAMPLE_W-1:0] qd_c;
  logic [    SAMPLE_W-1:0] qd_d;
  logic                    fsm_valid;
  logic [     DRIVE_W-1:0] fsm_x;
  logic [     DRIVE_W-1:0] fsm_y;
  logic                    off_valid;
  logic [     DRIVE_W-1:0] off_x;
  logic [     DRIVE_W-1:0] off_y;
  logic                    tlm_tvalid;
  logic                    tlm_tready;
  logic [  TLM_DATA_W-1:0] tlm_tdata;
  logic                    tlm_tlast;
  logic                    awvalid;
  logic                    awready;
  logic [  FPC_ADDR_W-1:0] awaddr;
  logic [             2:0] awprot;
  logic                    wvalid;
  logic                    wready;
  logic [  FPC_DATA_W-1:0] wdata;
  logic [FPC_DATA_W/8-1:0] wstrb;
  logic                    bvalid;
  logic                    bready;
  logic [             1:0] bresp;
  logic                    arvalid;
  logic                    arready;
  logic [  FPC_ADDR_W-1:0] araddr;
  logic [             2:0] arprot;
  logic                    rvalid;
  logic                    rready;
  logic [  FPC_DATA_W-1:0] rdata;
  logic [             1:0] rresp;
  logic                    irq;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  cpd_fpc_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_qd_valid    (qd_valid),
      .i_qd_a        (qd_a),
      .i_qd_b        (qd_b),
      .i_qd_c        (qd_c),
      .i_qd_d        (qd_d),
      .o_fsm_valid   (fsm_valid),
      .o_fsm_x       (fsm_x),
      .o_fsm_y       (fsm_y),
      .o_off_valid   (off_valid),
      .o_off_x       (off_x),
      .o_off_y       (off_y),
      .o_tlm_tvalid  (tlm_tvalid),
      .i_tlm_tready  (tlm_tready),
      .o_tlm_tdata   (tlm_tdata),
      .o_tlm_tlast   (tlm_tlast),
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
      .o_irq         (irq)
  );

  // ---------------------------------------------------------------------------
  // Bus-functional models and monitors
  // ---------------------------------------------------------------------------
  cpd_fpc_qd_driver u_qd (
      .i_clk      (clk),
      .i_cycle    (cycle),
      .i_fsm_valid(fsm_valid),
      .i_fsm_x    (fsm_x),
      .i_fsm_y    (fsm_y),
      .o_qd_valid (qd_valid),
      .o_qd_a     (qd_a),
      .o_qd_b     (qd_b),
      .o_qd_c     (qd_c),
      .o_qd_d     (qd_d)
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
      .i_tvalid(tlm_tvalid),
      .o_tready(tlm_tready),
      .i_tdata (tlm_tdata),
      .i_tlast (tlm_tlast),
      .i_tuser (1'b0)
  );

  cpd_fpc_trace u_trace (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cycle     (cycle),
      .i_qd_valid  (qd_valid),
      .i_qd_a      (qd_a),
      .i_qd_b      (qd_b),
      .i_qd_c      (qd_c),
      .i_qd_d      (qd_d),
      .i_awvalid   (awvalid),
      .i_awready   (awready),
      .i_awaddr    (awaddr),
      .i_wvalid    (wvalid),
      .i_wready    (wready),
      .i_wdata     (wdata),
      .i_wstrb     (wstrb),
      .i_fsm_valid (fsm_valid),
      .i_fsm_x     (fsm_x),
      .i_fsm_y     (fsm_y),
      .i_off_valid (off_valid),
      .i_off_x     (off_x),
      .i_off_y     (off_y),
      .i_tlm_tvalid(tlm_tvalid),
      .i_tlm_tready(tlm_tready),
      .i_tlm_tdata (tlm_tdata),
      .i_tlm_tlast (tlm_tlast),
      .i_irq       (irq)
  );

  cpd_fpc_measure u_measure (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cycle     (cycle),
      .i_fsm_valid (fsm_valid),
      .i_fsm_x     (fsm_x),
      .i_fsm_y     (fsm_y),
      .i_tlm_tvalid(tlm_tvalid),
      .i_tlm_tready(tlm_tready),
      .i_tlm_tdata (tlm_tdata),
      .i_tlm_tlast (tlm_tlast)
  );

  cpd_fpc_cover u_cover ();

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  longint max_cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
  end

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      $display("WATCHDOG: %0d cycles passed", cycle);
      #0.5;
      final_report(1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Command helpers
  // ---------------------------------------------------------------------------
  int     errors;
  longint srst_cycle;

  initial srst_cycle = -1;

  function automatic void tb_error(input string text);
    $display("TB ERROR: %s at cycle %0d", text, cycle);
    errors++;
  endfunction

  task automatic idle(input longint cycles);
    repeat (cycles) @(posedge clk);
    #0.5;
  endtask

  // Called between edges, so the coming edge is the first of the reset and
  // the task returns just before the first edge after it.
  task automatic hard_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    #0.3;
  endtask

  task automatic wait_drive_words(input int count, input longint limit);
    longint start;
    int     target;
    start  = cycle;
    target = u_measure.words.size() + count;
    while (u_measure.words.size() < target) begin
      if (cycle - start > limit) begin
        tb_error($sformatf("%0d drive words not seen within %0d cycles", count, limit));
        return;
      end
      idle(1);
    end
  endtask

  task automatic read_check(input logic [FPC_ADDR_W-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input logic [1:0] resp, input bit at_once);
    logic [31:0] actual;
    u_axil.read(addr, actual, resp, at_once);
    if ((actual & mask) !== (expected & mask))
      tb_error($sformatf(
               "read %03h gave %08h, expected %08h under mask %08h", addr, actual, expected, mask));
  endtask

  task automatic poll(input logic [FPC_ADDR_W-1:0] addr, input logic [31:0] mask,
                      input logic [31:0] value, input longint limit);
    logic [31:0] actual;
    longint start;
    start = cycle;
    forever begin
      u_axil.read(addr, actual);
      if ((actual & mask) == value) break;
      if (cycle - start > limit) begin
        tb_error($sformatf("%03h never read %08h under %08h", addr, value, mask));
        break;
      end
    end
  endtask

  // Lets the first beat of the next record go and stalls the second, so a
  // reset can meet a record half sent. The sink samples its hold bit half a
  // cycle after each edge, so the bit is changed a quarter cycle after one.
  task automatic half_record(input longint limit);
    longint start;
    start = cycle;
    u_sink.set_hold(1'b1);
    @(posedge clk);
    #0.25;
    while (!(tlm_tvalid && !tlm_tlast)) begin
      if (cycle - start > limit) begin
        tb_error("no record presented to send half of");
        #0.25;
        return;
      end
      @(posedge clk);
      #0.25;
    end
    u_sink.set_hold(1'b0);
    @(posedge clk);
    #0.25;
    u_sink.set_hold(1'b1);
    @(posedge clk);
    #0.25;
    if (!(tlm_tvalid && tlm_tlast)) tb_error("second beat of the record not presented");
    #0.25;
  endtask

  // ---------------------------------------------------------------------------
  // Register reads at the end of the run
  // ---------------------------------------------------------------------------
  // The loop set and the host registers change only on writes, so they are
  // read first. The registers a tick changes are read together in one quiet
  // window: from 63 cycles after the last tick to the cycle before the next
  // one can come, which is gap cycles after it.
  logic [FPC_ADDR_W-1:0] static_regs [$];
  logic [FPC_ADDR_W-1:0] dynamic_regs[$];

  function automatic void list_final_reads();
    static_regs = '{FREG_ID, FREG_VERSION, FREG_IRQ_MASK, FREG_OPEN_X, FREG_OPEN_Y};
    for (int addr = 'h100; addr <= 'h160; addr += 4) static_regs.push_back(FPC_ADDR_W'(addr));
    for (int axis = 0; axis < NUM_AXES; axis++)
    for (int section = 0; section < NUM_SECTIONS; section++)
    for (int coef = 0; coef < NUM_COEFS; coef++)
    static_regs.push_back(FPC_ADDR_W'('h200 + 'h80 * axis + 'h20 * section + 4 * coef));
    dynamic_regs = '{FREG_MODE, FREG_STATUS, FREG_LAST_ERR, FREG_LAST_SIGMA, FREG_LAST_DRIVE};
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
    dynamic_regs.push_back(FPC_ADDR_W'(FREG_CNT_BASE + 4 * counter));
    dynamic_regs.push_back(FREG_STAT_MSX);
    dynamic_regs.push_back(FREG_STAT_MSY);
    dynamic_regs.push_back(FREG_STAT_SEQ);
  endfunction

  task automatic read_list(ref logic [FPC_ADDR_W-1:0] list[$], input bit log);
    logic [31:0] data;
    foreach (list[i]) begin
      u_axil.read(list[i], data);
      if (log) u_trace.log_read(list[i], data, rresp_seen);
    end
  endtask

  // The master checks the response against its argument, so the response is
  // taken from the bus here.
  logic [1:0] rresp_seen;

  always @(posedge clk) if (rvalid && rready) rresp_seen <= rresp;

  task automatic finish_run(input longint gap);
    longint window_end;
    longint read_cycles;
    longint start;
    logic [31:0] data;
    u_qd.stop();
    list_final_reads();
    start = cycle;
    read_list(static_regs, 1'b1);
    read_cycles = (cycle - start) / static_regs.size() + 1;
    idle(64);

    // a window long enough for the dynamic reads
    start = cycle;
    forever begin
      if (u_measure.last_fsm_cycle >= 0 && u_measure.last_fsm_cycle > srst_cycle) begin
        window_end = u_measure.last_fsm_cycle - FPC_LATENCY + gap - 1;
        if (cycle < u_measure.last_fsm_cycle + 3) idle(u_measure.last_fsm_cycle + 3 - cycle);
        if (cycle + read_cycles * dynamic_regs.size() + 4 <= window_end) break;
      end
      if (cycle - start > gap + 4 * FPC_LATENCY + 1_000_000) begin
        tb_error("no quiet window for the final register reads");
        break;
      end
      idle(1);
    end
    read_list(dynamic_regs, 1'b1);
    if (cycle - 1 > window_end)
      tb_error($sformatf("final reads ran past cycle %0d, the earliest next tick", window_end));
  endtask

  // ---------------------------------------------------------------------------
  // Rejection
  // ---------------------------------------------------------------------------
  task automatic check_rejection(input string label, input int axis, input real frequency,
                                 input real update_rate, input longint first, input longint count,
                                 input real min_db);
    real tone;
    real residual;
    real attenuation;
    if (first + count > u_qd.u_plant.spot_log_x.size()) begin
      tb_error($sformatf("rejection window ends past update %0d", u_qd.u_plant.spot_log_x.size()));
      u_measure.result("fpc-rejection", label, "no data", "", 1'b0);
      return;
    end
    tone        = u_qd.u_plant.amplitude(axis[0], 1'b0, first, count, frequency / update_rate);
    residual    = u_qd.u_plant.amplitude(axis[0], 1'b1, first, count, frequency / update_rate);
    attenuation = 20.0 * $log10(tone / residual);
    $display("MEASURE rejection %s tone %.6f sigma residual %.6f sigma over updates %0d..%0d",
             label, tone, residual, first, first + count - 1);
    u_measure.result("fpc-rejection", label, $sformatf("%.1f_dB", attenuation), $sformatf(
                     "%.1f_dB", min_db), attenuation >= min_db);
  endtask

  // ---------------------------------------------------------------------------
  // Command runner
  // ---------------------------------------------------------------------------
  task automatic run_commands(input string path);
    int            fd;
    int            fields;
    string         op;
    string         text;
    string         name;
    longint        value;
    longint        limit;
    longint        count;
    logic   [31:0] addr;
    logic   [31:0] data;
    logic   [31:0] mask;
    int            resp;
    int            strb;
    int            args       [12];
    real           reals      [ 4];
    longint        last_cycles[ $];
    longint        sums       [ $] [4];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open command file %s", path));
      return;
    end
    while ($fscanf(
        fd, "%s", op
    ) == 1) begin
      if (op == "#") begin
        void'($fgets(text, fd));
      end else if (op == "rst") begin
        fields = $fscanf(fd, "%d", value);
        hard_reset(int'(value));
      end else if (op == "at") begin
        fields = $fscanf(fd, "%d", value);
        if (cycle > value) tb_error($sformatf("command for cycle %0d reached late", value));
        else if (cycle < value) idle(value - cycle);
      end else if (op == "wait") begin
        fields = $fscanf(fd, "%d", value);
        idle(value);
      end else if (op == "wait_f") begin
        fields = $fscanf(fd, "%d %d", count, limit);
        wait_drive_words(int'(count), limit);
      end else if (op == "wr" || op == "wr1") begin
        fields = $fscanf(fd, "%h %h %d %h", addr, data, resp, strb);
        u_axil.write(addr[FPC_ADDR_W-1:0], data, resp[1:0], strb[3:0], op == "wr1");
      end else if (op == "wr_go") begin
        // a write left to complete while the commands go on
        fields = $fscanf(fd, "%h %h %d %h", addr, data, resp, strb);
        fork
          u_axil.write(addr[FPC_ADDR_W-1:0], data, resp[1:0], strb[3:0], 1'b1);
        join_none
        idle(1);
      end else if (op == "rd" || op == "rd1") begin
        fields = $fscanf(fd, "%h %h %h %d", addr, data, mask, resp);
        read_check(addr[FPC_ADDR_W-1:0], data, mask, resp[1:0], op == "rd1");
      end else if (op == "poll") begin
        fields = $fscanf(fd, "%h %h %h %d", addr, mask, data, limit);
        poll(addr[FPC_ADDR_W-1:0], mask, data, limit);
      end else if (op == "srst") begin
        u_axil.write(FREG_CTRL, 32'h2, 2'b00, 4'hF, 1'b0);
        srst_cycle = cycle;
      end else if (op == "qd_interval") begin
        fields = $fscanf(fd, "%d", value);
        u_qd.set_interval(value);
      end else if (op == "qd_spu") begin
        fields = $fscanf(fd, "%d", value);
        u_qd.set_spu(int'(value));
      end else if (op == "qd_at") begin
        fields = $fscanf(fd, "%d", value);
        if (value < cycle) tb_error($sformatf("samples set to start in cycle %0d, passed", value));
        u_qd.start_at(value);
      end else if (op == "qd_const") begin
        fields = $fscanf(fd, "%d %d %d %d %d", args[0], args[1], args[2], args[3], count);
        u_qd.push(u_qd.SEG_CONST, count, args[0][15:0], args[1][15:0], args[2][15:0],
                  args[3][15:0]);
      end else if (op == "qd_gap") begin
        fields = $fscanf(fd, "%d", count);
        u_qd.push(u_qd.SEG_GAP, count);
      end else if (op == "qd_plant") begin
        fields = $fscanf(fd, "%d", count);
        u_qd.push(u_qd.SEG_PLANT, count);
      end else if (op == "qd_file") begin
        fields = $fscanf(fd, "%s", name);
        u_qd.push_file(name);
      end else if (op == "qd_stop") begin
        u_qd.stop();
      end else if (op == "qd_wait") begin
        fields = $fscanf(fd, "%d", limit);
        value  = cycle;
        while (!u_qd.drained() && cycle - value <= limit) idle(1);
        if (!u_qd.drained()) tb_error("samples still queued");
      end else if (op == "qd_keep") begin
        u_qd.keep_updates = 1'b1;
        u_qd.updates.delete();
      end else if (op == "plant_matrices") begin
        fields = $fscanf(fd, "%s", name);
        u_qd.u_plant.load_matrices(name);
      end else if (op == "plant_noise") begin
        fields = $fscanf(fd, "%s", name);
        u_qd.u_plant.open_noise(name);
      end else if (op == "plant_dist") begin
        fields = $fscanf(fd, "%s", name);
        u_qd.u_plant.open_disturbance(name);
      end else if (op == "plant_log") begin
        fields = $fscanf(fd, "%s", name);
        u_qd.u_plant.open_log(name);
      end else if (op == "phi_dump") begin
        fields = $fscanf(fd, "%s", name);
        u_qd.u_plant.dump_phi(name);
      end else if (op == "plant_clear") begin
        u_qd.u_plant.clear();
      end else if (op == "plant_set") begin
        fields = $fscanf(fd, "%s %f", name, reals[0]);
        case (name)
          "signal":     u_qd.u_plant.signal = reals[0];
          "background": u_qd.u_plant.background = reals[0];
          "electronic": u_qd.u_plant.electronic = reals[0];
          "shot":       u_qd.u_plant.shot = reals[0] != 0.0;
          "window":     u_qd.u_plant.window = reals[0];
          "dac_offset": begin
            u_qd.u_plant.dac_offset = reals[0] != 0.0;
            u_measure.dac_offset    = reals[0] != 0.0;
          end
          default:      tb_error($sformatf("unknown plant setting %s", name));
        endcase
      end else if (op == "half_record") begin
        fields = $fscanf(fd, "%d", limit);
        half_record(limit);
      end else if (op == "sink_seed") begin
        fields = $fscanf(fd, "%d", value);
        u_sink.set_seed(value[31:0]);
      end else if (op == "ready") begin
        fields = $fscanf(fd, "%d", value);
        u_sink.set_ready(int'(value));
      end else if (op == "hold") begin
        fields = $fscanf(fd, "%d", value);
        u_sink.set_hold(value != 0);
      end else if (op == "check_rate") begin
        fields = $fscanf(fd, "%d %d", count, value);
        u_axil.read(FREG_CNT_BASE + 12'h00C, data);
        u_axil.read(FREG_CNT_BASE, mask);
        u_measure.check_rate(int'(count), value, longint'(data), longint'(mask));
      end else if (op == "check_latency") begin
        fields = $fscanf(fd, "%d", value);
        last_cycles.delete();
        foreach (u_qd.updates[i]) last_cycles.push_back(u_qd.updates[i].last_cycle);
        u_measure.check_latency(last_cycles, int'(value));
      end else if (op == "check_ratio") begin
        fields = $fscanf(fd, "%f %d", reals[0], value);
        sums.delete();
        foreach (u_qd.updates[i]) sums.push_back(u_qd.updates[i].sums);
        u_measure.check_ratio(sums, reals[0], value);
      end else if (op == "check_rejection") begin
        fields = $fscanf(fd, "%s %d %f %f %d %d %f", name, args[0], reals[0], reals[1], value,
                         count, reals[2]);
        check_rejection(name, args[0], reals[0], reals[1], value, count, reals[2]);
      end else if (op == "check_limit_cycle") begin
        fields = $fscanf(fd, "%s %d %d", name, args[0], args[1]);
        u_measure.check_limit_cycle(name, args[0], args[1]);
      end else if (op == "check_antiwindup") begin
        fields = $fscanf(fd, "%d %d %d %d %d %d", value, args[0], args[1], args[2], args[3], args[4]);
        u_measure.check_antiwindup(value, args[0], args[1], args[2], args[3], args[4]);
      end else if (op == "check_acquisition") begin
        fields = $fscanf(
            fd,
            "%s %d %d %d %d %d %d %d %d %d %d %d",
            name,
            args[0],
            args[1],
            args[2],
            args[3],
            args[4],
            args[5],
            args[6],
            args[7],
            args[8],
            args[9],
            args[10]
        );
        u_measure.check_acquisition(name, args[0], args[1], args[2], args[3], args[4], args[5],
                                    args[6], args[7], args[8], args[9], args[10]);
      end else if (op == "finish") begin
        fields = $fscanf(fd, "%d", value);
        finish_run(value);
        break;
      end else begin
        tb_error($sformatf("unknown command '%s'", op));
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
    u_trace.close_files(cycle - 1);
    u_qd.u_plant.close_log();
    if (u_measure.result_fd != 0) $fclose(u_measure.result_fd);
    total = errors + u_axil.errors + u_qd.errors + u_qd.plant_errors + u_measure.errors +
            int'(timed_out);
    $display("MEASURE cycles %0d samples %0d writes %0d beats %0d stalled cycles %0d", cycle,
             u_trace.samples_logged, u_trace.writes_logged, u_trace.beats_logged,
             u_sink.stall_cycles);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d testbench, %0d bus, %0d driver, %0d plant, %0d measure%s", errors,
               u_axil.errors, u_qd.errors, u_qd.plant_errors, u_measure.errors,
               timed_out ? ", watchdog" : "");
      $fatal(1, "TEST FAILED");
    end
  endtask

  initial begin
    string trace_path;
    string observed_path;
    string path;
    int unsigned seed;
    errors = 0;
    if ($value$plusargs("sink_seed=%d", seed)) u_sink.set_seed(seed);
    if ($value$plusargs("result=%s", path)) u_measure.result_fd = $fopen(path, "w");
    if (!$value$plusargs("trace=%s", trace_path)) tb_error("+trace= not given");
    if (!$value$plusargs("observed=%s", observed_path)) tb_error("+observed= not given");
    if (!u_trace.open_files(trace_path, observed_path)) tb_error("cannot open the trace files");
    hard_reset(8);
    if ($value$plusargs("cmd=%s", path)) run_commands(path);
    else tb_error("+cmd= not given");
    final_report(1'b0);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(tlm_tvalid || fsm_valid || off_valid || irq))
  else $error("outputs active in reset");
  a_fsm_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_valid |=> !fsm_valid)
  else $error("o_fsm_valid longer than one cycle");
  a_off_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) off_valid |=> !off_valid)
  else $error("o_off_valid longer than one cycle");
  a_off_after_fsm :
  assert property (@(posedge clk) disable iff (!rst_n) off_valid |-> $past(fsm_valid, 2))
  else $error("o_off_valid without o_fsm_valid two cycles before");
  a_fsm_words_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !fsm_valid && $past(
      rst_n
  ) |-> $stable(
      {fsm_x, fsm_y}
  ))
  else $error("drive words changed between pulses");
  a_off_words_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !off_valid && $past(
      rst_n
  ) |-> $stable(
      {off_x, off_y}
  ))
  else $error("offload words changed between pulses");

endmodule
