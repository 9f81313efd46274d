// =============================================================================
// cpd_inner_recur_tb.sv : recursion step against max* and normalization
// =============================================================================

module cpd_inner_recur_tb;

  import cpd_pkg::*;
  import cpd_inner_pkg::*;

  localparam int VECTORS = 200000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic         load;
  sm_t          load_value;
  gamma_t [1:0] direct;
  gamma_t [1:0] crossing;
  logic         step;
  logic         use_init;
  sm_t          init;
  sm_t          metric_in;
  sm_t          metric_out;

  cpd_inner_recur u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_load      (load),
      .i_load_value(load_value),
      .i_direct    (direct),
      .i_cross     (crossing),
      .i_step      (step),
      .i_use_init  (use_init),
      .i_init      (init),
      .o_metric_in (metric_in),
      .o_metric_out(metric_out)
  );

  int saturated;

  // ---------------------------------------------------------------------------
  // Reference from the decoder chapter
  // ---------------------------------------------------------------------------
  function automatic int maxstar(input int a, input int b);
    int gap;
    int corr;
    gap = (a > b) ? a - b : b - a;
    case (gap)
      0:          corr = 3;
      1, 2, 3:    corr = 2;
      4, 5, 6, 7: corr = 1;
      default:    corr = 0;
    endcase
    return ((a > b) ? a : b) + corr;
  endfunction

  function automatic int expected(input int x, input int d0, input int d1, input int c0,
                                  input int c1);
    int diff;
    diff = maxstar(d1, x + c1) - maxstar(d0, x + c0);
    if (diff > SM_MAX || diff < SM_MIN) saturated++;
    if (diff > SM_MAX) return SM_MAX;
    if (diff < SM_MIN) return SM_MIN;
    return diff;
  endfunction

  // Values near the ends of each range come up often
  function automatic int pick(input int low, input int high);
    case ($urandom_range(
        0, 7
    ))
      0:       return low + $urandom_range(0, 3);
      1:       return high - $urandom_range(0, 3);
      default: return low + $urandom_range(0, high - low);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  int errors;
  int x;
  int g[4];
  int want;

  initial begin
    errors     = 0;
    saturated  = 0;
    rst_n      = 1'b0;
    load       = 1'b0;
    load_value = '0;
    step       = 1'b0;
    use_init   = 1'b0;
    init       = '0;
    direct     = '0;
    crossing   = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < VECTORS; n++) begin
      for (int k = 0; k < 4; k++) g[k] = pick(GAMMA_MIN, GAMMA_MAX);
      x = pick(SM_MIN, SM_MAX);
      direct[0] = gamma_t'(g[0]);
      direct[1] = gamma_t'(g[1]);
      crossing[0] = gamma_t'(g[2]);
      crossing[1] = gamma_t'(g[3]);

      // Alternate between the init input and the loaded register
      if (n % 2 == 0) begin
        load       = 1'b1;
        load_value = sm_t'(x);
      end
      @(negedge clk);
      load     = 1'b0;
      step     = 1'b1;
      use_init = (n % 2 == 1);
      init     = sm_t'(x);
      #0;
      want = expected(x, g[0], g[1], g[2], g[3]);
      if (int'(metric_out) != want) begin
        if (errors < 10) begin
          $display("ERROR x %0d direct %0d %0d cross %0d %0d: expected %0d, got %0d", x, g[0],
                   g[1], g[2], g[3], want, metric_out);
        end
        errors++;
      end
      @(negedge clk);
      step     = 1'b0;
      use_init = 1'b0;
    end

    if (saturated == 0) begin
      $display("ERROR no step reached the saturation");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS recursion: %0d steps, %0d saturated", VECTORS, saturated);
    end else begin
      $display("FAIL recursion: %0d errors", errors);
    end
    $finish;
  end

endmodule
