// =============================================================================
// cpd_fpc_mode_tb.sv : smoke bench of the mode and output units
// =============================================================================

`timescale 1ns / 1ps

module cpd_fpc_mode_tb;
  import cpd_fpc_pkg::*;

  localparam int TICK_GAP = 70;

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  fpc_cfg_t                                 cfg;
  logic                                     tick_valid = 1'b0;
  fpc_tick_t                                tick = '0;
  fpc_cent_t                                cent = '0;
  logic                                     req_valid = 1'b0;
  fpc_mode_e                                req_mode = MODE_IDLE;
  logic                                     req_taken;
  logic       [  NUM_AXES-1:0][DRIVE_W-1:0] open_drive = '0;
  logic                                     srst_clear = 1'b0;
  logic                                     busy;
  logic                                     take_set;
  logic                                     plan_valid;
  fpc_plan_t                                plan;
  fpc_mode_e                                mode;
  logic                                     hold_los;
  logic                                     acq;
  logic                                     los;
  logic                                     scan_fail;

  logic                                     drive_valid = 1'b0;
  fpc_drive_t                               drive = '0;
  logic                                     fsm_valid;
  logic       [   DRIVE_W-1:0]              fsm_x;
  logic       [   DRIVE_W-1:0]              fsm_y;
  logic                                     off_valid;
  logic       [   DRIVE_W-1:0]              off_x;
  logic       [   DRIVE_W-1:0]              off_y;
  logic                                     tvalid;
  logic                                     tready = 1'b1;
  logic       [TLM_DATA_W-1:0]              tdata;
  logic                                     tlast;
  logic                                     tlm_drop;

  int                                       errors = 0;
  longint                                   cycle = 0;

  always #1.5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  cpd_fpc_mode u_mode (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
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

  cpd_fpc_out u_out (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_drive_valid(drive_valid),
      .i_drive      (drive),
      .i_cent       (cent),
      .i_plan       (plan),
      .i_srst_clear (srst_clear),
      .o_fsm_valid  (fsm_valid),
      .o_fsm_x      (fsm_x),
      .o_fsm_y      (fsm_y),
      .o_off_valid  (off_valid),
      .o_off_x      (off_x),
      .o_off_y      (off_y),
      .o_tlm_tvalid (tvalid),
      .i_tlm_tready (tready),
      .o_tlm_tdata  (tdata),
      .o_tlm_tlast  (tlast),
      .o_tlm_drop   (tlm_drop)
  );

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Mode unit
  // ---------------------------------------------------------------------------
  // One tick with its centroid, returning the plan and events
  task automatic run_tick(input bit good, input bit dark, input bit take, output fpc_plan_t got,
                          output bit [2:0] events);
    @(negedge clk);
    tick_valid    = 1'b1;
    tick.take_set = take;
    @(negedge clk);
    tick_valid = 1'b0;
    tick       = '0;
    if (req_taken) req_valid = 1'b0;
    repeat (10) @(negedge clk);
    cent.dark    = dark;
    cent.timeout = 1'b0;
    cent.sigma   = good ? 30'd1000 : 30'd10;
    events       = '0;
    while (!plan_valid) begin
      @(negedge clk);
    end
    got    = plan;
    events = {acq, los, scan_fail};
    repeat (TICK_GAP - 24) @(negedge clk);
  endtask

  task automatic request(input fpc_mode_e m);
    @(negedge clk);
    req_valid = 1'b1;
    req_mode  = m;
  endtask

  // Independent spiral: legs of 1, 1, 2, 2, ... turning right, up, left, down
  function automatic void spiral_point(input int index, output int px, output int py);
    int x = 0;
    int y = 0;
    int dir = 0;
    int len = 1;
    int done = 0;
    int count = 0;
    while (count < index) begin
      case (dir)
        0: x++;
        1: y++;
        2: x--;
        default: y--;
      endcase
      count++;
      done++;
      if (done == len) begin
        done = 0;
        if (dir == 1 || dir == 3) len++;
        dir = (dir + 1) % 4;
      end
    end
    px = x;
    py = y;
  endfunction

  function automatic int sat16(input longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  task automatic check_scan(input fpc_plan_t got, input int index, input int step,
                            input string what);
    int px;
    int py;
    spiral_point(index, px, py);
    check(got.mode == MODE_SCAN && got.target == TARGET_GIVEN, {what, " mode"});
    check($signed(got.given[0]) == sat16(longint'($signed(cfg.scan_center[0])) + px * step
          ) && $signed(got.given[1]) == sat16(longint'($signed(cfg.scan_center[1])) + py * step),
          $sformatf(
          "%s point %0d (%0d,%0d) got (%0d,%0d)",
          what,
          index,
          px,
          py,
          int'($signed(
              got.given[0]
          )),
          int'($signed(
              got.given[1]
          ))
          ));
  endtask

  task automatic test_mode();
    fpc_plan_t got;
    bit [2:0] events;

    // Spiral of two rings, one tick a point, then restart
    cfg.scan_dwell   = 16'd1;
    cfg.scan_rings   = 6'd2;
    cfg.scan_step    = 16'd9000;
    cfg.scan_center  = {16'hFC18, 16'd1000};
    cfg.scan_restart = 1'b1;
    cfg.acq_n        = 8'd2;
    cfg.acq_thr      = 30'd256;
    request(MODE_SCAN);
    for (int index = 0; index < 47; index++) begin
      run_tick(1'b0, 1'b0, 1'b0, got, events);
      check_scan(got, index % 25, 9000, "spiral");
      check(events[0] == (index == 25), "scan fail");
    end

    // A commit of a new step in mid-spiral
    cfg.scan_step = 16'd37;
    run_tick(1'b0, 1'b0, 1'b1, got, events);
    check_scan(got, 22, 37, "rescale");
    check(got.took_set, "took_set");

    // Dwell of three, paused by an acquisition count
    cfg.scan_dwell = 16'd3;
    run_tick(1'b0, 1'b0, 1'b0, got, events);
    check_scan(got, 22, 37, "dwell 1");
    run_tick(1'b0, 1'b0, 1'b0, got, events);
    check_scan(got, 22, 37, "dwell 2");
    run_tick(1'b1, 1'b0, 1'b0, got, events);
    check_scan(got, 22, 37, "paused");
    run_tick(1'b0, 1'b0, 1'b0, got, events);
    check_scan(got, 23, 37, "third dwell tick");
    run_tick(1'b0, 1'b0, 1'b0, got, events);
    check_scan(got, 23, 37, "next point");

    // Acquisition, loss of signal, reacquisition with the law kept
    run_tick(1'b1, 1'b0, 1'b0, got, events);
    run_tick(1'b1, 1'b0, 1'b0, got, events);
    check(got.mode == MODE_TRACK && got.load && got.run && events[2], "acquired");
    cfg.los_n = 16'd2;
    run_tick(1'b0, 1'b1, 1'b0, got, events);
    check(got.mode == MODE_TRACK && !got.run && !got.load, "dark in track");
    run_tick(1'b0, 1'b1, 1'b0, got, events);
    check(got.mode == MODE_HOLD && got.target == TARGET_LAST && events[1] && hold_los, "lost");
    run_tick(1'b1, 1'b0, 1'b0, got, events);
    run_tick(1'b1, 1'b0, 1'b0, got, events);
    check(got.mode == MODE_TRACK && !got.load && got.run && events[2] && !hold_los, "kept law");

    // Requested hold times out to IDLE
    cfg.hold_max     = 16'd3;
    cfg.hold_to_scan = 1'b0;
    request(MODE_HOLD);
    run_tick(1'b0, 1'b0, 1'b0, got, events);
    check(got.mode == MODE_HOLD && !hold_los, "requested hold");
    run_tick(1'b1, 1'b0, 1'b0, got, events);
    run_tick(1'b0, 1'b0, 1'b0, got, events);
    check(got.mode == MODE_HOLD, "holding");
    run_tick(1'b0, 1'b0, 1'b0, got, events);
    check(got.mode == MODE_IDLE && got.given == cfg.park, "hold limit");

    // OPEN takes the value of the tick cycle
    open_drive = {16'd5, 16'd7};
    request(MODE_OPEN);
    run_tick(1'b0, 1'b0, 1'b0, got, events);
    check(got.mode == MODE_OPEN && got.given == {16'd5, 16'd7}, "open");

    // Spiral end without restart goes to IDLE
    cfg.scan_rings   = 6'd0;
    cfg.scan_dwell   = 16'd0;
    cfg.scan_restart = 1'b0;
    request(MODE_SCAN);
    run_tick(1'b0, 1'b0, 1'b0, got, events);
    check_scan(got, 0, 37, "ring 0");
    run_tick(1'b0, 1'b0, 1'b0, got, events);
    check(got.mode == MODE_IDLE && events[0], "spiral end to idle");
  endtask

  // ---------------------------------------------------------------------------
  // Output unit
  // ---------------------------------------------------------------------------
  longint off_ref[NUM_AXES];
  logic [2*TLM_DATA_W-1:0] sent[$];
  logic [2*TLM_DATA_W-1:0] written[$];
  int held = 0;
  int drops = 0;
  int beats = 0;
  int next_tick = 0;
  logic [TLM_DATA_W-1:0] first_beat;

  // Stream sink with the spec's drop rule as a reference count
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      if (!tlast) begin
        first_beat <= tdata;
      end else begin
        if (written.size() == 0) begin
          check(1'b0, "record without a write");
        end else begin
          check({tdata, first_beat} == written.pop_front(), "record data");
        end
        held--;
      end
    end
  end

  task automatic drive_tick(input int gap);
    int k;
    int dec;
    longint d[NUM_AXES];
    @(negedge clk);
    drive_valid = 1'b1;
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      drive.word[axis] = DRIVE_W'($urandom);
      d[axis] = longint'($signed(drive.word[axis]));
    end
    drive.ran = $urandom;
    k = cfg.off_k;
    dec = cfg.off_dec;
    @(negedge clk);
    drive_valid = 1'b0;
    check(fsm_valid && fsm_x == (drive.word[0] ^ {cfg.dac_offset, 15'd0}), "fsm word");
    @(negedge clk);
    @(negedge clk);
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      longint diff = d[axis] * 65536 - off_ref[axis];
      off_ref[axis] += (k == 0) ? diff : ((diff + (longint'(1) << (k - 1))) >>> k);
    end
    check(off_valid == (next_tick % (1 << dec) == 0), "offload valid");
    if (off_valid) begin
      check($signed(off_x) == ((off_ref[0] + 32768) >>> 16) && $signed(off_y
            ) == ((off_ref[1] + 32768) >>> 16), "offload word");
    end
    next_tick++;
    repeat (gap - 4) @(negedge clk);
  endtask

  // Reference of the record writes at t + 60, before the stream edge
  always @(posedge clk) begin
    if (rst_n && u_out.tlm_write_r) begin
      if (held == TLM_RECORDS) begin
        drops++;
        check(tlm_drop, "drop expected");
      end else begin
        written.push_back(u_out.record_r);
        held++;
        check(!tlm_drop, "drop unexpected");
      end
    end
  end

  task automatic test_out();
    cfg.tlm_en  = 1'b1;
    cfg.tlm_dec = 4'd0;
    for (int index = 0; index < 400; index++) begin
      cfg.off_k = OFF_K_W'($urandom_range(0, 15));
      cfg.off_dec = OFF_DEC_W'($urandom_range(0, 2));
      cfg.dac_offset = $urandom;
      tready = (index < 100) ? ($urandom_range(0, 3) != 0) : (index < 200) ? 1'b0 : $urandom;
      drive_tick(70);
      if (index == 150) begin
        // Soft reset under a stall keeps only the presented record
        @(negedge clk);
        srst_clear = 1'b1;
        @(negedge clk);
        srst_clear = 1'b0;
        if (tvalid) begin
          written = written[0:0];
          held    = 1;
        end else begin
          written = {};
          held    = 0;
        end
      end
    end
    tready = 1'b1;
    repeat (40) @(negedge clk);
    check(written.size() == 0 && !tvalid, "stream drained");
    check(drops > 0, "drops seen");
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    cfg = '0;
    cfg.acq_thr = 30'd256;
    cfg.acq_n = 8'd1;
    cfg.los_n = 16'd1;
    off_ref = '{default: 0};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      test_mode();
      test_out();
    join
    $display("%s: %0d errors, %0d drops", errors == 0 ? "PASS" : "FAIL", errors, drops);
    $finish;
  end

endmodule
