// =============================================================================
// tb_chest.sv : cpd_chest against the estimate reference
// =============================================================================

module tb_chest;
  import cpd_pkg::*;

  localparam int EST_LAT = 9;

  logic                      clk;
  logic                      rst_n;
  logic                      srst_nxt;
  logic                      srst;
  beat_t                     beat;
  logic                      cw_first;
  logic                      cw_last;
  m_code_e                   m_code;
  logic                      est_valid;
  metric_table_t             metric;
  logic          [EST_W-1:0] est_ns;
  logic          [EST_W-1:0] est_nb;

  cpd_chest u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_srst_nxt (srst_nxt),
      .i_beat     (beat),
      .i_cw_first (cw_first),
      .i_cw_last  (cw_last),
      .i_m_code   (m_code),
      .o_est_valid(est_valid),
      .o_metric   (metric),
      .o_ns       (est_ns),
      .o_nb       (est_nb)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // The unit registers its soft reset, so srst is the cycle it is in reset
  always @(posedge clk) srst <= srst_nxt;

  // ---------------------------------------------------------------------------
  // Expected estimates
  // ---------------------------------------------------------------------------
  int                   errors;
  int                   checked;
  int                   expected_file;
  int                   last_cycles   [$];
  int                   cycle;
  metric_table_t        exp_metric;
  logic          [15:0] exp_ns;
  logic          [15:0] exp_nb;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !srst && beat.valid && cw_last) last_cycles.push_back(cycle);
    if (rst_n && est_valid) begin
      if ($fscanf(expected_file, "%h %h %h\n", exp_metric, exp_ns, exp_nb) != 3) begin
        $display("FAIL: estimate %0d has no expected value", checked);
        errors++;
      end else begin
        if (metric !== exp_metric || est_ns !== exp_ns || est_nb !== exp_nb) begin
          $display("FAIL: estimate %0d metric %h ns %h nb %h, expected %h %h %h", checked, metric,
                   est_ns, est_nb, exp_metric, exp_ns, exp_nb);
          errors++;
        end
        if (last_cycles.size() == 0 || cycle - last_cycles[0] != EST_LAT) begin
          $display("FAIL: estimate %0d latency", checked);
          errors++;
        end
      end
      if (last_cycles.size() != 0) void'(last_cycles.pop_front());
      checked++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive(input string dir);
    int          beat_file;
    int          valid;
    int          first;
    int          last;
    int          mode;
    int          sym_last;
    logic [ 8:0] guard;
    logic [31:0] word;
    beat_file = $fopen({dir, "/beats.txt"}, "r");
    if (beat_file == 0) $fatal(1, "FAIL: no beat file");
    while ($fscanf(
        beat_file, "%d %d %d %d %d %h %h\n", valid, first, last, mode, sym_last, guard, word
    ) == 7) begin
      beat.valid     <= valid[0];
      beat.count     <= word;
      beat.sym_first <= 1'b0;
      beat.sym_last  <= sym_last[0];
      beat.field     <= FIELD_PAYLOAD;
      beat.guard_sum <= guard;
      cw_first       <= first[0];
      cw_last        <= last[0];
      m_code         <= m_code_e'(mode[1:0]);
      @(posedge clk);
    end
    beat.valid <= 1'b0;
    $fclose(beat_file);
  endtask

  initial begin
    string dir;
    errors   = 0;
    checked  = 0;
    cycle    = 0;
    rst_n    = 1'b0;
    srst_nxt = 1'b0;
    srst     = 1'b0;
    beat     = '0;
    cw_first = 1'b0;
    cw_last  = 1'b0;
    m_code   = M_16;
    if (!$value$plusargs("case=%s", dir)) $fatal(1, "FAIL: +case missing");
    expected_file = $fopen({dir, "/expected.txt"}, "r");
    if (expected_file == 0) $fatal(1, "FAIL: no expected file");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    drive(dir);
    repeat (EST_LAT + 4) @(posedge clk);

    // Soft reset during a codeword and during an estimate
    beat.valid <= 1'b1;
    beat.count <= '1;
    cw_first   <= 1'b1;
    cw_last    <= 1'b1;
    @(posedge clk);
    beat.valid <= 1'b0;
    repeat (2) @(posedge clk);
    srst_nxt <= 1'b1;
    void'(last_cycles.pop_front());
    @(posedge clk);
    srst_nxt <= 1'b0;
    repeat (EST_LAT + 5) @(posedge clk);

    if (!$feof(expected_file)) begin
      $display("FAIL: estimates missing after %0d", checked);
      errors++;
    end
    if (errors == 0 && checked > 0) $display("PASS: %0d estimates", checked);
    else $display("FAIL: %0d errors in %0d estimates", errors, checked);
    $finish;
  end

endmodule
