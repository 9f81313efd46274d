// =============================================================================
// tb_cwbuf.sv : cpd_cwbuf with cpd_chest against the buffer reference
// =============================================================================

module tb_cwbuf;
  import cpd_pkg::*;

  parameter int MAX_M = 128;

  localparam int SEG_WORDS = 600;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // The unit registers its soft reset, so srst is the cycle it is in reset
  always @(posedge clk) srst <= srst_nxt;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                                            srst_nxt;
  logic                                            srst;
  beat_t                                           beat;
  logic                                            fm_en;
  mode_t                                           fm_mode;
  logic                                            abort;
  logic                                            hdr_done;
  logic                                            hdr_ok;
  logic                                            hdr_corrected;
  mode_t                                           hdr_mode;
  logic                                            mode_valid;
  mode_t                                           mode;
  logic                                            cw_accept;
  logic          [ BURST_NUM_W-1:0]                cw_burst_num;
  logic          [  CW_COUNT_W-1:0]                cw_num;
  logic                                            drop;
  logic          [  CW_COUNT_W-1:0]                drop_cw_num;
  logic                                            burst_done;
  logic          [  CW_COUNT_W-1:0]                cw_index;
  hb_state_e     [HALF_BUFFERS-1:0]                hb_state;
  logic          [ BURST_NUM_W-1:0]                burst_num;
  logic                                            desc_valid;
  cw_desc_t                                        desc;
  logic                                            desc_ready;
  logic                                            hb_free;
  logic          [     ENGINES-1:0]                rd_en;
  logic          [     ENGINES-1:0][CB_ADDR_W-1:0] rd_addr;
  logic          [     ENGINES-1:0][CB_WORD_W-1:0] rd_data;
  beat_t                                           est_beat;
  logic                                            est_first;
  logic                                            est_last;
  m_code_e                                         est_m_code;
  logic                                            est_valid;
  metric_table_t                                   est_metric;
  logic          [       EST_W-1:0]                est_ns;
  logic          [       EST_W-1:0]                est_nb;

  cpd_cwbuf #(
      .MAX_M(MAX_M)
  ) u_cwbuf (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_srst_nxt     (srst_nxt),
      .i_beat         (beat),
      .i_fm_en        (fm_en),
      .i_fm_mode      (fm_mode),
      .i_abort        (abort),
      .o_hdr_done     (hdr_done),
      .o_hdr_ok       (hdr_ok),
      .o_hdr_corrected(hdr_corrected),
      .o_hdr_mode     (hdr_mode),
      .o_mode_valid   (mode_valid),
      .o_mode         (mode),
      .o_cw_accept    (cw_accept),
      .o_cw_burst_num (cw_burst_num),
      .o_cw_num       (cw_num),
      .o_drop         (drop),
      .o_drop_cw_num  (drop_cw_num),
      .o_burst_done   (burst_done),
      .o_cw_index     (cw_index),
      .o_hb_state     (hb_state),
      .o_burst_num    (burst_num),
      .o_desc_valid   (desc_valid),
      .o_desc         (desc),
      .i_desc_ready   (desc_ready),
      .i_hb_free      (hb_free),
      .i_cb_rd_en     (rd_en),
      .i_cb_rd_addr   (rd_addr),
      .o_cb_rd_data   (rd_data),
      .o_est_beat     (est_beat),
      .o_est_first    (est_first),
      .o_est_last     (est_last),
      .o_est_m_code   (est_m_code),
      .i_est_valid    (est_valid),
      .i_est_metric   (est_metric),
      .i_est_ns       (est_ns),
      .i_est_nb       (est_nb)
  );

  cpd_chest u_chest (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_srst_nxt (srst_nxt),
      .i_beat     (est_beat),
      .i_cw_first (est_first),
      .i_cw_last  (est_last),
      .i_m_code   (est_m_code),
      .o_est_valid(est_valid),
      .o_metric   (est_metric),
      .o_ns       (est_ns),
      .o_nb       (est_nb)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  int events_file;
  int events_seen;

  task automatic expect_event(input string text);
    string line;
    if ($fgets(line, events_file) == 0) begin
      $display("FAIL: cycle %0d unexpected event '%s'", cycle, text);
      errors++;
      return;
    end
    line = line.substr(0, line.len() - 2);
    if (line != text) begin
      $display("FAIL: cycle %0d event '%s', expected '%s'", cycle, text, line);
      errors++;
    end
    events_seen++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (hdr_done) begin
        expect_event($sformatf("H %0d %0d %03x", hdr_ok, hdr_corrected, hdr_mode));
        if (mode_valid != hdr_ok || mode != hdr_mode) begin
          $display("FAIL: cycle %0d mode to tracking", cycle);
          errors++;
        end
      end
      if (cw_accept) expect_event($sformatf("A %0d %0d", cw_burst_num, cw_num));
      if (drop) expect_event($sformatf("D %0d", drop_cw_num));
      if (drop && est_beat.valid) begin
        $display("FAIL: cycle %0d beat of dropped codeword %0d sent to the estimate", cycle,
                 drop_cw_num);
        errors++;
      end
      if (burst_done) expect_event("B");
    end
  end

  // ---------------------------------------------------------------------------
  // Decoder model
  // ---------------------------------------------------------------------------
  int                    stall_until;
  int                    hold16;
  int                    hold;
  int                    expected_takes;
  int                    takes;
  int                    desc_file;
  bit                    busy;
  int                    free_at;
  int                    words_left     [          ENGINES];
  int                    next_word      [          ENGINES];
  int                    seg_words      [          ENGINES];
  logic  [CB_WORD_W-1:0] exp_words      [ENGINES*SEG_WORDS];
  string                 dir;
  logic  [  ENGINES-1:0] hist_en        [                2];
  int                    hist_addr      [                2] [ENGINES];

  assign desc_ready = desc_valid && !busy && (cycle >= stall_until);
  assign hb_free    = busy && (cycle == free_at);

  task automatic take_descriptor();
    int                   hb;
    int                   two;
    int                   m_code;
    int                   rate;
    logic          [15:0] burst;
    logic          [ 7:0] cw;
    metric_table_t        metric;
    logic          [15:0] ns;
    logic          [15:0] nb;
    int                   even_words;
    int                   odd_words;
    if ($fscanf(
            desc_file,
            "%d %d %d %d %h %h %h %h %h %d %d\n",
            hb,
            two,
            m_code,
            rate,
            burst,
            cw,
            metric,
            ns,
            nb,
            even_words,
            odd_words
        ) != 11) begin
      $display("FAIL: cycle %0d descriptor %0d not expected", cycle, takes);
      errors++;
      return;
    end
    if (desc.hb != HB_W'(hb) || desc.two_half != two[0] || desc.m_code != m_code_e'(m_code)
        || desc.rate != rate_e'(rate) || desc.burst_num != burst || desc.cw_num != cw[6:0]
        || desc.metric != metric || desc.ns != ns || desc.nb != nb) begin
      $display("FAIL: cycle %0d descriptor %0d is %p", cycle, takes, desc);
      errors++;
    end
    $readmemh($sformatf("%s/cw_%0d.hex", dir, takes), exp_words);
    for (int engine = 0; engine < ENGINES; engine++) begin
      seg_words[engine]  = engine[0] ? odd_words : even_words;
      words_left[engine] = seg_words[engine];
      next_word[engine]  = 0;
    end
    busy    = 1'b1;
    free_at = cycle + 1 + ((m_code == 0) ? hold16 : hold);
    takes++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // Read data of the requests two cycles back
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (hist_en[1][engine]
            && rd_data[engine] !== exp_words[engine*SEG_WORDS+hist_addr[1][engine]]) begin
          $display("FAIL: cycle %0d engine %0d word %0d read %h expected %h", cycle, engine,
                   hist_addr[1][engine], rd_data[engine],
                   exp_words[engine*SEG_WORDS+hist_addr[1][engine]]);
          errors++;
        end
      end
      hist_en[1]   = hist_en[0];
      hist_addr[1] = hist_addr[0];
      hist_en[0]   = rd_en;
      for (int engine = 0; engine < ENGINES; engine++) hist_addr[0][engine] = int'(rd_addr[engine]);

      if (hb_free) begin
        for (int engine = 0; engine < ENGINES; engine++) begin
          if (words_left[engine] != 0) begin
            $display("FAIL: cycle %0d engine %0d reads unfinished at free", cycle, engine);
            errors++;
          end
        end
        busy = 1'b0;
      end
      if (srst) begin
        busy = 1'b0;
        for (int engine = 0; engine < ENGINES; engine++) words_left[engine] = 0;
      end
      if (desc_ready) take_descriptor();

      // Next requests
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (busy && !hb_free && words_left[engine] != 0 && ($urandom % 4) != 0) begin
          rd_en[engine]   <= 1'b1;
          rd_addr[engine] <= CB_ADDR_W'(next_word[engine]);
          next_word[engine]++;
          words_left[engine]--;
        end else begin
          rd_en[engine]   <= 1'b0;
          rd_addr[engine] <= CB_ADDR_W'($urandom % 1024);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forced fill start
  // ---------------------------------------------------------------------------
  // A start in a payload beat cannot come from framing, so the bench forces
  // it on the fill stage alongside the header decision.
  logic start_force;

  initial begin
    start_force = 1'b0;
    force u_cwbuf.u_fill.i_start = u_cwbuf.o_mode_valid || start_force;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    int           stim_file;
    int           settings_file;
    int           valid;
    int           field;
    int           sym_first;
    int           sym_last;
    logic  [ 8:0] guard;
    logic  [31:0] word;
    int           abort_bit;
    int           fm_bit;
    logic  [10:0] fm_word;
    int           srst_bit;
    int           start_bit;
    string        leftover;
    int           line;
    int           srst_column   [$];

    errors      = 0;
    events_seen = 0;
    takes       = 0;
    busy        = 1'b0;
    cycle       = 0;
    rst_n       = 1'b0;
    srst_nxt    = 1'b0;
    srst        = 1'b0;
    beat        = '0;
    abort       = 1'b0;
    fm_en       = 1'b0;
    fm_mode     = '0;
    rd_en       = '0;
    rd_addr     = '0;
    hist_en[0]  = '0;
    hist_en[1]  = '0;
    if (!$value$plusargs("case=%s", dir)) $fatal(1, "FAIL: +case missing");
    stim_file     = $fopen({dir, "/stim.txt"}, "r");
    events_file   = $fopen({dir, "/events.txt"}, "r");
    desc_file     = $fopen({dir, "/desc.txt"}, "r");
    settings_file = $fopen({dir, "/settings.txt"}, "r");
    if (stim_file == 0 || events_file == 0 || desc_file == 0 || settings_file == 0) begin
      $fatal(1, "FAIL: case files missing in %s", dir);
    end
    void'($fscanf(settings_file, "%d %d %d %d", stall_until, hold16, hold, expected_takes));

    // The units register their soft reset, so the reset bit of each line is
    // driven a cycle ahead of it
    while ($fscanf(
        stim_file,
        "%d %d %d %d %h %h %d %d %h %d %d\n",
        valid,
        field,
        sym_first,
        sym_last,
        guard,
        word,
        abort_bit,
        fm_bit,
        fm_word,
        srst_bit,
        start_bit
    ) == 11) begin
      srst_column.push_back(srst_bit);
    end
    $fclose(stim_file);
    stim_file = $fopen({dir, "/stim.txt"}, "r");
    if (srst_column.size() > 0 && srst_column[0] != 0)
      $fatal(1, "FAIL: soft reset in the first line");
    line = 0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while ($fscanf(
        stim_file,
        "%d %d %d %d %h %h %d %d %h %d %d\n",
        valid,
        field,
        sym_first,
        sym_last,
        guard,
        word,
        abort_bit,
        fm_bit,
        fm_word,
        srst_bit,
        start_bit
    ) == 11) begin
      beat.valid     <= valid[0];
      beat.field     <= field_e'(field[2:0]);
      beat.sym_first <= sym_first[0];
      beat.sym_last  <= sym_last[0];
      beat.guard_sum <= guard;
      beat.count     <= word;
      abort          <= abort_bit[0];
      fm_en          <= fm_bit[0];
      fm_mode        <= fm_word;
      srst_nxt       <= (line + 1 < srst_column.size()) && (srst_column[line+1] != 0);
      start_force    <= start_bit[0];
      line++;
      @(posedge clk);
      cycle <= cycle + 1;
    end
    beat.valid  <= 1'b0;
    abort       <= 1'b0;
    srst_nxt    <= 1'b0;
    start_force <= 1'b0;
    while (busy || takes < expected_takes) begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (cycle > 4_000_000) break;
    end
    repeat (20) @(posedge clk);

    if ($fgets(leftover, events_file) != 0) begin
      $display("FAIL: expected events missing after %0d", events_seen);
      errors++;
    end
    if (takes != expected_takes) begin
      $display("FAIL: %0d codewords decoded, expected %0d", takes, expected_takes);
      errors++;
    end
    if (errors == 0) $display("PASS: %0d events, %0d codewords read back", events_seen, takes);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Cover points shared with the top level
  // ---------------------------------------------------------------------------
  cpd_cover_hb u_cover_hb (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_hb_state(hb_state)
  );

  cp_hdr_corrected :
  cover property (@(posedge clk) rst_n && hdr_done && hdr_ok && hdr_corrected);
  cp_hdr_failed :
  cover property (@(posedge clk) rst_n && hdr_done && !hdr_ok);
  cp_drop_burst :
  cover property (@(posedge clk) rst_n && drop && drop_cw_num == '0);

  // ---------------------------------------------------------------------------
  // Power-up state
  // ---------------------------------------------------------------------------
  cpd_assert_holdoff u_holdoff (.i_clk(clk));

endmodule
