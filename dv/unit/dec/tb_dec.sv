// =============================================================================
// tb_dec.sv : decode sequencer, decision buffer and CRC testbench
// =============================================================================

module tb_dec;

  import cpd_pkg::*;

  localparam int INNER_CYCLES = 330;
  localparam int MAX_CW = 16;

  // Reset is asserted from time 0, before any process runs. The descriptor
  // source and the result sink wait on it, and a simulator that starts every
  // variable from a random value (Verilator's --x-initial unique) would
  // otherwise let them through at time 0, before the case list is read.
  logic i_clk;
  logic i_rst_n = 1'b0;
  logic srst_nxt = 1'b0;
  logic srst = 1'b0;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  // The units register their soft reset, so srst is the cycle they are in it
  always @(posedge i_clk) srst <= srst_nxt;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  typedef logic [LLR_BANKS-1:0][LLR_LANES-1:0] lane_bits_t;
  typedef logic [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_ROW_W-1:0] lane_rows_t;
  typedef logic [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_W-1:0] lane_data_t;

  logic                              desc_valid;
  cw_desc_t                          desc;
  logic                              desc_ready;
  logic                              hb_free;
  logic                              es_en;
  logic          [        3:0]       iter_max;
  logic                              res_valid;
  dec_result_t                       res;
  logic                              res_ready;
  logic                              dec_busy;
  logic                              inner_start;
  m_code_e                           inner_m_code;
  logic                              inner_first;
  metric_table_t                     inner_metric;
  logic                              inner_done;
  logic                              outer_start;
  rate_e                             outer_rate;
  logic                              outer_first;
  logic                              outer_dbuf;
  logic                              outer_done;
  logic                              outer_busy;
  logic                              sel_outer;
  logic          [        1:0]       dbuf_free;
  logic                              dbuf_take;
  logic                              dbuf_take_idx;
  logic                              crc_start;
  logic                              crc_buf;
  rate_e                             crc_rate;
  logic                              crc_busy;
  logic                              crc_done;
  logic                              crc_ok;
  logic                              release_en;
  logic                              release_idx;
  logic          [        1:0]       hold;
  logic                              out_rd_en;
  logic                              out_rd_buf;
  logic          [        7:0]       out_rd_addr;
  logic          [       63:0]       out_rd_data;
  lane_bits_t                        in_rd_en;
  lane_rows_t                        in_rd_row;
  lane_bits_t                        in_wr_en;
  lane_rows_t                        in_wr_row;
  lane_data_t                        in_wr_data;
  lane_bits_t                        out_rd_en_l;
  lane_rows_t                        out_rd_row_l;
  lane_bits_t                        out_wr_en_l;
  lane_rows_t                        out_wr_row_l;
  lane_data_t                        out_wr_data_l;
  lane_data_t                        llr_rd_data;
  logic                              dec_wr_en;
  logic                              dec_wr_buf;
  logic          [        3:0]       dec_wr_word;
  logic          [ENGINES-1:0][63:0] dec_wr_data;

  cpd_seq u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_srst_nxt        (srst_nxt),
      .i_desc_valid      (desc_valid),
      .i_desc            (desc),
      .o_desc_ready      (desc_ready),
      .o_hb_free         (hb_free),
      .i_es_en           (es_en),
      .i_iter_max        (iter_max),
      .o_res_valid       (res_valid),
      .o_res             (res),
      .i_res_ready       (res_ready),
      .o_dec_busy        (dec_busy),
      .o_inner_start     (inner_start),
      .o_inner_m_code    (inner_m_code),
      .o_inner_first_iter(inner_first),
      .o_inner_metric    (inner_metric),
      .i_inner_done      (inner_done),
      .o_outer_start     (outer_start),
      .o_outer_rate      (outer_rate),
      .o_outer_first_iter(outer_first),
      .o_outer_dbuf      (outer_dbuf),
      .i_outer_done      (outer_done),
      .o_sel_outer       (sel_outer),
      .i_dbuf_free       (dbuf_free),
      .o_dbuf_take       (dbuf_take),
      .o_dbuf_take_idx   (dbuf_take_idx),
      .o_crc_start       (crc_start),
      .o_crc_buf         (crc_buf),
      .o_crc_rate        (crc_rate),
      .i_crc_done        (crc_done),
      .i_crc_ok          (crc_ok)
  );

  cpd_outer u_outer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_srst_nxt   (srst_nxt),
      .i_start      (outer_start),
      .i_rate       (outer_rate),
      .i_first_iter (outer_first),
      .i_dbuf       (outer_dbuf),
      .o_busy       (outer_busy),
      .o_done       (outer_done),
      .o_llr_rd_en  (out_rd_en_l),
      .o_llr_rd_row (out_rd_row_l),
      .i_llr_rd_data(llr_rd_data),
      .o_llr_wr_en  (out_wr_en_l),
      .o_llr_wr_row (out_wr_row_l),
      .o_llr_wr_data(out_wr_data_l),
      .o_dec_wr_en  (dec_wr_en),
      .o_dec_wr_buf (dec_wr_buf),
      .o_dec_wr_word(dec_wr_word),
      .o_dec_wr_data(dec_wr_data)
  );

  cpd_llrmem u_llrmem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sel_outer    (sel_outer),
      .i_inner_rd_en  (in_rd_en),
      .i_inner_rd_row (in_rd_row),
      .i_inner_wr_en  (in_wr_en),
      .i_inner_wr_row (in_wr_row),
      .i_inner_wr_data(in_wr_data),
      .i_outer_rd_en  (out_rd_en_l),
      .i_outer_rd_row (out_rd_row_l),
      .i_outer_wr_en  (out_wr_en_l),
      .i_outer_wr_row (out_wr_row_l),
      .i_outer_wr_data(out_wr_data_l),
      .o_rd_data      (llr_rd_data)
  );

  cpd_dbuf u_dbuf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_srst_nxt        (srst_nxt),
      .i_dec_wr_en       (dec_wr_en),
      .i_dec_wr_buf      (dec_wr_buf),
      .i_dec_rate        (outer_rate),
      .i_dec_wr_word     (dec_wr_word),
      .i_dec_wr_data     (dec_wr_data),
      .i_take            (dbuf_take),
      .i_take_idx        (dbuf_take_idx),
      .o_free            (dbuf_free),
      .i_dbuf_release    (release_en),
      .i_dbuf_release_idx(release_idx),
      .i_dbuf_hold       (hold),
      .i_crc_start       (crc_start),
      .i_crc_buf         (crc_buf),
      .i_crc_rate        (crc_rate),
      .o_crc_busy        (crc_busy),
      .o_crc_done        (crc_done),
      .o_crc_ok          (crc_ok),
      .i_out_rd_en       (out_rd_en),
      .i_out_rd_buf      (out_rd_buf),
      .i_out_rd_addr     (out_rd_addr),
      .o_out_rd_data     (out_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  string case_dirs[$];
  int    errors;

  function automatic bit file_exists(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      return 1'b0;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic int mode_value(string dir, string key);
    int    fd;
    string name;
    int    value;
    int    result;
    result = -1;
    fd     = $fopen({dir, "/mode.txt"}, "r");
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

  function automatic int count_files(string dir, string stem);
    int n;
    n = 0;
    while (file_exists(
        $sformatf("%s/%s_%0d.hex", dir, stem, n + 1)
    )) begin
      n++;
    end
    return n;
  endfunction

  function automatic int read_flag(string path);
    int fd;
    int value;
    fd    = $fopen(path, "r");
    value = -1;
    void'($fscanf(fd, "%d", value));
    $fclose(fd);
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Inner phase stand-in: writes the model's inner output image
  // ---------------------------------------------------------------------------
  string       current_dir;
  int          released;
  int          inner_count;
  logic  [5:0] image       [CW_BITS];

  initial begin
    inner_done  = 1'b0;
    in_rd_en    = '0;
    in_rd_row   = '0;
    in_wr_en    = '0;
    in_wr_row   = '0;
    in_wr_data  = '0;
    inner_count = 0;
    forever begin
      @(posedge i_clk);
      if (inner_start && i_rst_n && !srst) begin
        inner_count = inner_first ? 1 : inner_count + 1;
        $readmemh($sformatf("%s/inner_out_%0d.hex", current_dir, inner_count), image);
        for (int r = 0; r < LLR_ROWS; r++) begin
          @(negedge i_clk);
          for (int b = 0; b < LLR_BANKS; b++) begin
            for (int l = 0; l < LLR_LANES; l++) begin
              in_wr_en[b][l]   = 1'b1;
              in_wr_row[b][l]  = LLR_ROW_W'(r);
              in_wr_data[b][l] = image[b*SEG_BITS+r*LLR_LANES+l];
            end
          end
        end
        @(negedge i_clk);
        in_wr_en = '0;
        repeat (INNER_CYCLES - LLR_ROWS - 2) @(negedge i_clk);
        inner_done = 1'b1;
        @(negedge i_clk);
        inner_done = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor source
  // ---------------------------------------------------------------------------
  int taken;
  int take_cycle[MAX_CW];
  int cycle;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    desc_valid = 1'b0;
    desc       = '0;
    es_en      = 1'b0;
    iter_max   = 4'd8;
    taken      = 0;
    wait (i_rst_n);
    if (case_dirs.size() == 0) begin
      $fatal(1, "descriptor source started with no cases: reset was not asserted before it");
    end
    for (int c = 0; c < case_dirs.size(); c++) begin
      @(negedge i_clk);
      desc_valid     = 1'b1;
      desc           = '0;
      desc.rate      = rate_e'(mode_value(case_dirs[c], "rate"));
      desc.m_code    = m_code_e'(mode_value(case_dirs[c], "m_code"));
      desc.cw_num    = 7'(c);
      desc.burst_num = 16'h00a5;
      desc.ns        = 16'(c * 3 + 1);
      desc.nb        = 16'(c * 5 + 2);
      es_en          = mode_value(case_dirs[c], "early_stop") != 0;
      iter_max       = 4'(mode_value(case_dirs[c], "iterations"));
      do begin
        @(posedge i_clk);
      end while (!desc_ready);
      current_dir   = case_dirs[c];
      take_cycle[c] = cycle;
      taken++;
      @(negedge i_clk);
      desc_valid = 1'b0;
    end
  end

  // Count buffers of the codeword are freed once, after its last inner phase
  int hb_frees;

  always @(posedge i_clk) begin
    if (hb_free) begin
      hb_frees <= hb_frees + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Result sink and output reads
  // ---------------------------------------------------------------------------
  int          results;
  logic [63:0] data_ref[DB_WORDS];

  task automatic read_beat(int buf_idx, int addr, output logic [63:0] data);
    @(negedge i_clk);
    out_rd_en   = 1'b1;
    out_rd_buf  = buf_idx[0];
    out_rd_addr = 8'(addr);
    @(negedge i_clk);
    out_rd_en = 1'b0;
    @(negedge i_clk);
    data = out_rd_data;
  endtask

  task automatic check_result(dec_result_t r, int idx);
    string dir;
    int    outers;
    int    inners;
    int    want_iter;
    int    want_crc;
    int    want_early;
    int    beats;
    int    rate_code;
    dir        = case_dirs[idx];
    outers     = count_files(dir, "outer_out");
    inners     = count_files(dir, "inner_out");
    want_iter  = outers;
    want_early = (inners > outers);
    want_crc   = read_flag($sformatf("%s/crc_%0d.txt", dir, outers));
    rate_code  = mode_value(dir, "rate");
    $display("INFO: codeword %0d (%s) decoded in %0d cycles, %0d iterations, crc %0d, early %0d",
             idx, dir, cycle - take_cycle[idx], r.iterations, r.crc_ok, r.early_stop);
    if (int'(r.cw_num) != idx || r.burst_num != 16'h00a5 || int'(r.rate) != rate_code
        || int'(r.ns) != idx * 3 + 1 || int'(r.nb) != idx * 5 + 2) begin
      $display("ERROR: result %0d carries the wrong descriptor (codeword %0d)", idx, r.cw_num);
      errors++;
    end
    if (int'(r.iterations) != want_iter || int'(r.crc_ok) != want_crc
        || int'(r.early_stop) != want_early) begin
      $display("ERROR: result %0d iterations %0d crc %0d early %0d, expected %0d %0d %0d", idx,
               r.iterations, r.crc_ok, r.early_stop, want_iter, want_crc, want_early);
      errors++;
    end

    $readmemh({dir, "/data.hex"}, data_ref);
    beats = (rate_code == 0) ? 87 : (rate_code == 1) ? 131 : 175;
    for (int a = 0; a < DB_WORDS; a++) begin
      logic [63:0] got;
      logic [63:0] want;
      read_beat(int'(r.dbuf), a, got);
      want = (a < beats) ? data_ref[a] : '0;
      if (got !== want) begin
        $display("ERROR: result %0d beat %0d is %016x expected %016x", idx, a, got, want);
        errors++;
      end
    end
  endtask

  initial begin
    res_ready   = 1'b0;
    release_en  = 1'b0;
    release_idx = 1'b0;
    hold        = '0;
    out_rd_en   = 1'b0;
    out_rd_buf  = 1'b0;
    out_rd_addr = '0;
    results     = 0;
    released    = 0;
    wait (i_rst_n);
    forever begin
      dec_result_t r;
      @(negedge i_clk);
      res_ready = ($urandom_range(3) == 0);
      @(posedge i_clk);
      if (res_valid && res_ready) begin
        r = res;
        @(negedge i_clk);
        res_ready = 1'b0;
        if (results >= case_dirs.size()) begin
          $display("ERROR: unexpected result");
          errors++;
        end else begin
          check_result(r, results);
        end
        results++;
        // Hold the buffer for a while so the sequencer waits on it
        repeat ($urandom_range(2000)) @(negedge i_clk);
        release_en  = 1'b1;
        release_idx = r.dbuf;
        @(negedge i_clk);
        release_en = 1'b0;
        released++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int takes_seen;

  always @(posedge i_clk) begin
    if (i_rst_n && dbuf_take) begin
      if (takes_seen - released >= 2) begin
        $display("ERROR: a third codeword was taken with two buffers unreleased");
        errors++;
      end
      takes_seen <= takes_seen + 1;
    end
  end

  initial begin
    string list;
    string item;
    int    pos;
    errors = 0;
    cycle = 0;
    hb_frees = 0;
    takes_seen = 0;
    srst_nxt = 1'b0;
    i_rst_n = 1'b0;
    if (!$value$plusargs("cases=%s", list)) begin
      $fatal(1, "no +cases= given");
    end
    pos = 0;
    for (int k = 0; k <= list.len(); k++) begin
      if (k == list.len() || list[k] == ",") begin
        item = list.substr(pos, k - 1);
        case_dirs.push_back(item);
        pos = k + 1;
      end
    end
    void'($urandom(7));
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    fork
      begin
        wait (results == case_dirs.size());
        repeat (50) @(negedge i_clk);
      end
      begin
        repeat (200000 * case_dirs.size()) @(negedge i_clk);
        $display("ERROR: timeout with %0d of %0d results", results, case_dirs.size());
        errors++;
      end
    join_any
    if (taken != case_dirs.size()) begin
      $display("ERROR: %0d of %0d descriptors taken", taken, case_dirs.size());
      errors++;
    end
    if (hb_frees != case_dirs.size()) begin
      $display("ERROR: %0d count buffer frees for %0d codewords", hb_frees, case_dirs.size());
      errors++;
    end
    if (dec_busy) begin
      $display("ERROR: sequencer still busy");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS: %0d codewords", case_dirs.size());
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
