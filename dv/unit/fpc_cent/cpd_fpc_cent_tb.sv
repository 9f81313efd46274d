// =============================================================================
// cpd_fpc_cent_tb.sv : cpd_fpc_cent against the centroid reference
// =============================================================================

module cpd_fpc_cent_tb;
  import cpd_fpc_pkg::*;

  localparam int LAST_STEP = STEP_CENT_DONE;
  localparam real ACCURACY_LSB = 2.0;
  localparam int WATCHDOG = 1_000_000;

  logic      clk;
  logic      rst_n;
  fpc_cfg_t  cfg;
  logic      tick_valid;
  fpc_tick_t tick;
  logic      cent_valid;
  fpc_cent_t cent;

  cpd_fpc_cent u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_tick_valid(tick_valid),
      .i_tick      (tick),
      .o_valid     (cent_valid),
      .o_cent      (cent)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Results against the reference
  // ---------------------------------------------------------------------------
  int               errors;
  int               checked;
  int               expected_file;
  int               cycle;
  int               tick_cycle;
  int               results_of_tick;
  real              worst;
  fpc_cent_t        held;

  logic      [31:0] exp_timeout;
  logic      [31:0] exp_dark;
  logic      [31:0] exp_sigma;
  logic      [15:0] exp_ex;
  logic      [15:0] exp_ey;
  real              exact_x;
  real              exact_y;

  function automatic real distance(input logic signed [RATIO_W-1:0] value, input real target);
    real difference;
    difference = real'(value) - target;
    return difference < 0.0 ? -difference : difference;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && tick_valid) begin
      tick_cycle      <= cycle;
      results_of_tick <= 0;
    end
    if (rst_n && cent_valid) begin
      results_of_tick <= results_of_tick + 1;
      if (results_of_tick != 0) begin
        $display("FAIL: result %0d is a second result of its tick", checked);
        errors++;
      end
      if (cycle - tick_cycle > LAST_STEP) begin
        $display("FAIL: result %0d at step %0d", checked, cycle - tick_cycle);
        errors++;
      end
      if ($fscanf(
              expected_file,
              "%h %h %h %h %h %f %f\n",
              exp_timeout,
              exp_dark,
              exp_sigma,
              exp_ex,
              exp_ey,
              exact_x,
              exact_y
          ) != 7) begin
        $display("FAIL: result %0d has no expected value", checked);
        errors++;
      end else begin
        if (cent.timeout !== exp_timeout[0] || cent.dark !== exp_dark[0] ||
            cent.sigma !== exp_sigma[SIGMA_W-1:0] || cent.ex !== exp_ex || cent.ey !== exp_ey) begin
          $display(
              "FAIL: result %0d timeout %b dark %b sigma %h ex %h ey %h, expected %b %b %h %h %h",
              checked, cent.timeout, cent.dark, cent.sigma, cent.ex, cent.ey, exp_timeout[0],
              exp_dark[0], exp_sigma[SIGMA_W-1:0], exp_ex, exp_ey);
          errors++;
        end
        if (!cent.dark) begin
          if (distance(
                  cent.ex, exact_x
              ) > ACCURACY_LSB || distance(
                  cent.ey, exact_y
              ) > ACCURACY_LSB) begin
            $display("FAIL: result %0d ex %0d ey %0d, exact %f %f", checked, cent.ex, cent.ey,
                     exact_x, exact_y);
            errors++;
          end
          if (distance(cent.ex, exact_x) > worst) worst = distance(cent.ex, exact_x);
          if (distance(cent.ey, exact_y) > worst) worst = distance(cent.ey, exact_y);
        end
      end
      checked++;
    end
  end

  // Results hold between pulses
  always @(posedge clk) begin
    if (rst_n && cent_valid) held <= cent;
    if (rst_n && !cent_valid && checked > 0 && cent !== held) begin
      $display("FAIL: result %0d changed between pulses", checked - 1);
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // The offsets and the signal minimum are scrambled in the cycle of the tick,
  // because the unit must read the set only from the following cycle.
  task automatic scramble_set();
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      cfg.dark[quadrant] <= SUM_W'({$urandom, $urandom});
    end
    cfg.sig_min <= SIGMA_W'($urandom);
  endtask

  task automatic run_cases(input string dir);
    int                case_file;
    logic [31:0]       timeout;
    logic [ 3:0][31:0] sums;
    logic [ 3:0][31:0] dark;
    logic [31:0]       sig_min;
    int                gap;
    case_file = $fopen({dir, "/cases.txt"}, "r");
    if (case_file == 0) $fatal(1, "FAIL: no case file");
    while ($fscanf(
        case_file,
        "%h %h %h %h %h %h %h %h %h %h\n",
        timeout,
        sums[0],
        sums[1],
        sums[2],
        sums[3],
        dark[0],
        dark[1],
        dark[2],
        dark[3],
        sig_min
    ) == 10) begin
      tick_valid    <= 1'b1;
      tick.timeout  <= timeout[0];
      tick.take_set <= 1'($urandom);
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        tick.sums[quadrant] <= sums[quadrant][SUM_W-1:0];
      end
      scramble_set();
      @(posedge clk);
      tick_valid <= 1'b0;
      tick       <= fpc_tick_t'({$urandom, $urandom, $urandom, $urandom});
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        cfg.dark[quadrant] <= dark[quadrant][SUM_W-1:0];
      end
      cfg.sig_min <= sig_min[SIGMA_W-1:0];
      while (!(cent_valid && rst_n)) @(posedge clk);
      gap = $urandom_range(0, 8);
      repeat (gap) @(posedge clk);
    end
    $fclose(case_file);
  endtask

  initial begin
    string dir;
    errors          = 0;
    checked         = 0;
    cycle           = 0;
    tick_cycle      = 0;
    results_of_tick = 0;
    worst           = 0.0;
    rst_n           = 1'b0;
    cfg             = '0;
    tick_valid      = 1'b0;
    tick            = '0;
    if (!$value$plusargs("case=%s", dir)) $fatal(1, "FAIL: +case missing");
    expected_file = $fopen({dir, "/expected.txt"}, "r");
    if (expected_file == 0) $fatal(1, "FAIL: no expected file");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_cases(dir);
    repeat (LAST_STEP + 4) @(posedge clk);

    if ($fgetc(expected_file) != -1) begin
      $display("FAIL: expected results left over after %0d", checked);
      errors++;
    end
    if (checked == 0) begin
      $display("FAIL: no result checked");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS: %0d centroids, largest error %0.3f LSB", checked, worst);
    end else begin
      $display("FAIL: %0d errors in %0d centroids", errors, checked);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL: watchdog");
    $fatal(1);
  end

endmodule
