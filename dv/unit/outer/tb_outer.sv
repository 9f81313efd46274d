// =============================================================================
// tb_outer.sv : outer decoder unit testbench
// =============================================================================

module tb_outer;

  import cpd_pkg::*;

  localparam int DEC_WORD_W = 2 * WIN_LEN;
  localparam int SEG_WORDS = 11;
  localparam int MAX_PHASES = 8;

  logic i_clk;
  logic i_rst_n;
  logic srst_nxt;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                                 start;
  rate_e                                                rate;
  logic                                                 first_iter;
  logic                                                 dbuf;
  logic                                                 busy;
  logic                                                 done;
  logic  [LLR_BANKS-1:0][ LLR_LANES-1:0]                rd_en;
  logic  [LLR_BANKS-1:0][ LLR_LANES-1:0][LLR_ROW_W-1:0] rd_row;
  logic  [LLR_BANKS-1:0][ LLR_LANES-1:0][    LLR_W-1:0] rd_data;
  logic  [LLR_BANKS-1:0][ LLR_LANES-1:0]                wr_en;
  logic  [LLR_BANKS-1:0][ LLR_LANES-1:0][LLR_ROW_W-1:0] wr_row;
  logic  [LLR_BANKS-1:0][ LLR_LANES-1:0][    LLR_W-1:0] wr_data;
  logic                                                 dec_wr_en;
  logic                                                 dec_wr_buf;
  logic  [          3:0]                                dec_wr_word;
  logic  [  ENGINES-1:0][DEC_WORD_W-1:0]                dec_wr_data;

  cpd_outer u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_srst_nxt   (srst_nxt),
      .i_start      (start),
      .i_rate       (rate),
      .i_first_iter (first_iter),
      .i_dbuf       (dbuf),
      .o_busy       (busy),
      .o_done       (done),
      .o_llr_rd_en  (rd_en),
      .o_llr_rd_row (rd_row),
      .i_llr_rd_data(rd_data),
      .o_llr_wr_en  (wr_en),
      .o_llr_wr_row (wr_row),
      .o_llr_wr_data(wr_data),
      .o_dec_wr_en  (dec_wr_en),
      .o_dec_wr_buf (dec_wr_buf),
      .o_dec_wr_word(dec_wr_word),
      .o_dec_wr_data(dec_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Behavioural LLR memory
  // ---------------------------------------------------------------------------
  // Every address must be read once and then written once in a phase, so a
  // request lost to a lane conflict shows up as a missing access.
  logic [    LLR_W-1:0]                           mem     [CW_BITS];
  int                                             reads   [CW_BITS];
  int                                             writes  [CW_BITS];
  int                                             errors;
  logic [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_W-1:0] rd_pipe;

  function automatic int addr_of(int bank, int lane, int row);
    return bank * SEG_BITS + row * LLR_LANES + lane;
  endfunction

  always @(posedge i_clk) begin
    rd_data <= rd_pipe;
    for (int b = 0; b < LLR_BANKS; b++) begin
      for (int l = 0; l < LLR_LANES; l++) begin
        if (rd_en[b][l]) begin
          int a;
          a = addr_of(b, l, int'(rd_row[b][l]));
          rd_pipe[b][l] <= mem[a];
          reads[a]++;
          if (writes[a] != 0) begin
            $display("ERROR: read of address %0d after its write", a);
            errors++;
          end
        end else begin
          rd_pipe[b][l] <= 'x;
        end
        if (wr_en[b][l]) begin
          int a;
          a = addr_of(b, l, int'(wr_row[b][l]));
          mem[a] <= wr_data[b][l];
          writes[a]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision capture
  // ---------------------------------------------------------------------------
  logic [DEC_WORD_W-1:0] dec_words[2][ENGINES][SEG_WORDS];

  always @(posedge i_clk) begin
    if (dec_wr_en) begin
      for (int e = 0; e < ENGINES; e++) begin
        dec_words[dec_wr_buf][e][dec_wr_word] <= dec_wr_data[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Case files
  // ---------------------------------------------------------------------------
  string        case_dir;
  logic  [ 5:0] image    [ CW_BITS];
  logic  [63:0] dec_ref  [DB_WORDS];

  function automatic bit file_exists(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      return 1'b0;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic int mode_value(string key);
    int    fd;
    string name;
    int    value;
    int    result;
    result = -1;
    fd     = $fopen({case_dir, "/mode.txt"}, "r");
    while ($fscanf(
        fd, "%s %d", name, value
    ) == 2) begin
      if (name == key) begin
        result = value;
      end
    end
    $fclose(fd);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Phase runner
  // ---------------------------------------------------------------------------
  localparam int PHASE_WATCHDOG = 4000;

  task automatic run_phase(int iter, int rate_code, int buf_idx, bit immediate);
    int cycles;
    int steps;
    int k_bits;
    int bad;

    $readmemh($sformatf("%s/inner_out_%0d.hex", case_dir, iter), image);
    for (int a = 0; a < CW_BITS; a++) begin
      mem[a]    = image[a];
      reads[a]  = 0;
      writes[a] = 0;
    end

    if (!immediate) begin
      @(negedge i_clk);
    end
    start      = 1'b1;
    rate       = rate_e'(rate_code);
    first_iter = (iter == 1);
    dbuf       = buf_idx[0];
    @(negedge i_clk);
    start  = 1'b0;
    cycles = 1;
    while (!done) begin
      @(negedge i_clk);
      cycles++;
      // Watchdog, well above the longest phase of about 750 cycles
      if (cycles > PHASE_WATCHDOG) begin
        $fatal(1, "WATCHDOG: outer phase of iteration %0d not done after %0d cycles", iter,
               cycles);
      end
    end
    $display("INFO: iteration %0d rate code %0d outer phase %0d cycles", iter, rate_code, cycles);

    // LLR image
    $readmemh($sformatf("%s/outer_out_%0d.hex", case_dir, iter), image);
    bad = 0;
    for (int a = 0; a < CW_BITS; a++) begin
      if (reads[a] != 1 || writes[a] != 1) begin
        if (bad < 5) begin
          $display("ERROR: address %0d read %0d and written %0d times", a, reads[a], writes[a]);
        end
        bad++;
      end else if (mem[a] != image[a]) begin
        if (bad < 5) begin
          $display("ERROR: iteration %0d address %0d LLR %0d expected %0d", iter, a,
                   $signed(mem[a]), $signed(image[a]));
        end
        bad++;
      end
    end

    // Decisions
    $readmemh($sformatf("%s/dec_%0d.hex", case_dir, iter), dec_ref);
    steps  = (rate_code == 0) ? 350 : (rate_code == 1) ? 525 : 700;
    k_bits = steps * ENGINES - 34;
    for (int t = 0; t < DB_WORDS * 64; t++) begin
      logic got;
      logic want;
      int   e;
      int   local_step;
      want = dec_ref[t/64][t%64];
      got  = 1'b0;
      if (t < steps * ENGINES) begin
        e          = t / steps;
        local_step = t % steps;
        got        = dec_words[buf_idx][e][local_step/64][local_step%64];
      end
      if (t >= k_bits + 32) begin
        got = 1'b0;
      end
      if (got !== want) begin
        if (bad < 10) begin
          $display("ERROR: iteration %0d decision of step %0d is %b expected %b", iter, t, got,
                   want);
        end
        bad++;
      end
    end
    errors += bad;
  endtask

  // ---------------------------------------------------------------------------
  // Soft reset in mid-phase
  // ---------------------------------------------------------------------------
  // The interrupted phase runs at another rate, as a later iteration and into
  // the other decision buffer, so the phase after it must take none of its
  // state. That phase starts in the first cycle out of the soft reset.
  task automatic interrupt_phase(int rate_code, int delay);
    for (int a = 0; a < CW_BITS; a++) begin
      mem[a]    = LLR_W'($urandom);
      reads[a]  = 0;
      writes[a] = 0;
    end
    @(negedge i_clk);
    start      = 1'b1;
    rate       = rate_e'((rate_code + 1) % 3);
    first_iter = 1'b0;
    dbuf       = 1'b0;
    @(negedge i_clk);
    start = 1'b0;
    // The unit registers its soft reset, so it is driven a cycle ahead
    if (delay < 1) $fatal(1, "soft reset %0d cycles after the start", delay);
    repeat (delay - 1) @(negedge i_clk);
    srst_nxt = 1'b1;
    @(negedge i_clk);
    srst_nxt = 1'b0;
    @(negedge i_clk);
    if (busy || done || |rd_en || |wr_en || dec_wr_en) begin
      $display("ERROR: soft reset after %0d cycles: busy %0b, requests still active", delay,
               busy);
      errors++;
    end else begin
      $display("INFO: soft reset after %0d cycles: idle", delay);
    end
  endtask

  initial begin
    int rate_code;
    int iter;
    int srst_delay;

    errors     = 0;
    start      = 1'b0;
    srst_nxt   = 1'b0;
    rate       = RATE_1_3;
    first_iter = 1'b0;
    dbuf       = 1'b0;
    i_rst_n    = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "no +case= given");
    end
    rate_code = mode_value("rate");
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (2) @(negedge i_clk);

    iter = 1;
    if ($value$plusargs("srst_at=%d", srst_delay)) begin
      interrupt_phase(rate_code, srst_delay);
      run_phase(iter, rate_code, iter % 2, 1'b1);
      repeat (3) @(negedge i_clk);
      iter++;
    end
    while (iter <= MAX_PHASES && file_exists(
        $sformatf("%s/outer_out_%0d.hex", case_dir, iter)
    )) begin
      run_phase(iter, rate_code, iter % 2, 1'b0);
      repeat (3) @(negedge i_clk);
      iter++;
    end
    if (iter == 1) begin
      $display("ERROR: no outer phase in %s", case_dir);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS: %s, %0d outer phases", case_dir, iter - 1);
    end else begin
      $display("FAIL: %s, %0d errors", case_dir, errors);
    end
    $finish;
  end

endmodule
