// =============================================================================
// cpd_inner_tb.sv : inner decoder unit testbench
// =============================================================================

module cpd_inner_tb
  import cpd_pkg::*;
#(
    parameter int MAX_M = 128
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int BANK_WORDS = 600;
  localparam int BANK_DEPTH = (MAX_M == 128) ? 600 : 350;
  localparam int LLR_ENTRIES = LLR_BANKS * SEG_BITS;
  localparam int MISMATCH_MAX = 10;
  localparam int PHASE_LIMIT = 4000;
  localparam int QUIET_CYCLES = 40;

  logic clk;
  logic rst_n;
  logic srst_nxt;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                                        start;
  m_code_e                                                     m_code;
  logic                                                        first_iter;
  metric_table_t                                               metric;
  logic                                                        busy;
  logic                                                        done;
  logic          [  ENGINES-1:0]                               cb_rd_en;
  logic          [  ENGINES-1:0][CB_ADDR_W-1:0]                cb_rd_addr;
  logic          [  ENGINES-1:0][CB_WORD_W-1:0]                cb_rd_data;
  logic          [LLR_BANKS-1:0][LLR_LANES-1:0]                llr_rd_en;
  logic          [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] llr_rd_row;
  logic          [LLR_BANKS-1:0][LLR_LANES-1:0][    LLR_W-1:0] llr_rd_data;
  logic          [LLR_BANKS-1:0][LLR_LANES-1:0]                llr_wr_en;
  logic          [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] llr_wr_row;
  logic          [LLR_BANKS-1:0][LLR_LANES-1:0][    LLR_W-1:0] llr_wr_data;

  cpd_inner #(
      .MAX_M(MAX_M)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_srst_nxt   (srst_nxt),
      .i_start      (start),
      .i_m_code     (m_code),
      .i_first_iter (first_iter),
      .i_metric     (metric),
      .o_busy       (busy),
      .o_done       (done),
      .o_cb_rd_en   (cb_rd_en),
      .o_cb_rd_addr (cb_rd_addr),
      .i_cb_rd_data (cb_rd_data),
      .o_llr_rd_en  (llr_rd_en),
      .o_llr_rd_row (llr_rd_row),
      .i_llr_rd_data(llr_rd_data),
      .o_llr_wr_en  (llr_wr_en),
      .o_llr_wr_row (llr_wr_row),
      .o_llr_wr_data(llr_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Count buffer model
  // ---------------------------------------------------------------------------
  logic [CB_WORD_W-1:0] counts[ENGINES*BANK_WORDS];
  logic [ENGINES-1:0][CB_WORD_W-1:0] cb_pipe[CB_RD_LAT];
  int errors;

  always @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (rst_n && cb_rd_en[e]) begin
        if (int'(cb_rd_addr[e]) >= BANK_DEPTH) begin
          $display("ERROR count read out of range: engine %0d word %0d", e, cb_rd_addr[e]);
          errors++;
          cb_pipe[0][e] <= 'x;
        end else begin
          cb_pipe[0][e] <= counts[e*BANK_WORDS+int'(cb_rd_addr[e])];
        end
      end else begin
        cb_pipe[0][e] <= 'x;
      end
    end
    for (int k = 1; k < CB_RD_LAT; k++) begin
      cb_pipe[k] <= cb_pipe[k-1];
    end
  end

  assign cb_rd_data = cb_pipe[CB_RD_LAT-1];

  // ---------------------------------------------------------------------------
  // LLR memory model, one read and one write port per bank and lane
  // ---------------------------------------------------------------------------
  // Requests are ignored in reset, because the registers behind them are
  // cleared only at the first clock edge.
  logic [LLR_W-1:0] llr_mem[LLR_ENTRIES];
  logic [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_W-1:0] llr_pipe[LLR_RD_LAT];
  int read_count[LLR_ENTRIES];
  int write_count[LLR_ENTRIES];

  function automatic int address_of(input int bank, input int lane, input int row);
    return bank * SEG_BITS + row * LLR_LANES + lane;
  endfunction

  always @(posedge clk) begin
    for (int bank = 0; bank < LLR_BANKS; bank++) begin
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        llr_pipe[0][bank][lane] <= 'x;
        if (rst_n && llr_rd_en[bank][lane]) begin
          if (int'(llr_rd_row[bank][lane]) >= LLR_ROWS) begin
            $display("ERROR LLR read row %0d out of range, bank %0d lane %0d",
                     llr_rd_row[bank][lane], bank, lane);
            errors++;
          end else begin
            llr_pipe[0][bank][lane] <= llr_mem[address_of(
                bank, lane, int'(llr_rd_row[bank][lane])
            )];
            read_count[address_of(bank, lane, int'(llr_rd_row[bank][lane]))]++;
          end
        end
        if (rst_n && llr_wr_en[bank][lane]) begin
          if (int'(llr_wr_row[bank][lane]) >= LLR_ROWS) begin
            $display("ERROR LLR write row %0d out of range, bank %0d lane %0d",
                     llr_wr_row[bank][lane], bank, lane);
            errors++;
          end else begin
            llr_mem[address_of(
                bank, lane, int'(llr_wr_row[bank][lane])
            )] <= llr_wr_data[bank][lane];
            write_count[address_of(bank, lane, int'(llr_wr_row[bank][lane]))]++;
          end
        end
      end
    end
    for (int k = 1; k < LLR_RD_LAT; k++) begin
      llr_pipe[k] <= llr_pipe[k-1];
    end
  end

  assign llr_rd_data = llr_pipe[LLR_RD_LAT-1];

  // ---------------------------------------------------------------------------
  // Case files
  // ---------------------------------------------------------------------------
  string             case_dir;
  int                iterations;
  int                srst_delay;
  int                m_value;
  logic  [LLR_W-1:0] expected   [LLR_ENTRIES];
  logic  [MET_W-1:0] metric_file[MET_ENTRIES];

  task automatic read_mode();
    int    fd;
    int    value;
    string key;
    fd = $fopen({case_dir, "/mode.txt"}, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s/mode.txt", case_dir);
      $finish;
    end
    while ($fscanf(
        fd, "%s %d", key, value
    ) == 2) begin
      if (key == "m_code") m_code = m_code_e'(value);
      if (key == "iterations") iterations = value;
    end
    $fclose(fd);
    m_value = 16 << int'(m_code);
  endtask

  // Engine that writes an LLR address. The straddling bits of an even engine
  // at M=16 open the next bank.
  function automatic int engine_of(input int address);
    int bank;
    bank = address / SEG_BITS;
    if (m_code == M_16 && bank % 2 == 1 && address % SEG_BITS < 2) return bank - 1;
    return bank;
  endfunction

  function automatic logic file_exists(input string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    $fclose(fd);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // One inner phase
  // ---------------------------------------------------------------------------
  task automatic run_phase(input int iteration, input logic immediate);
    int    cycles;
    int    mismatches;
    string path;

    if (iteration == 1) begin
      // Anything left from before must be ignored in the first phase
      foreach (llr_mem[a]) llr_mem[a] = LLR_W'($urandom);
    end else begin
      path = $sformatf("%s/outer_out_%0d.hex", case_dir, iteration - 1);
      if (!file_exists(path)) begin
        $display("ERROR missing %s", path);
        errors++;
        return;
      end
      $readmemh(path, llr_mem);
    end
    foreach (read_count[a]) begin
      read_count[a]  = 0;
      write_count[a] = 0;
    end

    if (!immediate) @(negedge clk);
    start      = 1'b1;
    first_iter = (iteration == 1);
    @(negedge clk);
    start  = 1'b0;
    cycles = 1;
    while (!done && cycles < PHASE_LIMIT) begin
      @(negedge clk);
      cycles++;
    end
    if (!done) begin
      $display("ERROR iteration %0d: no done after %0d cycles", iteration, cycles);
      errors++;
      return;
    end
    $display("INFO M=%0d iteration %0d: inner phase of %0d cycles", m_value, iteration, cycles);
    if (busy) begin
      $display("ERROR iteration %0d: still busy with done", iteration);
      errors++;
    end

    // Every address read once (none in the first phase) and written once
    for (int a = 0; a < LLR_ENTRIES; a++) begin
      if (read_count[a] != ((iteration == 1) ? 0 : 1) || write_count[a] != 1) begin
        if (mismatches < MISMATCH_MAX) begin
          $display("ERROR iteration %0d address %0d: %0d reads, %0d writes", iteration, a,
                   read_count[a], write_count[a]);
        end
        mismatches++;
      end
    end

    path = $sformatf("%s/inner_out_%0d.hex", case_dir, iteration);
    $readmemh(path, expected);
    for (int a = 0; a < LLR_ENTRIES; a++) begin
      if (llr_mem[a] !== expected[a]) begin
        if (mismatches < MISMATCH_MAX) begin
          $display("ERROR iteration %0d engine %0d address %0d: expected %0d, got %0d", iteration,
                   engine_of(a), a, $signed(expected[a]), $signed(llr_mem[a]));
        end
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      $display("ERROR iteration %0d: %0d mismatches", iteration, mismatches);
      errors += mismatches;
    end else begin
      $display("INFO M=%0d iteration %0d: LLR image matches", m_value, iteration);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Idle after the last phase
  // ---------------------------------------------------------------------------
  task automatic check_quiet();
    int requests;
    requests = 0;
    for (int k = 0; k < QUIET_CYCLES; k++) begin
      @(negedge clk);
      if (busy || done || |cb_rd_en || |llr_rd_en || |llr_wr_en) requests++;
    end
    if (requests != 0) begin
      $display("ERROR activity in %0d cycles after the last done", requests);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Soft reset in mid-phase
  // ---------------------------------------------------------------------------
  // The interrupted phase runs in another mode, so the phase after it must
  // take its own mode from the start strobe and not from the stopped one.
  task automatic interrupt_phase(input int delay);
    m_code_e case_code;
    case_code = m_code;
    foreach (llr_mem[a]) llr_mem[a] = LLR_W'($urandom);
    @(negedge clk);
    start      = 1'b1;
    first_iter = 1'b1;
    m_code     = (case_code == M_16) ? M_32 : M_16;
    @(negedge clk);
    start  = 1'b0;
    m_code = case_code;
    // The unit registers its soft reset, so it is driven a cycle ahead
    if (delay < 1) $fatal(1, "ERROR soft reset %0d cycles after the start", delay);
    repeat (delay - 1) @(negedge clk);
    srst_nxt = 1'b1;
    @(negedge clk);
    srst_nxt = 1'b0;
    @(negedge clk);
    if (busy || done || |cb_rd_en || |llr_rd_en || |llr_wr_en) begin
      $display("ERROR soft reset after %0d cycles: busy %0b, requests still active", delay, busy);
      errors++;
    end else begin
      $display("INFO soft reset after %0d cycles: idle", delay);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    errors     = 0;
    srst_nxt   = 1'b0;
    start      = 1'b0;
    first_iter = 1'b0;
    m_code     = M_16;
    rst_n      = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("ERROR no +case=<dir>");
      $finish;
    end
    read_mode();
    if (m_value > MAX_M) begin
      $display("ERROR M=%0d is above MAX_M=%0d", m_value, MAX_M);
      $finish;
    end
    $readmemh({case_dir, "/metric.hex"}, metric_file);
    for (int t = 0; t < MET_ENTRIES; t++) metric[t] = metric_file[t];
    $readmemh({case_dir, "/counts.hex"}, counts);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    // The phase after a soft reset starts in the first cycle out of it
    if ($value$plusargs("srst_at=%d", srst_delay)) begin
      interrupt_phase(srst_delay);
      run_phase(1, 1'b1);
    end else begin
      run_phase(1, 1'b0);
    end
    // Each later phase starts in the cycle of the previous done
    for (int iteration = 2; iteration <= iterations; iteration++) begin
      run_phase(iteration, 1'b1);
    end
    check_quiet();

    if (errors == 0) begin
      $display("PASS %s: M=%0d, %0d inner phases", case_dir, m_value, iterations);
    end else begin
      $display("FAIL %s: %0d errors", case_dir, errors);
    end
    $finish;
  end

endmodule
