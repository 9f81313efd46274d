// =============================================================================
// tb_law.sv : cpd_fpc_law unit testbench against the reference
// =============================================================================

module tb_law;

  timeunit 1ns; timeprecision 1ps;

  import cpd_fpc_pkg::*;

  localparam int LAW_LATENCY = STEP_DRIVE - STEP_LAW;
  localparam int WATCHDOG = 4 * LAW_LATENCY;

  // ---------------------------------------------------------------------------
  // Clock and design
  // ---------------------------------------------------------------------------
  logic       clk;
  logic       rst_n;
  fpc_cfg_t   cfg;
  logic       plan_valid;
  fpc_plan_t  plan;
  fpc_cent_t  cent;
  logic       srst_clear;
  logic       drive_valid;
  fpc_drive_t drive;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  cpd_fpc_law u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_plan_valid (plan_valid),
      .i_plan       (plan),
      .i_cent       (cent),
      .i_srst_clear (srst_clear),
      .o_drive_valid(drive_valid),
      .o_drive      (drive)
  );

  // ---------------------------------------------------------------------------
  // Monitor: latency, single result per plan, held result
  // ---------------------------------------------------------------------------
  longint     cycle;
  longint     plan_cycle;
  bit         waiting;
  bit         got_drive;
  int         errors;
  fpc_drive_t drive_seen;
  logic       rst_seen_n;

  initial begin
    cycle      = 0;
    waiting    = 1'b0;
    got_drive  = 1'b0;
    errors     = 0;
    rst_seen_n = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_seen_n <= rst_n;
    if (rst_n && plan_valid) begin
      plan_cycle <= cycle;
    end
    if (rst_n && drive_valid) begin
      if (!waiting || cycle != plan_cycle + LAW_LATENCY) begin
        $display("tb_law: ERROR drive at cycle %0d, plan at %0d", cycle, plan_cycle);
        errors++;
      end
      got_drive <= 1'b1;
    end else if (rst_n && rst_seen_n && drive != drive_seen) begin
      $display("tb_law: ERROR result changed without o_drive_valid at cycle %0d", cycle);
      errors++;
    end
    drive_seen <= drive;
  end

  // ---------------------------------------------------------------------------
  // Stimulus file
  // ---------------------------------------------------------------------------
  int fd;
  int ticks;

  task automatic fail(input string text);
    $display("tb_law: FAIL %s", text);
    $fatal(1);
  endtask

  task automatic read_cfg();
    logic [15:0] sp_x, sp_y, int_db, lo_x, hi_x, lo_y, hi_y, slew;
    logic [23:0] m00, m01, m10, m11;
    if ($fscanf(
            fd,
            " %h %h %h %h %h %h %h %h %h %h %h %h",
            sp_x,
            sp_y,
            m00,
            m01,
            m10,
            m11,
            int_db,
            lo_x,
            hi_x,
            lo_y,
            hi_y,
            slew
        ) != 12) begin
      fail("bad loop set line");
    end
    cfg.setpoint[0]  = sp_x;
    cfg.setpoint[1]  = sp_y;
    cfg.matrix[0][0] = m00;
    cfg.matrix[0][1] = m01;
    cfg.matrix[1][0] = m10;
    cfg.matrix[1][1] = m11;
    cfg.int_db       = int_db;
    cfg.limit[0].lo  = lo_x;
    cfg.limit[0].hi  = hi_x;
    cfg.limit[1].lo  = lo_y;
    cfg.limit[1].hi  = hi_y;
    cfg.slew         = slew;
    // Fields the law does not read change with every set
    cfg.spu          = SPU_W'($urandom);
    cfg.sig_min      = SIGMA_W'($urandom);
    cfg.park         = {$urandom, $urandom};
    cfg.scan_center  = {$urandom, $urandom};
    cfg.tlm_en       = 1'($urandom);
  endtask

  task automatic read_section();
    int axis, sect, shift, bypass, integ;
    logic [23:0] b0, b1, b2, a1, a2;
    if ($fscanf(
            fd,
            " %d %d %d %d %d %h %h %h %h %h",
            axis,
            sect,
            shift,
            bypass,
            integ,
            b0,
            b1,
            b2,
            a1,
            a2
        ) != 10) begin
      fail("bad section line");
    end
    cfg.sect[axis][sect].shift  = SHIFT_W'(shift);
    cfg.sect[axis][sect].bypass = 1'(bypass);
    cfg.sect[axis][sect].integ  = 1'(integ);
    cfg.coef[axis][sect].b0     = b0;
    cfg.coef[axis][sect].b1     = b1;
    cfg.coef[axis][sect].b2     = b2;
    cfg.coef[axis][sect].a1     = a1;
    cfg.coef[axis][sect].a2     = a2;
  endtask

  task automatic run_tick();
    int gap, run, load, target, ran, over_x, over_y, under_x, under_y;
    logic [15:0] ex, ey, given_x, given_y, word_x, word_y;
    logic [16:0] err_x, err_y;
    int waited;
    if ($fscanf(
            fd,
            " %d %h %h %d %d %d %h %h %h %h %d %d %d %d %d %h %h",
            gap,
            ex,
            ey,
            run,
            load,
            target,
            given_x,
            given_y,
            word_x,
            word_y,
            over_x,
            over_y,
            under_x,
            under_y,
            ran,
            err_x,
            err_y
        ) != 17) begin
      fail("bad tick line");
    end
    repeat (gap) @(negedge clk);

    // Plan and centroid, held until the next plan
    cent.ex       = ex;
    cent.ey       = ey;
    cent.sigma    = SIGMA_W'($urandom);
    cent.dark     = 1'($urandom);
    cent.timeout  = 1'($urandom);
    plan.run      = 1'(run);
    plan.load     = 1'(load);
    plan.target   = fpc_target_e'(target);
    plan.given[0] = given_x;
    plan.given[1] = given_y;
    plan.mode     = fpc_mode_e'($urandom_range(4));
    plan.took_set = 1'($urandom);
    plan_valid    = 1'b1;
    waiting       = 1'b1;
    got_drive     = 1'b0;
    @(negedge clk);
    plan_valid = 1'b0;

    waited = 0;
    while (!got_drive) begin
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG) begin
        fail($sformatf("no drive words for tick %0d", ticks));
      end
    end
    waiting = 1'b0;

    if (drive.word[0] !== word_x || drive.word[1] !== word_y
        || drive.over_hi !== 2'({over_y != 0, over_x != 0})
        || drive.under_lo !== 2'({under_y != 0, under_x != 0})
        || drive.ran !== 1'(ran)
        || (ran != 0 && (drive.err[0] !== err_x || drive.err[1] !== err_y))) begin
      $display("tb_law: ERROR tick %0d: word %h %h over %b under %b ran %b err %h %h", ticks,
               drive.word[0], drive.word[1], drive.over_hi, drive.under_lo, drive.ran,
               drive.err[0], drive.err[1]);
      $display("tb_law:        expected  %h %h over %b%b under %b%b ran %0d err %h %h", word_x,
               word_y, over_y != 0, over_x != 0, under_y != 0, under_x != 0, ran, err_x, err_y);
      errors++;
    end
    ticks++;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    byte   command;
    int    expected;

    if (!$value$plusargs("stim=%s", path)) begin
      fail("no +stim file");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
    end

    cfg        = '0;
    plan       = '0;
    cent       = '0;
    plan_valid = 1'b0;
    srst_clear = 1'b0;
    rst_n      = 1'b0;
    ticks      = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      if ($fscanf(fd, " %c", command) != 1) begin
        fail("stimulus ends without its count");
      end
      case (command)
        "C": read_cfg();
        "S": read_section();
        "T": run_tick();
        "Z": begin
          @(negedge clk);
          srst_clear = 1'b1;
          @(negedge clk);
          srst_clear = 1'b0;
        end
        "R": begin
          @(negedge clk);
          rst_n = 1'b0;
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
        end
        "E": begin
          if ($fscanf(fd, " %d", expected) != 1 || expected != ticks) begin
            fail($sformatf("%0d ticks run, count line does not match", ticks));
          end
          repeat (LAW_LATENCY + 2) @(negedge clk);
          if (errors != 0) begin
            fail($sformatf("%0d errors in %0d ticks", errors, ticks));
          end
          $display("tb_law: PASS %0d ticks", ticks);
          $finish;
        end
        default: fail($sformatf("unknown line '%c'", command));
      endcase
    end
  end

endmodule
