// =============================================================================
// cpd_fpc_regs_tb.sv : controller register unit testbench
// =============================================================================

module cpd_fpc_regs_tb;
  import cpd_fpc_pkg::*;

  // ---------------------------------------------------------------------------
  // Expected register map
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] fields;
  } loop_reg_t;

  // Address, reset value and field bits of every loop set register
  localparam loop_reg_t LOOP_REGS[25] = '{
      '{12'h100, 32'h0000_0000, 32'h0000_0FFF},
      '{12'h104, 32'h0001_0000, 32'h00FF_FFFF},
      '{12'h108, 32'h0000_0000, 32'h0FFF_FFFF},
      '{12'h10C, 32'h0000_0000, 32'h0FFF_FFFF},
      '{12'h110, 32'h0000_0000, 32'h0FFF_FFFF},
      '{12'h114, 32'h0000_0000, 32'h0FFF_FFFF},
      '{12'h118, 32'h0000_0010, 32'h3FFF_FFFF},
      '{12'h11C, 32'h0000_0100, 32'h3FFF_FFFF},
      '{12'h120, 32'h0000_0000, 32'hFFFF_FFFF},
      '{12'h124, 32'h0000_0000, 32'h00FF_FFFF},
      '{12'h128, 32'h0000_0000, 32'h00FF_FFFF},
      '{12'h12C, 32'h0000_0000, 32'h00FF_FFFF},
      '{12'h130, 32'h0000_0000, 32'h00FF_FFFF},
      '{12'h134, 32'h0000_0000, 32'h0000_FFFF},
      '{12'h138, 32'h0000_0000, 32'h1F1F_FF01},
      '{12'h13C, 32'h7FFF_8000, 32'hFFFF_FFFF},
      '{12'h140, 32'h7FFF_8000, 32'hFFFF_FFFF},
      '{12'h144, 32'h0000_FFFF, 32'h0000_FFFF},
      '{12'h148, 32'h0000_0000, 32'hFFFF_FFFF},
      '{12'h14C, 32'h0000_0000, 32'hFFFF_FFFF},
      '{12'h150, 32'h0000_0000, 32'h033F_FFFF},
      '{12'h154, 32'h0001_0001, 32'h00FF_FFFF},
      '{12'h158, 32'h0000_0001, 32'hFFFF_FFFF},
      '{12'h15C, 32'h0808_0808, 32'h1F1F_1F1F},
      '{12'h160, 32'h0808_0808, 32'h1F1F_1F1F}
  };

  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_MODE = 12'h00C;
  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_MASK = 12'h014;
  localparam logic [11:0] A_CNT_TICK = 12'h040;
  localparam logic [11:0] A_STAT_MSX = 12'h070;
  localparam logic [11:0] A_STAT_MSY = 12'h074;
  localparam logic [11:0] A_STAT_SEQ = 12'h078;
  localparam logic [11:0] A_SPU = 12'h100;
  localparam logic [11:0] A_TICK_TO = 12'h104;
  localparam logic [11:0] A_SIG_MIN = 12'h118;
  localparam logic [11:0] A_OUT_CFG = 12'h138;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------
  logic                             clk = 1'b0;
  logic                             rst_n;
  logic                             wr_en;
  logic       [         11:0]       wr_addr;
  logic       [         31:0]       wr_data;
  logic       [          3:0]       wr_strb;
  logic                             wr_err;
  logic                             rd_en;
  logic       [         11:0]       rd_addr;
  logic       [         31:0]       rd_data;
  logic                             rd_err;
  fpc_cfg_t                         cfg;
  logic                             pend_valid;
  logic       [    SPU_W-1:0]       pend_spu;
  logic       [TICK_TO_W-1:0]       pend_tick_to;
  logic                             take_set;
  logic                             req_valid;
  fpc_mode_e                        req_mode;
  logic                             req_taken;
  logic       [ NUM_AXES-1:0][15:0] open_drive;
  logic                             srst_hold;
  logic                             srst_clear;
  logic                             busy;
  fpc_event_t                       events;
  fpc_cent_t                        cent;
  logic                             drive_valid;
  fpc_drive_t                       drive;
  logic                             irq;

  always #5 clk = !clk;

  cpd_fpc_regs u_regs (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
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
      .i_mode        (MODE_TRACK),
      .i_hold_los    (1'b1),
      .o_srst_hold   (srst_hold),
      .o_srst_clear  (srst_clear),
      .i_busy        (busy),
      .i_events      (events),
      .i_cent        (cent),
      .i_drive_valid (drive_valid),
      .i_drive       (drive),
      .o_irq         (irq)
  );

  // ---------------------------------------------------------------------------
  // Bus tasks
  // ---------------------------------------------------------------------------
  // Inputs change on the falling edge, and the bus outputs are sampled just
  // before the rising edge that ends the access.
  int errors = 0;

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic idle();
    wr_en = 1'b0;
    rd_en = 1'b0;
    take_set = 1'b0;
    req_taken = 1'b0;
    drive_valid = 1'b0;
    events = '0;
  endtask

  task automatic step(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input logic err = 1'b0);
    wr_en   = 1'b1;
    wr_addr = addr;
    wr_data = data;
    wr_strb = strb;
    #4;
    check(wr_err == err, $sformatf("write 0x%03h response %0d", addr, wr_err));
    step();
    wr_en = 1'b0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, input logic err = 1'b0);
    rd_en   = 1'b1;
    rd_addr = addr;
    #4;
    data = rd_data;
    check(rd_err == err, $sformatf("read 0x%03h response %0d", addr, rd_err));
    if (err) begin
      check(rd_data == '0, $sformatf("read 0x%03h of an unmapped word not zero", addr));
    end
    step();
    rd_en = 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] data;
    read(addr, data);
    check(data == value, $sformatf("read 0x%03h gives 0x%08h, expected 0x%08h", addr, data, value));
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic test_map();
    logic [31:0] data;
    logic [31:0] value;
    expect_read(12'h000, 32'h4650_4331);
    expect_read(12'h004, 32'h0001_0000);
    foreach (LOOP_REGS[r]) expect_read(LOOP_REGS[r].addr, LOOP_REGS[r].reset);
    for (int c = 0; c < 9; c++) expect_read(A_CNT_TICK + 12'(4 * c), '0);

    // Unmapped words
    read(12'h02C, data, 1'b1);
    read(12'h064, data, 1'b1);
    read(12'h07C, data, 1'b1);
    read(12'h164, data, 1'b1);
    read(12'h214, data, 1'b1);
    read(12'h21C, data, 1'b1);
    read(12'h300, data, 1'b1);
    read(12'hFFC, data, 1'b1);
    write(12'h02C, '1, 4'hF, 1'b1);
    write(12'h2F4, '1, 4'hF, 1'b1);

    // Read-only words ignore writes
    write(12'h000, 32'h1234_5678);
    expect_read(12'h000, 32'h4650_4331);
    write(A_CNT_TICK, 32'h1234_5678);
    expect_read(A_CNT_TICK, '0);

    // Every field bit, written all ones then by bytes
    foreach (LOOP_REGS[r]) begin
      write(LOOP_REGS[r].addr, '1);
      expect_read(LOOP_REGS[r].addr, LOOP_REGS[r].fields);
      write(LOOP_REGS[r].addr, 32'hA5C3_5A3C, 4'b0101);
      value = ((32'hA5C3_5A3C & 32'h00FF_00FF) | (LOOP_REGS[r].fields & 32'hFF00_FF00))
              & LOOP_REGS[r].fields;
      if (LOOP_REGS[r].addr == A_TICK_TO && value[23:0] < 128) value = 128;
      if (LOOP_REGS[r].addr == A_SIG_MIN && value[29:0] < 16) value = 16;
      expect_read(LOOP_REGS[r].addr, value);
    end

    // Floors
    write(A_TICK_TO, 32'd127);
    expect_read(A_TICK_TO, 32'd128);
    write(A_TICK_TO, 32'd129);
    expect_read(A_TICK_TO, 32'd129);
    write(A_SIG_MIN, 32'd0);
    expect_read(A_SIG_MIN, 32'd16);
    write(A_SIG_MIN, 32'h4000_0000);
    expect_read(A_SIG_MIN, 32'd16);

    // Coefficients
    for (int a = 0; a < 2; a++) begin
      for (int s = 0; s < 4; s++) begin
        for (int c = 0; c < 5; c++) begin
          write(12'h200 + 12'(128 * a + 32 * s + 4 * c), 32'hFF00_0000 | 32'(100 * a + 10 * s + c));
        end
      end
    end
    for (int a = 0; a < 2; a++) begin
      for (int s = 0; s < 4; s++) begin
        for (int c = 0; c < 5; c++) begin
          expect_read(12'h200 + 12'(128 * a + 32 * s + 4 * c), 32'(100 * a + 10 * s + c));
        end
      end
    end
  endtask

  task automatic test_commit();
    logic [31:0] data;
    write(A_SPU, 32'd63);
    write(A_OUT_CFG, 32'h1000_0000);
    check(!pend_valid && (cfg.spu == '0), "shadow write reached the pending or active set");

    // Commit at h, pending from h+1
    wr_en   = 1'b1;
    wr_addr = A_CTRL;
    wr_data = 32'h1;
    wr_strb = 4'h1;
    step();
    wr_en = 1'b0;
    check(pend_valid && (pend_spu == 12'd63), "commit not pending in the next cycle");
    expect_read(A_STATUS, 32'h0001_0000);

    // A shadow write no longer reaches the pending set
    write(A_SPU, 32'd7);
    check(pend_spu == 12'd63, "pending set followed the shadow set");

    // A second commit is refused
    write(A_CTRL, 32'h1, 4'h1);
    check(pend_spu == 12'd63, "refused commit changed the pending set");
    expect_read(A_STATUS, 32'h0001_0080);

    // A commit in the cycle of the take is refused too
    take_set = 1'b1;
    wr_en    = 1'b1;
    wr_addr  = A_CTRL;
    wr_data  = 32'h1;
    wr_strb  = 4'h1;
    step();
    take_set = 1'b0;
    wr_en    = 1'b0;
    check(!pend_valid && (cfg.spu == 12'd63) && (cfg.stat_w == 5'd16), "take did not activate");
    expect_read(A_STATUS, 32'h0000_00C0);

    // Clear both, then a commit is accepted again
    write(A_STATUS, 32'hC0, 4'h1);
    expect_read(A_STATUS, 32'h0);
    write(A_CTRL, 32'h1, 4'h1);
    check(pend_valid && (pend_spu == 12'd7), "commit after the take not accepted");
    take_set = 1'b1;
    step();
    take_set = 1'b0;
    check(cfg.spu == 12'd7, "second take did not activate");
    write(A_STATUS, 32'hFF, 4'h1);

    // A commit with byte 0 not strobed does nothing
    write(A_CTRL, 32'h1, 4'hE);
    check(!pend_valid, "commit acted without its byte strobe");
    read(A_CTRL, data);
    check(data == 32'h0, "CTRL reads nonzero");
  endtask

  task automatic test_mode();
    write(A_MODE, 32'd5, 4'h1, 1'b1);
    check(!req_valid, "illegal mode code requested");
    write(A_MODE, 32'd2);
    check(req_valid && (req_mode == MODE_SCAN), "mode request not pending");
    expect_read(A_MODE, 32'h0000_0033);
    write(A_MODE, 32'd4);
    check(req_valid && (req_mode == MODE_HOLD), "later request did not replace the first");
    req_taken = 1'b1;
    step();
    req_taken = 1'b0;
    check(!req_valid, "request not cleared when taken");

    // A write meeting the take stays pending
    req_taken = 1'b1;
    write(A_MODE, 32'd1);
    req_taken = 1'b0;
    check(req_valid && (req_mode == MODE_OPEN), "request written with the take was lost");
    req_taken = 1'b1;
    step();
    req_taken = 1'b0;
  endtask

  task automatic test_status();
    // Set wins over a clear of the same bit
    events.acq = 1'b1;
    write(A_STATUS, 32'h01, 4'h1);
    events.acq = 1'b0;
    expect_read(A_STATUS, 32'h01);
    write(A_STATUS, 32'h01, 4'h1);
    expect_read(A_STATUS, 32'h00);

    // Interrupt one cycle after the status bit
    write(A_IRQ_MASK, 32'h20, 4'h1);
    events.limit = 1'b1;
    step();
    events.limit = 1'b0;
    check(!irq, "interrupt in the cycle the status bit rises");
    step();
    check(irq, "interrupt missing a cycle after the status bit");
    write(A_STATUS, 32'h20, 4'h1);
    check(irq, "interrupt fell with the status bit");
    step();
    check(!irq, "interrupt not cleared");
    write(A_IRQ_MASK, 32'h00, 4'h1);
  endtask

  task automatic test_counters();
    write(A_CTRL, 32'h4, 4'h1);

    // Every counter from its own event
    events = '{
        tick: 1,
        dark: 1,
        timeout: 1,
        overrun: 1,
        tlm_drop: 1,
        limit: 1,
        acq: 1,
        los: 1,
        scan_fail: 1
    };
    step(3);
    events = '0;
    for (int c = 0; c < 9; c++) expect_read(A_CNT_TICK + 12'(4 * c), 32'd3);
    events.overrun = 1'b1;
    step();
    events = '0;
    expect_read(A_CNT_TICK + 12'h00C, 32'd4);
    expect_read(A_CNT_TICK, 32'd3);


    // A clear drops an event in its own cycle
    events.tick = 1'b1;
    write(A_CTRL, 32'h4, 4'h1);
    events = '0;
    for (int c = 0; c < 9; c++) expect_read(A_CNT_TICK + 12'(4 * c), 32'd0);
    write(A_STATUS, 32'hFF, 4'h1);
  endtask

  task automatic test_srst();
    logic [31:0] data;
    busy = 1'b1;
    write(A_CTRL, 32'h2, 4'h1);
    check(srst_hold && !srst_clear, "soft reset not held after the write");
    expect_read(A_STATUS, 32'h0002_0000);
    read(A_CTRL, data);
    check(data == 32'h2, "CTRL.SRST not read back while the soft reset lasts");
    write(A_CTRL, 32'h2, 4'h1);
    step(3);
    busy = 1'b0;
    #4;
    check(srst_hold && srst_clear, "soft reset not ended in the first idle cycle");
    step();
    check(!srst_hold && !srst_clear, "soft reset lasted past its idle cycle");

    // Engine idle already: one cycle of hold
    write(A_CTRL, 32'h2, 4'h1);
    #4;
    check(srst_hold && srst_clear, "idle soft reset did not last exactly one cycle");
    step();
    check(!srst_hold, "idle soft reset too long");

    // A pending request is cleared, a pending set is kept
    write(A_MODE, 32'd3);
    write(A_CTRL, 32'h3, 4'h1);
    check(pend_valid && srst_hold, "commit with the soft reset not taken");
    step();
    check(!req_valid && pend_valid, "soft reset cleared the set or kept the request");
    take_set = 1'b1;
    step();
    take_set = 1'b0;
  endtask

  task automatic law_update(input int ex, input int ey);
    drive_valid  = 1'b1;
    drive.ran    = 1'b1;
    drive.err[0] = 17'(ex);
    drive.err[1] = 17'(ey);
    step();
    drive_valid = 1'b0;
    step(62);
  endtask

  task automatic test_stats();
    // Windows of two updates
    write(A_OUT_CFG, 32'h0100_0000);
    write(A_CTRL, 32'h1, 4'h1);
    take_set = 1'b1;
    step();
    take_set = 1'b0;
    write(A_STATUS, 32'hFF, 4'h1);

    law_update(-65536, 3);
    expect_read(A_STAT_SEQ, 32'd0);
    law_update(-65536, -5);
    expect_read(A_STAT_MSX, 32'hFFFF_FFFF);
    expect_read(A_STAT_MSY, 32'd17);
    expect_read(A_STAT_SEQ, 32'd1);

    // Values latched by cycle t + 63, four cycles after the drive words
    drive_valid  = 1'b1;
    drive.err[0] = 17'd1000;
    drive.err[1] = 17'd0;
    step();
    drive_valid  = 1'b0;
    drive.err[0] = 17'd2000;
    step(60);
    law_update(2000, 2);
    expect_read(A_STAT_MSX, 32'd2_500_000);
    expect_read(A_STAT_MSY, 32'd2);
    expect_read(A_STAT_SEQ, 32'd2);

    // A change of the active set restarts the window
    law_update(10, 10);
    write(A_CTRL, 32'h1, 4'h1);
    step();
    take_set = 1'b1;
    step();
    take_set = 1'b0;
    law_update(4, 4);
    expect_read(A_STAT_SEQ, 32'd2);

    // The window's last update is read back in cycle t + 63
    drive_valid  = 1'b1;
    drive.err[0] = 17'd6;
    drive.err[1] = 17'd6;
    step();
    drive_valid = 1'b0;
    step(3);
    expect_read(A_STAT_MSX, 32'd26);
    expect_read(A_STAT_SEQ, 32'd3);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    idle();
    busy    = 1'b0;
    cent    = '0;
    drive   = '0;
    wr_addr = '0;
    wr_data = '0;
    wr_strb = '0;
    rd_addr = '0;
    rst_n   = 1'b0;
    step(3);
    rst_n = 1'b1;
    check(!irq && !pend_valid && !req_valid && !srst_hold, "outputs not idle after reset");
    test_map();
    rst_n = 1'b0;
    step();
    rst_n = 1'b1;
    test_commit();
    test_mode();
    test_status();
    test_counters();
    test_srst();
    test_stats();
    step(2);
    if (errors == 0) begin
      $display("PASS regs");
      $finish;
    end else begin
      $fatal(1, "FAIL regs: %0d errors", errors);
    end
  end

  initial begin
    #10ms;
    $fatal(1, "FAIL: timeout");
  end

endmodule
