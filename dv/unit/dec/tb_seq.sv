// =============================================================================
// tb_seq.sv : decode sequencer schedule, early stop and soft reset
// =============================================================================

module tb_seq;
  import cpd_pkg::*;

  localparam int CODEWORDS = 64;
  localparam int SRST_CYCLES = 16;
  localparam int PHASES = 5;
  localparam int NEVER = 9;

  logic clk;
  logic rst_n;
  logic srst;
  logic srst_nxt;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                       desc_valid;
  cw_desc_t                   desc;
  logic                       desc_ready;
  logic                       hb_free;
  logic                       es_en;
  logic          [ITER_W-1:0] iter_max;
  logic                       res_valid;
  dec_result_t                res;
  logic                       res_ready;
  logic                       dec_busy;
  logic                       inner_start;
  m_code_e                    inner_m_code;
  logic                       inner_first;
  metric_table_t              inner_metric;
  logic                       inner_done;
  logic                       outer_start;
  rate_e                      outer_rate;
  logic                       outer_first;
  logic                       outer_dbuf;
  logic                       outer_done;
  logic                       sel_outer;
  logic          [ DBUFS-1:0] dbuf_free;
  logic                       dbuf_take;
  logic                       dbuf_take_idx;
  logic                       crc_start;
  logic                       crc_buf;
  rate_e                      crc_rate;
  logic                       crc_done;
  logic                       crc_ok;

  cpd_seq u_seq (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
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

  // ---------------------------------------------------------------------------
  // Codeword plans
  // ---------------------------------------------------------------------------
  // Each codeword passes its CRC from iteration pass_iter on. The first seven
  // stop early after 1 to 7 iterations, the rest are drawn at random, with
  // iteration limits outside 1 to 8 among them.
  bit es_of       [CODEWORDS];
  int iter_max_of [CODEWORDS];
  int pass_iter_of[CODEWORDS];
  int m_of        [CODEWORDS];
  int rate_of     [CODEWORDS];

  function automatic int limit_of(int c);
    if (iter_max_of[c] == 0) return 1;
    if (iter_max_of[c] > MAX_ITER) return MAX_ITER;
    return iter_max_of[c];
  endfunction

  // Iterations, early stop and CRC flag of the result, from the decoder
  // chapter: a pass of iteration i is checked in inner phase i + 1
  function automatic void expected_of(int c, output int iterations, output bit early,
                                      output bit crc);
    int limit;
    limit      = limit_of(c);
    iterations = limit;
    early      = 1'b0;
    crc        = pass_iter_of[c] <= limit;
    if (es_of[c]) begin
      for (int i = limit - 1; i >= 1; i--) begin
        if (i >= pass_iter_of[c]) begin
          iterations = i;
          early      = 1'b1;
          crc        = 1'b1;
        end
      end
    end
  endfunction

  initial begin
    for (int c = 0; c < CODEWORDS; c++) begin
      if (c < 7) begin
        es_of[c]        = 1'b1;
        iter_max_of[c]  = 8;
        pass_iter_of[c] = c + 1;
      end else begin
        es_of[c]        = $urandom_range(1) == 1;
        iter_max_of[c]  = ($urandom_range(5) == 0) ? $urandom_range(15) : $urandom_range(1, 4);
        pass_iter_of[c] = $urandom_range(1, NEVER);
      end
      m_of[c]    = $urandom_range(3);
      rate_of[c] = $urandom_range(2);
    end
  end

  // ---------------------------------------------------------------------------
  // Soft reset plan
  // ---------------------------------------------------------------------------
  // One soft reset in each phase: idle, inner, outer, final CRC pass and a
  // result waiting in the queue. Phase p is armed once 9 + 10p codewords
  // have been offered.
  typedef enum int {
    PH_IDLE   = 0,
    PH_INNER  = 1,
    PH_OUTER  = 2,
    PH_CRC    = 3,
    PH_RESULT = 4
  } phase_e;

  // A phase that ends in the next cycle does not count, so the soft reset
  // still finds the sequencer in it
  function automatic bit in_phase(int phase);
    case (phase)
      PH_IDLE:   return u_seq.state_r == 4'd0 && !u_seq.fin_pend_r && !res_valid && !desc_valid;
      PH_INNER:  return u_seq.state_r == 4'd2 && inner_left > 1;
      PH_OUTER:  return u_seq.state_r == 4'd4 && outer_left > 1;
      PH_CRC:    return u_seq.fin_pend_r && crc_left > 1;
      PH_RESULT: return res_valid;
      default:   return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks, one synchronous process
  // ---------------------------------------------------------------------------
  int cycle;
  int errors;
  int offered;
  int taken_q        [        $];
  int dbuf_of        [CODEWORDS];
  int inners         [CODEWORDS];
  int outers         [CODEWORDS];
  int hb_frees       [CODEWORDS];
  int results;
  int discarded;
  int dec_cw;
  int inner_left;
  int outer_left;
  int crc_left;
  bit crc_pass;
  int release_left   [    DBUFS];
  bit held           [    DBUFS];
  int armed;
  int srst_left;
  int srst_done      [   PHASES];
  int srst_after_end;

  // The unit registers its soft reset, so the decision to reset is taken in
  // the middle of the cycle before and drives srst_nxt ahead of srst
  bit srst_fire;

  always @(negedge clk) begin
    srst_fire = rst_n && srst_left == 0 && armed >= 0 && in_phase(armed) && $urandom_range(3) == 0;
  end

  assign srst_nxt = srst_fire || (srst_left > 1);

  task automatic fail(string text);
    $display("ERROR: cycle %0d %s", cycle, text);
    errors++;
  endtask

  task automatic check_result(dec_result_t r);
    int c;
    int want_iter;
    bit want_early;
    bit want_crc;
    int want_inners;
    if (taken_q.size() == 0) begin
      fail("result with no codeword taken");
      return;
    end
    c = taken_q.pop_front();
    expected_of(c, want_iter, want_early, want_crc);
    want_inners = want_early ? want_iter + 1 : want_iter;
    if (int'(r.cw_num) != c || r.burst_num != 16'h5a00 + 16'(c) || int'(r.m_code) != m_of[c]
        || int'(r.rate) != rate_of[c] || int'(r.ns) != c * 7 + 3 || int'(r.nb) != c * 11 + 5
        || int'(r.dbuf) != dbuf_of[c])
      fail($sformatf("result of codeword %0d carries the wrong descriptor (cw %0d)", c, r.cw_num));
    if (int'(r.iterations) != want_iter || r.early_stop != want_early || r.crc_ok != want_crc)
      fail($sformatf(
           "codeword %0d: iterations %0d early %0d crc %0d, expected %0d %0d %0d",
           c,
           r.iterations,
           r.early_stop,
           r.crc_ok,
           want_iter,
           want_early,
           want_crc
           ));
    if (inners[c] != want_inners || outers[c] != want_iter)
      fail($sformatf(
           "codeword %0d: %0d inner and %0d outer phases, expected %0d and %0d",
           c,
           inners[c],
           outers[c],
           want_inners,
           want_iter
           ));
    if (hb_frees[c] != 1)
      fail($sformatf("codeword %0d: count buffers freed %0d times", c, hb_frees[c]));
    results++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      desc_valid     <= 1'b0;
      res_ready      <= 1'b0;
      inner_done     <= 1'b0;
      outer_done     <= 1'b0;
      crc_done       <= 1'b0;
      crc_ok         <= 1'b0;
      dbuf_free      <= '1;
      srst           <= 1'b0;
      offered        <= 0;
      inner_left     <= 0;
      outer_left     <= 0;
      crc_left       <= 0;
      srst_left      <= 0;
      srst_after_end <= 0;
      armed          <= -1;
    end else if (srst_left > 0) begin
      // Soft reset in progress, every request is dropped
      srst_left <= srst_left - 1;
      if (srst_left == 1) begin
        srst           <= 1'b0;
        srst_after_end <= 2;
      end
    end else begin
      if (srst_after_end > 0) begin
        srst_after_end <= srst_after_end - 1;
        if (srst_after_end == 1 && (dec_busy || res_valid))
          fail("sequencer busy or result queued after a soft reset");
      end

      // Descriptor taken
      if (desc_valid && desc_ready) begin
        if (!dbuf_free[dbuf_take_idx] || !dbuf_take) fail("take without a free decision buffer");
        taken_q.push_back(offered);
        dbuf_of[offered] = int'(dbuf_take_idx);
        dec_cw           = offered;
        dbuf_free[dbuf_take_idx] <= 1'b0;
        desc_valid               <= 1'b0;
        offered                  <= offered + 1;
      end else if (!desc_valid && offered < CODEWORDS && armed != PH_IDLE && $urandom_range(
              3
          ) == 0) begin
        desc_valid     <= 1'b1;
        desc           <= '0;
        desc.m_code    <= m_code_e'(m_of[offered]);
        desc.rate      <= rate_e'(rate_of[offered]);
        desc.cw_num    <= CW_COUNT_W'(offered);
        desc.burst_num <= 16'h5a00 + 16'(offered);
        desc.ns        <= 16'(offered * 7 + 3);
        desc.nb        <= 16'(offered * 11 + 5);
        es_en          <= es_of[offered];
        iter_max       <= ITER_W'(iter_max_of[offered]);
      end

      // Inner phase stand-in
      inner_done <= 1'b0;
      if (inner_start) begin
        inners[dec_cw]++;
        if (int'(inner_m_code) != m_of[dec_cw] || inner_first != (inners[dec_cw] == 1))
          fail($sformatf("inner start of codeword %0d with the wrong mode or first flag", dec_cw));
        inner_left <= $urandom_range(40, 400);
      end else if (inner_left > 0) begin
        inner_left <= inner_left - 1;
        if (inner_left == 1) inner_done <= 1'b1;
      end

      // Outer phase stand-in
      outer_done <= 1'b0;
      if (outer_start) begin
        if (int'(outer_rate) != rate_of[dec_cw] || int'(outer_dbuf) != dbuf_of[dec_cw])
          fail($sformatf("outer start of codeword %0d with the wrong rate or buffer", dec_cw));
        outer_left <= $urandom_range(40, 700);
      end else if (outer_left > 0) begin
        outer_left <= outer_left - 1;
        if (outer_left == 1) begin
          outer_done <= 1'b1;
          outers[dec_cw]++;
        end
      end

      // CRC pass stand-in, over the decisions of the last outer phase
      crc_done <= 1'b0;
      if (crc_start) begin
        if (crc_left > 0) fail("CRC pass started while another runs");
        if (int'(crc_buf) != dbuf_of[dec_cw] || int'(crc_rate) != rate_of[dec_cw])
          fail($sformatf("CRC pass of codeword %0d with the wrong buffer or rate", dec_cw));
        crc_pass = outers[dec_cw] >= pass_iter_of[dec_cw];
        crc_left <= $urandom_range(20, 240);
      end else if (crc_left > 0) begin
        crc_left <= crc_left - 1;
        if (crc_left == 1) begin
          crc_done <= 1'b1;
          crc_ok   <= crc_pass;
        end
      end

      if (hb_free) hb_frees[dec_cw]++;

      // Result sink and decision buffer release
      if (res_valid && res_ready) begin
        check_result(res);
        held[res.dbuf]         = 1'b1;
        release_left[res.dbuf] = $urandom_range(1, 300);
      end
      res_ready <= armed != PH_RESULT && $urandom_range(2) == 0;
      for (int b = 0; b < DBUFS; b++) begin
        if (held[b]) begin
          release_left[b]--;
          if (release_left[b] == 0) begin
            held[b] = 1'b0;
            dbuf_free[b] <= 1'b1;
          end
        end
      end

      // Soft reset once the armed phase is seen
      if (armed < 0) begin
        for (int p = 0; p < PHASES; p++)
        if (srst_done[p] == 0 && offered >= 9 + 10 * p && armed < 0) armed <= p;
      end else if (srst_fire) begin
        srst_done[armed]++;
        armed      <= -1;
        srst       <= 1'b1;
        srst_left  <= SRST_CYCLES;
        desc_valid <= 1'b0;
        res_ready  <= 1'b0;
        inner_done <= 1'b0;
        outer_done <= 1'b0;
        crc_done   <= 1'b0;
        inner_left <= 0;
        outer_left <= 0;
        crc_left   <= 0;
        discarded += taken_q.size();
        taken_q.delete();
        // An offered codeword goes with the count buffers
        if (desc_valid && !desc_ready) begin
          discarded++;
          offered <= offered + 1;
        end
        // A buffer held by the output stays held
        for (int b = 0; b < DBUFS; b++) if (!held[b]) dbuf_free[b] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    errors    = 0;
    cycle     = 0;
    results   = 0;
    discarded = 0;
    dec_cw    = 0;
    rst_n     = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (offered == CODEWORDS && taken_q.size() == 0 && !desc_valid && !res_valid);
      begin
        repeat (2_000_000) @(posedge clk);
        fail("time-out");
      end
    join_any
    repeat (20) @(posedge clk);
    if (results + discarded != CODEWORDS)
      fail($sformatf("%0d results and %0d discarded of %0d codewords", results, discarded, CODEWORDS
           ));
    for (int p = 0; p < PHASES; p++)
    if (srst_done[p] != 1)
      fail($sformatf("soft reset in phase %0d ran %0d times", p, srst_done[p]));
    if (errors == 0)
      $display("PASS: %0d results, %0d discarded by soft resets", results, discarded);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic srst_last;
  logic srst_start;
  logic res_fire;

  always @(posedge clk) srst_last <= srst;

  assign srst_start = rst_n && srst && !srst_last;
  assign res_fire   = res_valid && res_ready;

  cp_srst_dec_idle :
  cover property (@(posedge clk) srst_start && u_seq.state_r == 4'd0);
  cp_srst_dec_inner :
  cover property (@(posedge clk) srst_start && u_seq.state_r inside {4'd1, 4'd2});
  cp_srst_dec_outer :
  cover property (@(posedge clk) srst_start && u_seq.state_r inside {4'd3, 4'd4});
  cp_srst_dec_crc :
  cover property (@(posedge clk) srst_start && (u_seq.state_r == 4'd5 || u_seq.fin_pend_r));
  cp_srst_dec_result :
  cover property (@(posedge clk) srst_start && (u_seq.state_r == 4'd6 || res_valid));

  cp_stop_1 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 1);
  cp_stop_2 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 2);
  cp_stop_3 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 3);
  cp_stop_4 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 4);
  cp_stop_5 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 5);
  cp_stop_6 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 6);
  cp_stop_7 :
  cover property (@(posedge clk) res_fire && res.early_stop && res.iterations == 7);

endmodule
