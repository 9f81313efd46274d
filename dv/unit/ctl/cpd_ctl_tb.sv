// =============================================================================
// cpd_ctl_tb.sv : control unit testbench
// =============================================================================

module cpd_ctl_tb
  import cpd_pkg::*;
  import cpd_ctl_tb_pkg::*;
#(
    parameter int EN_ACQ = 1,
    parameter int MAX_M  = 128
);

  // ---------------------------------------------------------------------------
  // Datasheet values
  // ---------------------------------------------------------------------------
  // Register map of the Interface chapter, written out independently of the
  // RTL package.
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_ERROR = 12'h00C;
  localparam logic [11:0] A_FT_RATE = 12'h010;
  localparam logic [11:0] A_FT_PHASE = 12'h014;
  localparam logic [11:0] A_FT_START = 12'h018;
  localparam logic [11:0] A_FT_ARM = 12'h01C;
  localparam logic [11:0] A_FM_MODE = 12'h020;
  localparam logic [11:0] A_LOOP_GAIN = 12'h030;
  localparam logic [11:0] A_LOCK_THR = 12'h034;
  localparam logic [11:0] A_LOS = 12'h038;
  localparam logic [11:0] A_ACQ_DETECT = 12'h040;
  localparam logic [11:0] A_ACQ_SYNC = 12'h044;
  localparam logic [11:0] A_STATUS = 12'h080;
  localparam logic [11:0] A_TIMEBASE = 12'h084;
  localparam logic [11:0] A_BURST_NUM = 12'h088;
  localparam logic [11:0] A_CNT_CLEAR = 12'h0F0;
  localparam logic [11:0] A_CNT = 12'h100;
  localparam int NUM_COUNTERS = 18;

  localparam int C_EVENTS = 0;
  localparam int C_WIN_ERRORS = 1;
  localparam int C_BURSTS = 2;
  localparam int C_SYNCS = 3;
  localparam int C_SYNC_MISSES = 4;
  localparam int C_HDR_CORRECTED = 5;
  localparam int C_HDR_FAILED = 6;
  localparam int C_CW_ACCEPTED = 7;
  localparam int C_CW_DECODED = 8;
  localparam int C_CRC_PASSED = 9;
  localparam int C_CRC_FAILED = 10;
  localparam int C_ITERATIONS = 11;
  localparam int C_CW_DROPPED = 12;
  localparam int C_BURSTS_DROPPED = 13;
  localparam int C_TRUNCATED = 14;
  localparam int C_REC_OVERFLOW = 15;
  localparam int C_CW_DISCARDED = 16;
  localparam int C_DEC_BUSY = 17;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int SRST_LEN = 16;

  // Data beats by rate code
  function automatic int data_beats(input logic [1:0] rate);
    case (rate)
      2'd0: return 87;
      2'd1: return 131;
      default: return 175;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [11:0] awaddr, araddr;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;
  logic tvalid, tready, tlast, tuser;
  logic [63:0] tdata;

  logic srst;
  logic srst_nxt;
  logic [31:0] timebase;
  logic [3:0] evt_count = '0;
  logic [3:0] win_err_count = '0;
  logic ft_en, ft_arm, burst_stop, abort, fm_en, es_en;
  logic [31:0] ft_rate, ft_phase, ft_start;
  logic [3:0] loop_kp, loop_ki, los_level;
  logic [15:0] lock_thr;
  logic [7:0] los_syms;
  logic frame_start = 1'b0;
  field_e field = FIELD_NONE;
  logic lock = 1'b0;
  logic los = 1'b0;
  logic sync_found = 1'b0;
  logic sync_miss = 1'b0;
  logic acq_preset = 1'b0;
  logic new_preamble = 1'b0;
  logic [11:0] det_min;
  logic [7:0] det_bg_mul, sync_floor, sync_bg_mul;
  logic [9:0] sync_window;
  mode_t fm_mode;
  logic hdr_done = 1'b0;
  logic hdr_ok = 1'b0;
  logic hdr_corrected = 1'b0;
  mode_t hdr_mode = '0;
  logic cw_accept = 1'b0;
  logic [15:0] cw_burst_num = '0;
  logic [15:0] hdr_burst_num = '0;
  logic [6:0] cw_num = '0;
  logic drop = 1'b0;
  logic [6:0] drop_cw_num = '0;
  logic burst_done = 1'b0;
  logic [6:0] cw_index = '0;
  hb_state_e [HALF_BUFFERS-1:0] hb_state = '{default: HB_FREE};
  logic [3:0] iter_max;
  logic res_valid, res_ready, dec_busy;
  dec_result_t res;
  logic rd_en, rd_buf, release_buf, release_idx;
  logic [ 7:0] rd_addr;
  logic [63:0] rd_data;
  logic [ 1:0] hold;

  cpd_ctl #(
      .EN_ACQ(EN_ACQ),
      .MAX_M (MAX_M)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_axil_awvalid    (awvalid),
      .o_axil_awready    (awready),
      .i_axil_awaddr     (awaddr),
      .i_axil_awprot     (3'd0),
      .i_axil_wvalid     (wvalid),
      .o_axil_wready     (wready),
      .i_axil_wdata      (wdata),
      .i_axil_wstrb      (wstrb),
      .o_axil_bvalid     (bvalid),
      .i_axil_bready     (bready),
      .o_axil_bresp      (bresp),
      .i_axil_arvalid    (arvalid),
      .o_axil_arready    (arready),
      .i_axil_araddr     (araddr),
      .i_axil_arprot     (3'd0),
      .o_axil_rvalid     (rvalid),
      .i_axil_rready     (rready),
      .o_axil_rdata      (rdata),
      .o_axil_rresp      (rresp),
      .o_axis_tvalid     (tvalid),
      .i_axis_tready     (tready),
      .o_axis_tdata      (tdata),
      .o_axis_tlast      (tlast),
      .o_axis_tuser      (tuser),
      .o_srst            (srst),
      .o_srst_nxt        (srst_nxt),
      .o_timebase        (timebase),
      .i_evt_count       (evt_count),
      .i_win_err_count   (win_err_count),
      .o_ft_en           (ft_en),
      .o_ft_rate         (ft_rate),
      .o_ft_phase        (ft_phase),
      .o_ft_start        (ft_start),
      .o_ft_arm          (ft_arm),
      .o_loop_kp         (loop_kp),
      .o_loop_ki         (loop_ki),
      .o_lock_thr        (lock_thr),
      .o_los_syms        (los_syms),
      .o_los_level       (los_level),
      .o_burst_stop      (burst_stop),
      .i_frame_start     (frame_start),
      .i_field           (field),
      .i_lock            (lock),
      .i_los             (los),
      .o_det_min         (det_min),
      .o_det_bg_mul      (det_bg_mul),
      .o_sync_floor      (sync_floor),
      .o_sync_bg_mul     (sync_bg_mul),
      .o_sync_window     (sync_window),
      .i_acq_preset      (acq_preset),
      .i_new_preamble    (new_preamble),
      .i_sync_found      (sync_found),
      .i_sync_miss       (sync_miss),
      .o_fm_en           (fm_en),
      .o_fm_mode         (fm_mode),
      .o_abort           (abort),
      .i_hdr_done        (hdr_done),
      .i_hdr_ok          (hdr_ok),
      .i_hdr_corrected   (hdr_corrected),
      .i_hdr_mode        (hdr_mode),
      .i_hdr_burst_num   (hdr_burst_num),
      .i_cw_accept       (cw_accept),
      .i_cw_burst_num    (cw_burst_num),
      .i_cw_num          (cw_num),
      .i_drop            (drop),
      .i_drop_cw_num     (drop_cw_num),
      .i_burst_done      (burst_done),
      .i_cw_index        (cw_index),
      .i_hb_state        (hb_state),
      .o_es_en           (es_en),
      .o_iter_max        (iter_max),
      .i_res_valid       (res_valid),
      .i_res             (res),
      .o_res_ready       (res_ready),
      .i_dec_busy        (dec_busy),
      .o_out_rd_en       (rd_en),
      .o_out_rd_buf      (rd_buf),
      .o_out_rd_addr     (rd_addr),
      .i_out_rd_data     (rd_data),
      .o_dbuf_release    (release_buf),
      .o_dbuf_release_idx(release_idx),
      .o_dbuf_hold       (hold)
  );

  cpd_ctl_axil_bfm u_axil (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awaddr (awaddr),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bresp  (bresp),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_araddr (araddr),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rdata  (rdata),
      .i_rresp  (rresp)
  );

  cpd_ctl_axis_sink u_sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(tvalid),
      .o_tready(tready),
      .i_tdata (tdata),
      .i_tlast (tlast),
      .i_tuser (tuser)
  );

  cpd_ctl_dec_stub u_dec (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_srst_nxt   (srst_nxt),
      .o_res_valid  (res_valid),
      .o_res        (res),
      .i_res_ready  (res_ready),
      .o_dec_busy   (dec_busy),
      .i_rd_en      (rd_en),
      .i_rd_buf     (rd_buf),
      .i_rd_addr    (rd_addr),
      .o_rd_data    (rd_data),
      .i_release    (release_buf),
      .i_release_idx(release_idx),
      .i_hold       (hold)
  );

  int errors = 0;

  task automatic fail(input string msg);
    $display("ERROR [%0d]: %s", cycle, msg);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Expected records
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          is_cw;
    logic [63:0] status;
    logic [15:0] burst;
    logic [6:0]  cw;
    int          beats;
    bit          optional;
  } exp_rec_t;

  exp_rec_t expected[$];
  int delivered_cw = 0;
  int delivered_events = 0;
  int skipped_cw = 0;
  bit overflow_next = 1'b0;

  function automatic logic [63:0] status_word(
      input logic [3:0] rec_type, input bit crc, input bit overflow, input bit early,
      input logic [3:0] iterations, input logic [1:0] m, input logic [1:0] rate,
      input logic [6:0] cw, input logic [15:0] burst, input logic [15:0] nb, input logic [15:0] ns);
    return {
      ns, nb, burst[7:0], 1'b0, cw, rate, m, iterations, 1'b0, early, overflow, crc, rec_type
    };
  endfunction

  // Burst numbers as the testbench counts them
  int burst_count = 0;
  int cur_burst = 0;
  mode_t cur_mode;
  int accepted = 0;

  // ---------------------------------------------------------------------------
  // Stand-in front units
  // ---------------------------------------------------------------------------
  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // The header of a burst is decided hundreds of cycles after its frame pulse.
  // The stand-in keeps a few cycles, because a decision right after a start
  // belongs to the header that the start abandoned.
  localparam int HEADER_AFTER_START = 4;
  longint frame_start_cycle = -HEADER_AFTER_START;

  task automatic pulse_frame_start();
    frame_start_cycle = cycle;
    frame_start = 1'b1;
    field = FIELD_HEADER;
    tick();
    frame_start = 1'b0;
  endtask

  task automatic wait_header_time();
    while (cycle - frame_start_cycle < HEADER_AFTER_START) tick();
  endtask

  task automatic header(input bit ok, input mode_t mode, input bit corrected = 1'b0);
    wait_header_time();
    hdr_burst_num = 16'(burst_count);
    cur_burst = burst_count;
    burst_count++;
    hdr_done = 1'b1;
    hdr_ok = ok;
    hdr_corrected = corrected;
    hdr_mode = mode;
    tick();
    hdr_done = 1'b0;
    if (ok) begin
      cur_mode = mode;
      field = FIELD_PAD;
      tick(2);
      field = FIELD_PAYLOAD;
    end else begin
      field = FIELD_NONE;
      expected.push_back('{is_cw: 0,
                         status:
                         status_word
                         (
                             4'd3,
                             0,
                             overflow_next,
                             0,
                             0,
                             mode.m_code,
                             mode.rate,
                             0,
                             16'(
                             cur_burst
                             ),
                             0,
                             0
                         ),
                         burst: 16'(cur_burst), cw: 0, beats: 0, optional: 0});
      overflow_next = 1'b0;
    end
  endtask

  task automatic accept_cw(input int cw);
    dec_result_t r;
    r = '0;
    r.crc_ok = 1'($urandom_range(1, 0));
    r.early_stop = 1'($urandom_range(1, 0));
    r.iterations = 4'($urandom_range(8, 1));
    r.m_code = cur_mode.m_code;
    r.rate = cur_mode.rate;
    r.burst_num = 16'(cur_burst);
    r.cw_num = 7'(cw);
    r.ns = 16'($urandom());
    r.nb = 16'($urandom());
    cw_accept = 1'b1;
    cw_burst_num = 16'(cur_burst);
    cw_num = 7'(cw);
    tick();
    cw_accept = 1'b0;
    if (srst) return;
    u_dec.push(r);
    accepted++;
    expected.push_back('{is_cw: 1,
                       status:
                       status_word
                       (
                           4'd0,
                           r.crc_ok,
                           overflow_next,
                           r.early_stop,
                           r.iterations,
                           r.m_code,
                           r.rate,
                           r.cw_num,
                           r.burst_num,
                           r.nb,
                           r.ns
                       ),
                       burst: r.burst_num, cw: r.cw_num, beats: data_beats(r.rate), optional: 0
                       });
    overflow_next = 1'b0;
  endtask

  task automatic drop_cw(input int cw);
    drop = 1'b1;
    drop_cw_num = 7'(cw);
    tick();
    drop = 1'b0;
    expected.push_back('{is_cw: 0,
                       status:
                       status_word
                       (
                           4'd1,
                           0,
                           overflow_next,
                           0,
                           0,
                           cur_mode.m_code,
                           cur_mode.rate,
                           7'(
                           cw
                           ),
                           16'(
                           cur_burst
                           ),
                           0,
                           0
                       ),
                       burst: 16'(cur_burst), cw: 7'(cw), beats: 0, optional: 0});
    overflow_next = 1'b0;
  endtask

  task automatic truncate_by_los(input int cw);
    los = 1'b1;
    cw_index = 7'(cw);
    tick();
    los   = 1'b0;
    field = FIELD_NONE;
    expected.push_back('{is_cw: 0,
                       status:
                       status_word
                       (
                           4'd2,
                           0,
                           overflow_next,
                           0,
                           0,
                           cur_mode.m_code,
                           cur_mode.rate,
                           7'(
                           cw
                           ),
                           16'(
                           cur_burst
                           ),
                           0,
                           0
                       ),
                       burst: 16'(cur_burst), cw: 7'(cw), beats: 0, optional: 0});
    overflow_next = 1'b0;
  endtask

  task automatic end_burst();
    burst_done = 1'b1;
    tick();
    burst_done = 1'b0;
    field = FIELD_NONE;
  endtask

  function automatic mode_t random_mode();
    mode_t m;
    m.m_code = m_code_e'($urandom_range((MAX_M == 128) ? 3 : 2, 0));
    m.rate = rate_e'($urandom_range(2, 0));
    m.count_minus1 = 7'($urandom_range(5, 0));
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // Each record is taken from the sink as it completes and compared with the
  // front of the expected queue. Optional entries are records that a soft
  // reset may have discarded, and are skipped when they do not appear.
  bit in_record = 1'b0;
  exp_rec_t cur;
  int beat_index;

  bit sb_enable = 1'b1;

  always @(negedge clk) begin
    while (sb_enable && u_sink.beats.size() > 0) begin
      automatic axis_beat_t b = u_sink.beats.pop_front();
      if (!in_record) begin
        if (!b.user) begin
          fail($sformatf("data beat %016h outside a record", b.data));
          continue;
        end
        while (expected.size() > 0 && expected[0].optional && expected[0].status != b.data) begin
          if (expected[0].is_cw) skipped_cw++;
          void'(expected.pop_front());
        end
        if (expected.size() == 0) begin
          fail($sformatf("unexpected status beat %016h", b.data));
          continue;
        end
        cur = expected.pop_front();
        if (b.data !== cur.status) begin
          fail($sformatf("status %016h, expected %016h", b.data, cur.status));
        end
        if (b.last !== !cur.is_cw) fail("tlast wrong on status beat");
        in_record  = cur.is_cw && !b.last;
        beat_index = 0;
        if (cur.is_cw) delivered_cw++;
        else delivered_events++;
      end else begin
        if (b.user) fail("tuser set on a data beat");
        if (b.data !== u_dec.beat_data(cur.burst, cur.cw, beat_index)) begin
          fail($sformatf("burst %0d cw %0d beat %0d = %016h", cur.burst, cur.cw, beat_index, b.data
               ));
        end
        if (b.last !== (beat_index == cur.beats - 1)) begin
          fail($sformatf("tlast %0b at beat %0d of %0d", b.last, beat_index, cur.beats));
        end
        beat_index++;
        if (b.last) in_record = 1'b0;
      end
    end
  end

  task automatic wait_drained(input int limit = 200000);
    int n = 0;
    while ((expected.size() > 0 || in_record) && n < limit) begin
      tick();
      n++;
    end
    if (n >= limit) fail($sformatf("output did not drain, %0d records left", expected.size()));
  endtask

  task automatic read_counter(input int index, output logic [31:0] value);
    u_axil.read(A_CNT + 12'(4 * index), value);
  endtask

  task automatic expect_counter(input int index, input longint value);
    logic [31:0] v;
    read_counter(index, v);
    if (v !== 32'(value)) fail($sformatf("counter %0d = %0d, expected %0d", index, v, value));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "cpd_ctl_tests.svh"

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("TEST=%s", test)) test = "regs";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    tick(5);
    @(negedge clk);
    rst_n = 1'b1;
    tick();
    case (test)
      "regs": test_regs();
      "records": test_records();
      "srst": test_srst();
      "srst_states": test_srst_states();
      "long_stall": test_long_stall();
      "abandon": test_abandon();
      "overflow": test_overflow();
      "reset": test_reset();
      "live": test_live();
      "arm_race": test_arm_race();
      "stale_header": test_stale_header();
      "start_drain": test_start_drain();
      "arm_enable": test_arm_enable();
      default: fail({"unknown test ", test});
    endcase
    errors += u_axil.errors + u_dec.errors;
    if (errors == 0) begin
      $display("PASS %s", test);
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d errors", test, errors);
    end
  end

  initial begin
    #20000000;
    $fatal(1, "FAIL: timeout");
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic srst_last;
  logic srst_start;

  always @(posedge clk) srst_last <= srst;

  assign srst_start = rst_n && srst && !srst_last;

  cp_srst_idle :
  cover property (@(posedge clk) srst_start && u_dut.u_burst.state_r == cpd_ctl_pkg::BST_IDLE);
  cp_srst_search :
  cover property (@(posedge clk) srst_start && u_dut.u_burst.state_r == cpd_ctl_pkg::BST_SEARCH);
  cp_srst_sync :
  cover property (@(posedge clk) srst_start && u_dut.u_burst.state_r == cpd_ctl_pkg::BST_SYNC);
  cp_srst_header :
  cover property (@(posedge clk) srst_start && u_dut.u_burst.state_r == cpd_ctl_pkg::BST_HEADER);
  cp_srst_pad :
  cover property (@(posedge clk) srst_start && u_dut.u_burst.state_r == cpd_ctl_pkg::BST_PAD);
  cp_srst_payload :
  cover property (@(posedge clk) srst_start && u_dut.u_burst.state_r == cpd_ctl_pkg::BST_PAYLOAD);

  cp_trunc_header :
  cover property (@(posedge clk) u_dut.u_burst.abandon
                  && u_dut.u_burst.state_r == cpd_ctl_pkg::BST_HEADER);
  cp_trunc_pad :
  cover property (@(posedge clk) u_dut.u_burst.abandon
                  && u_dut.u_burst.state_r == cpd_ctl_pkg::BST_PAD);
  cp_trunc_payload :
  cover property (@(posedge clk) u_dut.u_burst.ends_early);

  // A stall is counted from the first cycle with tvalid and no ready up to
  // the transfer that ends it
  int   stall;
  logic stall_end;

  always @(posedge clk) begin
    if (!rst_n || !tvalid) stall <= 0;
    else if (!tready) stall <= stall + 1;
    else stall <= 0;
  end

  assign stall_end = rst_n && tvalid && tready;

  cp_stall_1_3 :
  cover property (@(posedge clk) stall_end && stall inside {[1 : 3]});
  cp_stall_4_63 :
  cover property (@(posedge clk) stall_end && stall inside {[4 : 63]});
  cp_stall_64_1023 :
  cover property (@(posedge clk) stall_end && stall inside {[64 : 1023]});
  cp_stall_1024 :
  cover property (@(posedge clk) stall_end && stall >= 1024);

endmodule
