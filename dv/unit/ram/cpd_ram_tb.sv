// =============================================================================
// cpd_ram_tb.sv : RAM wrapper testbench over the shipped sizes
// =============================================================================

module cpd_ram_tb #(
    parameter bit MAPPED = 1'b0
);

  // ---------------------------------------------------------------------------
  // Sizes under test
  // ---------------------------------------------------------------------------
  localparam int SP_SIZES = 4;
  localparam int RF_SIZES = 4;
  localparam int CYCLES = 6000;
  localparam int WATCHDOG = 40000;

  // Depth, width, and the macro shape expected when mapped (0 for flops)
  localparam int SP_DEPTH[SP_SIZES] = '{300, 175, 129, 64};
  localparam int SP_WIDTH[SP_SIZES] = '{128, 128, 40, 32};
  localparam int SP_TILE_D[SP_SIZES] = '{128, 256, 32, 0};
  localparam int SP_TILE_W[SP_SIZES] = '{64, 128, 46, 0};

  localparam int RF_DEPTH[RF_SIZES] = '{175, 64, 175, 200};
  localparam int RF_WIDTH[RF_SIZES] = '{6, 100, 64, 30};
  localparam int RF_TILE_D[RF_SIZES] = '{0, 64, 64, 32};
  localparam int RF_TILE_W[RF_SIZES] = '{0, 64, 64, 46};

  logic                clk;
  logic [SP_SIZES-1:0] sp_done;
  int                  sp_errors[SP_SIZES];
  logic [RF_SIZES-1:0] rf_done;
  int                  rf_errors[RF_SIZES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Checkers
  // ---------------------------------------------------------------------------
  for (genvar size = 0; size < SP_SIZES; size++) begin : g_sp
    cpd_ram_sp_check #(
        .DEPTH     (SP_DEPTH[size]),
        .WIDTH     (SP_WIDTH[size]),
        .CYCLES    (CYCLES),
        .SEED      (101 + size),
        .EXP_TILE_D(MAPPED ? SP_TILE_D[size] : 0),
        .EXP_TILE_W(MAPPED ? SP_TILE_W[size] : 0)
    ) u_check (
        .i_clk   (clk),
        .o_done  (sp_done[size]),
        .o_errors(sp_errors[size])
    );
  end

  for (genvar size = 0; size < RF_SIZES; size++) begin : g_rf
    cpd_ram_1r1w_check #(
        .DEPTH     (RF_DEPTH[size]),
        .WIDTH     (RF_WIDTH[size]),
        .CYCLES    (CYCLES),
        .SEED      (201 + size),
        .EXP_TILE_D(MAPPED ? RF_TILE_D[size] : 0),
        .EXP_TILE_W(MAPPED ? RF_TILE_W[size] : 0)
    ) u_check (
        .i_clk   (clk),
        .o_done  (rf_done[size]),
        .o_errors(rf_errors[size])
    );
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  initial begin
    int errors;
    fork
      wait (&sp_done && &rf_done);
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "watchdog: checkers did not finish in %0d cycles", WATCHDOG);
      end
    join_any
    disable fork;
    errors = 0;
    for (int size = 0; size < SP_SIZES; size++) errors += sp_errors[size];
    for (int size = 0; size < RF_SIZES; size++) errors += rf_errors[size];
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS: RAM wrappers, %s", MAPPED ? "macro mapping" : "flop arrays");
    $finish;
  end

endmodule
