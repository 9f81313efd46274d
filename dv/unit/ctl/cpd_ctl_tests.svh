// =============================================================================
// cpd_ctl_tests.svh : control unit test sequences
// =============================================================================

// -----------------------------------------------------------------------------
// Register table
// -----------------------------------------------------------------------------
typedef enum {
  ACC_RO,
  ACC_RW,
  ACC_WO,
  ACC_W1C
} access_e;

typedef struct {
  logic [11:0]     addr;
  access_e access;
  logic [31:0]     reset;
  logic [31:0]     mask;
} reg_spec_t;

function automatic logic [31:0] ctrl_reset();
  return 32'h0000_0800 | ((EN_ACQ == 0) ? 32'h4 : 32'h0);
endfunction

function automatic logic [31:0] ctrl_mask();
  return 32'h0000_0F19 | ((EN_ACQ == 0) ? 32'h0 : 32'h4);
endfunction

function automatic logic [31:0] version_value();
  return {8'(MAX_M), 7'd0, 1'(EN_ACQ != 0), 8'd1, 8'd0};
endfunction

function automatic logic [31:0] status_reset();
  return (EN_ACQ != 0) ? 32'h1 : 32'h0;
endfunction

reg_spec_t reg_table[$];

task automatic build_table();
  reg_table = {};
  reg_table.push_back('{A_ID, ACC_RO, 32'h4350_4430, '0});
  reg_table.push_back('{A_VERSION, ACC_RO, version_value(), '0});
  reg_table.push_back('{A_CTRL, ACC_RW, ctrl_reset(), ctrl_mask()});
  reg_table.push_back('{A_ERROR, ACC_W1C, 32'h0, 32'h3});
  reg_table.push_back('{A_FT_RATE, ACC_RW, 32'h0800_0000, '1});
  reg_table.push_back('{A_FT_PHASE, ACC_RW, 32'h0, '1});
  reg_table.push_back('{A_FT_START, ACC_RW, 32'h0, '1});
  reg_table.push_back('{A_FT_ARM, ACC_WO, 32'h0, '0});
  reg_table.push_back('{A_FM_MODE, ACC_RW, 32'h8, 32'h7FF});
  reg_table.push_back('{A_LOOP_GAIN, ACC_RW, 32'hB09, 32'hF0F});
  reg_table.push_back('{A_LOCK_THR, ACC_RW, 32'h200, 32'hFFFF});
  reg_table.push_back('{A_LOS, ACC_RW, 32'h218, 32'hFFF});
  reg_table.push_back('{A_ACQ_DETECT, ACC_RW, 32'h0010_0020, 32'h00FF_0FFF});
  reg_table.push_back('{A_ACQ_SYNC, ACC_RW, 32'h0190_0E74, 32'h03FF_FFFF});
  reg_table.push_back('{A_STATUS, ACC_RO, status_reset(), '0});
  reg_table.push_back('{A_BURST_NUM, ACC_RO, 32'h0, '0});
  reg_table.push_back('{A_CNT_CLEAR, ACC_WO, 32'h0, '0});
  for (int c = 0; c < NUM_COUNTERS; c++) begin
    reg_table.push_back('{A_CNT + 12'(4 * c), ACC_RO, 32'h0, '0});
  end
endtask

task automatic check_reset_values();
  build_table();
  foreach (reg_table[i]) begin
    u_axil.expect_read(reg_table[i].addr, reg_table[i].reset);
  end
endtask

task automatic expect_enables(input logic [31:0] ctrl);
  if (ft_en !== ctrl[2] || fm_en !== ctrl[3] || es_en !== ctrl[4]) begin
    fail($sformatf("enables FT %0b FM %0b ES %0b, CTRL %08h", ft_en, fm_en, es_en, ctrl));
  end
endtask

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
task automatic test_regs();
  logic [31:0] v;
  logic [31:0] t0;
  logic [1:0] resp;
  longint clear_cycle;
  logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_5A5A, 32'h5A5A_A5A5};
  logic [11:0] reserved[4] = '{12'h03C, 12'h048, 12'h05C, 12'h07C};
  logic [11:0] unmapped[8] = '{
      12'h024,
      12'h02C,
      12'h08C,
      12'h0EC,
      12'h0F4,
      12'h148,
      12'h800,
      12'hFFC
  };
  int iters[6] = '{0, 1, 5, 8, 9, 15};

  check_reset_values();
  expect_enables(ctrl_reset());
  if (det_min !== 12'd32 || det_bg_mul !== 8'd16 || sync_floor !== 8'd116
      || sync_bg_mul !== 8'd14 || sync_window !== 10'd400) begin
    fail("acquisition settings differ from their defaults");
  end

  // Access types with walking patterns
  foreach (reg_table[i]) begin
    reg_spec_t r = reg_table[i];
    if (r.addr == A_FM_MODE || r.addr == A_CNT_CLEAR || r.addr == A_FT_ARM) continue;
    foreach (patterns[p]) begin
      logic [31:0] pattern;
      logic [31:0] want;
      pattern = patterns[p];
      // SOFT_RESET and ITER_MAX are checked on their own below
      if (r.addr == A_CTRL) pattern = (pattern & ~32'h2 & ~32'hF00) | 32'h300;
      u_axil.write(r.addr, pattern);
      case (r.access)
        ACC_RW:  want = (r.reset & ~r.mask) | (pattern & r.mask);
        ACC_W1C: want = 32'h0;
        default: want = r.reset;
      endcase
      if (r.addr == A_STATUS) continue;
      u_axil.expect_read(r.addr, want);
      if (r.addr == A_CTRL) expect_enables(want);
    end
    if (r.access == ACC_RW) u_axil.write(r.addr, r.reset);
  end

  // Acquisition settings reach their ports
  u_axil.write(A_ACQ_DETECT, 32'h00AB_0CDE);
  u_axil.write(A_ACQ_SYNC, 32'h0123_4567);
  if (det_min !== 12'hCDE || det_bg_mul !== 8'hAB || sync_floor !== 8'h67
      || sync_bg_mul !== 8'h45 || sync_window !== 10'h123) begin
    fail("acquisition settings do not follow their registers");
  end
  u_axil.write(A_ACQ_DETECT, 32'h0010_0020);
  u_axil.write(A_ACQ_SYNC, 32'h0190_0E74);

  // Write-only registers read zero
  u_axil.expect_read(A_FT_ARM, 32'h0);
  u_axil.expect_read(A_CNT_CLEAR, 32'h0);

  // Reserved and unmapped addresses
  foreach (reserved[i]) begin
    logic [11:0] a = reserved[i];
    u_axil.write(a, 32'hFFFF_FFFF, OKAY);
    u_axil.expect_read(a, 32'h0, '1, OKAY);
  end
  foreach (unmapped[i]) begin
    logic [11:0] a = unmapped[i];
    u_axil.write(a, 32'hFFFF_FFFF, SLVERR);
    u_axil.expect_read(a, 32'h0, '1, SLVERR);
  end

  // Low address bits are ignored
  u_axil.expect_read(A_ID + 12'h3, 32'h4350_4430);

  // Byte strobes
  u_axil.write(A_FT_PHASE, 32'h1122_3344);
  u_axil.write_strb(A_FT_PHASE, 32'hAABB_CCDD, 4'b0100, resp);
  u_axil.expect_read(A_FT_PHASE, 32'h11BB_3344);
  u_axil.write(A_FT_PHASE, 32'h0);

  // Iteration limit clamp
  foreach (iters[i]) begin
    int w = iters[i];
    int want = (w == 0) ? 1 : (w > 8) ? 8 : w;
    u_axil.write(A_CTRL, (ctrl_reset() & ~32'hF00) | 32'(w << 8));
    u_axil.expect_read(A_CTRL, 32'(want << 8), 32'hF00);
    if (iter_max !== 4'(want)) fail($sformatf("o_iter_max %0d, expected %0d", iter_max, want));
  end
  u_axil.write(A_CTRL, ctrl_reset());

  // Forced mode refusal
  u_axil.write(A_FM_MODE, 32'h0000_0125);
  u_axil.expect_read(A_FM_MODE, 32'h0000_0125);
  u_axil.write(A_FM_MODE, 32'h0000_000D, SLVERR);
  u_axil.expect_read(A_FM_MODE, 32'h0000_0125);
  u_axil.expect_read(A_ERROR, 32'h1);
  u_axil.write(A_ERROR, 32'h1);
  u_axil.expect_read(A_ERROR, 32'h0);
  u_axil.write(A_FM_MODE, 32'h0000_0003, (MAX_M == 64) ? SLVERR : OKAY);
  u_axil.expect_read(A_FM_MODE, (MAX_M == 64) ? 32'h125 : 32'h3);
  u_axil.expect_read(A_ERROR, (MAX_M == 64) ? 32'h1 : 32'h0);
  u_axil.write(A_ERROR, 32'h3);
  u_axil.write(A_FM_MODE, 32'h8);

  // Arm captures the forced timing words
  u_axil.write(A_CTRL, ctrl_reset() | 32'h4);
  u_axil.write(A_FT_RATE, 32'h0800_0123);
  u_axil.write(A_FT_PHASE, 32'h0300_0000);
  u_axil.write(A_FT_START, 32'h0001_0000);
  u_axil.expect_read(A_STATUS, 32'h0, 32'h10);
  u_axil.write(A_FT_ARM, 32'h1);
  u_axil.expect_read(A_STATUS, 32'h10, 32'h10);
  if (ft_rate !== 32'h0800_0123 || ft_phase !== 32'h0300_0000 || ft_start !== 32'h0001_0000)
    fail("armed words differ from the registers");
  u_axil.write(A_FT_RATE, 32'h0800_0456);
  if (ft_rate !== 32'h0800_0123) fail("armed rate changed by a later write");
  if (EN_ACQ != 0) begin
    u_axil.write(A_CTRL, ctrl_reset());
    u_axil.expect_read(A_STATUS, 32'h0, 32'h10);
  end

  // Status fields from the half-buffers and lock
  hb_state = '{HB_DECODING, HB_FULL, HB_FILLING, HB_FREE};
  lock = 1'b1;
  u_axil.expect_read(A_STATUS, 32'h0000_E408, 32'h0000_FF08);
  hb_state = '{default: HB_FREE};
  lock = 1'b0;

  // Time base advances by one a cycle between read acceptances
  begin
    logic   [31:0] t1;
    longint        c0;
    u_axil.read(A_TIMEBASE, t0);
    c0 = u_axil.ar_cycle;
    u_axil.read(A_TIMEBASE, t1);
    if (t1 - t0 != 32'(u_axil.ar_cycle - c0)) fail("time base does not count cycles");
  end

  // Counters, clear and clear meeting an increment
  tick();
  evt_count = 4'd5;
  win_err_count = 4'd3;
  tick(100);
  evt_count = 4'd0;
  win_err_count = 4'd0;
  tick();
  expect_counter(C_EVENTS, 800);
  expect_counter(C_WIN_ERRORS, 300);
  u_axil.write(A_CNT + 12'(4 * C_EVENTS), 32'h0);
  expect_counter(C_EVENTS, 800);
  evt_count = 4'd3;
  u_axil.write(A_CNT_CLEAR, 32'h1);
  clear_cycle = (u_axil.aw_cycle > u_axil.w_cycle) ? u_axil.aw_cycle : u_axil.w_cycle;
  read_counter(C_EVENTS, v);
  if (v !== 32'(3 * (u_axil.ar_cycle - clear_cycle)))
    fail($sformatf("events after clear %0d, expected %0d", v, 3 * (u_axil.ar_cycle - clear_cycle)));
  evt_count = 4'd0;
  expect_counter(C_WIN_ERRORS, 0);

  // Saturation, from a value loaded into the counter
  u_dut.u_counters.count_r[C_EVENTS] = 32'hFFFF_FFF0;
  evt_count = 4'd8;
  tick(4);
  evt_count = 4'd0;
  expect_counter(C_EVENTS, 32'hFFFF_FFFF);
  u_axil.write(A_CNT_CLEAR, 32'h1);
  expect_counter(C_EVENTS, 0);
endtask

// -----------------------------------------------------------------------------
// Bursts and records
// -----------------------------------------------------------------------------
int exp_bursts = 0;
int exp_hdr_failed = 0;
int exp_hdr_corrected = 0;
int exp_truncated = 0;
int exp_cw_dropped = 0;
int exp_bursts_dropped = 0;
bit stop_traffic = 1'b0;

function automatic int outstanding();
  return accepted - delivered_cw - skipped_cw;
endfunction

task automatic run_bursts(input int bursts, input int max_gap);
  bit start_pending = 1'b0;
  for (int b = 0; b < bursts && !stop_traffic; b++) begin
    mode_t mode;
    int choice;
    if (!start_pending) pulse_frame_start();
    start_pending = 1'b0;
    exp_bursts++;
    tick($urandom_range(10, 2));
    mode = random_mode();
    if ($urandom_range(9, 0) == 0) begin
      header(1'b0, mode);
      exp_hdr_failed++;
      continue;
    end
    choice = $urandom_range(1, 0);
    header(1'b1, mode, 1'(choice));
    if (choice == 1) exp_hdr_corrected++;
    for (int cw = 0; cw <= int'(mode.count_minus1); cw++) begin
      tick($urandom_range(max_gap, 20));
      if (stop_traffic) return;
      if (outstanding() >= 6) begin
        drop_cw(cw);
        exp_cw_dropped += int'(mode.count_minus1) + 1 - cw;
        if (cw == 0) exp_bursts_dropped++;
        tick($urandom_range(max_gap, 20));
        end_burst();
        break;
      end
      choice = $urandom_range(19, 0);
      if (choice == 0) begin
        truncate_by_los(cw);
        exp_truncated++;
        break;
      end else if (choice == 1) begin
        // A new start in the payload truncates and begins the next burst
        cw_index = 7'(cw);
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
        pulse_frame_start();
        exp_truncated++;
        start_pending = 1'b1;
        break;
      end
      accept_cw(cw);
      if (cw == int'(mode.count_minus1)) end_burst();
    end
  end
endtask

task automatic check_burst_counters();
  expect_counter(C_BURSTS, exp_bursts);
  expect_counter(C_HDR_FAILED, exp_hdr_failed);
  expect_counter(C_HDR_CORRECTED, exp_hdr_corrected);
  expect_counter(C_TRUNCATED, exp_truncated);
  expect_counter(C_CW_DROPPED, exp_cw_dropped);
  expect_counter(C_BURSTS_DROPPED, exp_bursts_dropped);
  expect_counter(C_CW_ACCEPTED, accepted);
  expect_counter(C_CW_DECODED, delivered_cw);
  expect_counter(C_REC_OVERFLOW, 0);
endtask

task automatic enable_block();
  u_axil.write(A_CTRL, ctrl_reset() | 32'h5);
endtask

task automatic test_records();
  logic [31:0] passed;
  logic [31:0] failed;
  enable_block();
  u_sink.ready_percent = 60;
  run_bursts(40, 400);
  wait_drained();
  check_burst_counters();
  read_counter(C_CRC_PASSED, passed);
  read_counter(C_CRC_FAILED, failed);
  if (passed + failed != 32'(delivered_cw)) fail("CRC counters do not add up");
  u_axil.expect_read(A_BURST_NUM, 32'(cur_burst));
  u_axil.expect_read(A_STATUS, 32'h0, 32'h001F_0047);
  $display("records: %0d codewords, %0d events", delivered_cw, delivered_events);
endtask

// -----------------------------------------------------------------------------
// Soft reset with a record in flight
// -----------------------------------------------------------------------------
task automatic test_srst();
  int srst_accepts = 0;
  int burst_before;
  enable_block();
  u_sink.ready_percent = 15;
  u_dec.max_delay = 50;
  fork
    run_bursts(6, 60);
  join_none
  wait (in_record && beat_index >= 3);
  stop_traffic = 1'b1;
  // let the stimulus thread reach its stop check
  tick(2);
  disable fork;
  cw_accept = 1'b0;
  drop = 1'b0;
  los = 1'b0;
  frame_start = 1'b0;
  burst_done = 1'b0;

  u_axil.write(A_CTRL, ctrl_reset() | 32'h7);
  foreach (expected[i]) expected[i].optional = 1'b1;
  if (!srst) fail("soft reset not active after the write response");
  u_axil.expect_read(A_CTRL, 32'h2, 32'h2);
  u_axil.expect_read(A_STATUS, 32'h20, 32'h20);

  // An accept during the soft reset is discarded
  accept_cw(0);
  srst_accepts++;

  // First cycle after the soft reset: a start and a register read
  wait (!srst);
  @(negedge clk);
  burst_before = burst_count;
  fork
    pulse_frame_start();
    u_axil.expect_read(A_ID, 32'h4350_4430);
  join
  u_axil.expect_read(A_STATUS, 32'h2, 32'h7);

  // The rest of the old records drains and the new burst decodes
  stop_traffic = 1'b0;
  u_sink.ready_percent = 70;
  begin
    mode_t mode;
    mode = '{m_code: M_16, rate: RATE_2_3, count_minus1: 7'd1};
    header(1'b1, mode);
    u_axil.expect_read(A_BURST_NUM, 32'(burst_before));
    tick(30);
    accept_cw(0);
    tick(30);
    accept_cw(1);
    end_burst();
  end
  wait_drained();
  while (expected.size() > 0 && expected[0].optional) begin
    if (expected[0].is_cw) skipped_cw++;
    void'(expected.pop_front());
  end
  expect_counter(C_CW_DISCARDED, skipped_cw + srst_accepts);
  if (delivered_cw + skipped_cw != accepted) fail("codewords lost across the soft reset");
  $display("srst: %0d delivered, %0d discarded", delivered_cw, skipped_cw + srst_accepts);
endtask

// -----------------------------------------------------------------------------
// Soft reset in each burst state
// -----------------------------------------------------------------------------
// No codeword is accepted, so no record may leave. The burst state machine
// returns to search with acquisition, and to idle with forced timing.
task automatic soft_reset_in(input logic [31:0] ctrl, input logic [2:0] state,
                             input logic [2:0] rest, input string step);
  expect_state(state, step);
  u_axil.write(A_CTRL, ctrl | 32'h2);
  if (!srst) fail($sformatf("%s: soft reset not active after the write response", step));
  wait (!srst);
  frame_start = 1'b0;
  field       = FIELD_NONE;
  expect_state(rest, $sformatf("%s, after the soft reset", step));
endtask

task automatic test_srst_states();
  mode_t mode;
  logic [31:0] forced;
  logic [31:0] search;
  mode   = '{m_code: M_32, rate: RATE_1_3, count_minus1: 7'd2};
  forced = ctrl_reset() | 32'h5;
  search = ctrl_reset() | 32'h1;
  u_sink.ready_percent = 100;

  // Idle, with forced timing
  u_axil.write(A_CTRL, forced);
  soft_reset_in(forced, ST_IDLE, ST_IDLE, "idle");

  // Search, sync, header, pad and payload through acquisition
  u_axil.write(A_CTRL, search);
  soft_reset_in(search, ST_SEARCH, ST_SEARCH, "search");

  pulse_preset(1'b0);
  soft_reset_in(search, ST_SYNC, ST_SEARCH, "sync");

  pulse_preset(1'b0);
  pulse_sync(1'b1);
  pulse_frame_start();
  soft_reset_in(search, ST_HEADER, ST_SEARCH, "header");

  pulse_preset(1'b0);
  pulse_sync(1'b1);
  pulse_frame_start();
  wait_header_time();
  hdr_burst_num = 16'(burst_count);
  burst_count++;
  hdr_done      = 1'b1;
  hdr_ok        = 1'b1;
  hdr_corrected = 1'b0;
  hdr_mode      = mode;
  tick();
  hdr_done = 1'b0;
  field    = FIELD_PAD;
  soft_reset_in(search, ST_PAD, ST_SEARCH, "pad");

  pulse_preset(1'b0);
  pulse_sync(1'b1);
  pulse_frame_start();
  header(1'b1, mode);
  soft_reset_in(search, ST_PAYLOAD, ST_SEARCH, "payload");

  tick(200);
  wait_drained();
  if (delivered_cw != 0 || delivered_events != 0) begin
    fail($sformatf("%0d codewords and %0d events delivered", delivered_cw, delivered_events));
  end
  expect_counter(C_CW_ACCEPTED, 0);
  $display("srst_states: six soft resets, no record");
endtask

// -----------------------------------------------------------------------------
// Armed start during the header and the pad of another burst
// -----------------------------------------------------------------------------
// The old burst is abandoned without a record and the new one is followed.
task automatic test_abandon();
  mode_t mode;
  mode = '{m_code: M_64, rate: RATE_2_3, count_minus1: 7'd0};
  enable_block();
  u_sink.ready_percent = 100;
  expect_state(ST_IDLE, "enabled");

  // Start in the header
  u_axil.write(A_FT_ARM, 32'h1);
  pulse_frame_start();
  expect_state(ST_HEADER, "first start");
  u_axil.write(A_FT_ARM, 32'h1);
  pulse_frame_start();
  expect_state(ST_HEADER, "start in the header");

  // Start in the pad
  hdr_burst_num = 16'(burst_count);
  burst_count++;
  hdr_done      = 1'b1;
  hdr_ok        = 1'b1;
  hdr_corrected = 1'b0;
  hdr_mode      = mode;
  tick();
  hdr_done = 1'b0;
  field    = FIELD_PAD;
  expect_state(ST_PAD, "header accepted");
  u_axil.write(A_FT_ARM, 32'h1);
  pulse_frame_start();
  expect_state(ST_HEADER, "start in the pad");

  // The last burst runs to its end
  header(1'b1, mode);
  tick(20);
  accept_cw(0);
  end_burst();
  expect_state(ST_IDLE, "burst end");

  wait_drained();
  if (delivered_cw != 1 || delivered_events != 0) begin
    fail($sformatf("%0d codewords and %0d events delivered", delivered_cw, delivered_events));
  end
  expect_counter(C_TRUNCATED, 0);
  $display("abandon: header and pad abandoned, %0d codeword delivered", delivered_cw);
endtask

// -----------------------------------------------------------------------------
// Output held for more than 1,024 cycles
// -----------------------------------------------------------------------------
task automatic test_long_stall();
  mode_t mode;
  mode = '{m_code: M_16, rate: RATE_2_3, count_minus1: 7'd1};
  enable_block();
  u_sink.ready_percent = 0;
  u_axil.write(A_FT_ARM, 32'h1);
  pulse_frame_start();
  header(1'b1, mode);
  accept_cw(0);
  tick(20);
  accept_cw(1);
  end_burst();
  wait (tvalid);
  tick(1200);
  u_sink.ready_percent = 100;
  wait_drained();
  if (delivered_cw != 2) fail($sformatf("%0d codewords delivered, expected 2", delivered_cw));
  $display("long_stall: %0d codewords after a stall of 1,200 cycles", delivered_cw);
endtask

// -----------------------------------------------------------------------------
// Event record overflow
// -----------------------------------------------------------------------------
task automatic test_overflow();
  int          delivered;
  int          previous;
  logic [31:0] lost;
  enable_block();
  sb_enable = 1'b0;
  u_sink.ready_percent = 0;
  for (int b = 0; b < 40; b++) begin
    pulse_frame_start();
    tick(2);
    header(1'b0, '{m_code: M_16, rate: RATE_1_2, count_minus1: 7'd0});
    tick();
  end
  tick(20);
  u_sink.ready_percent = 100;
  tick(200);
  delivered = 0;
  previous  = -1;
  foreach (u_sink.beats[i]) begin
    logic [63:0] d = u_sink.beats[i].data;
    int burst = int'(d[31:24]);
    if (!u_sink.beats[i].user || !u_sink.beats[i].last) fail("event record not a single beat");
    if (d[3:0] != 4'd3) fail("not a header error record");
    if (burst <= previous) fail("records out of order");
    if (d[5] != (burst != previous + 1)) begin
      fail($sformatf("overflow flag %0b on burst %0d after %0d", d[5], burst, previous));
    end
    previous = burst;
    delivered++;
  end
  read_counter(C_REC_OVERFLOW, lost);
  if (lost == 0) fail("no event record was lost");
  if (32'(delivered) + lost != 32'd40) fail($sformatf("%0d delivered + %0d lost", delivered, lost));
  u_axil.expect_read(A_ERROR, 32'h2);
  u_axil.write(A_ERROR, 32'h2);
  u_axil.expect_read(A_ERROR, 32'h0);
  $display("overflow: %0d delivered, %0d lost", delivered, lost);
endtask

// -----------------------------------------------------------------------------
// i_rst_n in mid-traffic
// -----------------------------------------------------------------------------
task automatic test_reset();
  enable_block();
  u_sink.ready_percent = 20;
  fork
    run_bursts(6, 60);
  join_none
  wait (in_record && beat_index >= 2);
  stop_traffic = 1'b1;
  tick(2);
  disable fork;
  cw_accept = 1'b0;
  frame_start = 1'b0;

  // Reset with transfers offered throughout
  rst_n = 1'b0;
  u_axil.o_arvalid = 1'b1;
  u_axil.o_araddr = A_ID;
  u_axil.o_awvalid = 1'b1;
  u_axil.o_awaddr = A_FT_PHASE;
  u_axil.o_wvalid = 1'b1;
  u_axil.o_wdata = 32'h0102_0304;
  u_axil.o_wstrb = 4'hF;
  tick(4);
  expected.delete();
  in_record = 1'b0;
  u_sink.beats.delete();
  burst_count = 0;
  accepted = 0;
  delivered_cw = 0;
  skipped_cw = 0;
  overflow_next = 1'b0;
  rst_n = 1'b1;

  // Every transfer is taken in the first cycle
  @(posedge clk);
  if (!(arready && awready && wready)) fail("transfer not accepted in the first cycle");
  @(negedge clk);
  u_axil.o_arvalid = 1'b0;
  u_axil.o_awvalid = 1'b0;
  u_axil.o_wvalid  = 1'b0;
  u_axil.o_rready  = 1'b1;
  u_axil.o_bready  = 1'b1;
  @(posedge clk);
  if (!rvalid || rdata !== 32'h4350_4430 || rresp !== OKAY) fail("first-cycle read wrong");
  if (!bvalid || bresp !== OKAY) fail("first-cycle write response wrong");
  @(negedge clk);
  u_axil.o_rready = 1'b0;
  u_axil.o_bready = 1'b0;
  u_axil.expect_read(A_FT_PHASE, 32'h0102_0304);
  u_axil.write(A_FT_PHASE, 32'h0);
  check_reset_values();

  // Traffic again from a clean state
  stop_traffic = 1'b0;
  exp_bursts = 0;
  exp_hdr_failed = 0;
  exp_hdr_corrected = 0;
  exp_truncated = 0;
  exp_cw_dropped = 0;
  exp_bursts_dropped = 0;
  enable_block();
  u_sink.ready_percent = 70;
  run_bursts(4, 200);
  wait_drained();
  check_burst_counters();
endtask

// -----------------------------------------------------------------------------
// Live burst path
// -----------------------------------------------------------------------------
int stop_pulses = 0;
int abort_pulses = 0;

always @(posedge clk) begin
  if (rst_n && burst_stop) stop_pulses++;
  if (rst_n && abort) abort_pulses++;
end

localparam logic [2:0] ST_IDLE = 3'd0;
localparam logic [2:0] ST_SEARCH = 3'd1;
localparam logic [2:0] ST_HEADER = 3'd2;
localparam logic [2:0] ST_PAD = 3'd3;
localparam logic [2:0] ST_PAYLOAD = 3'd4;
localparam logic [2:0] ST_SYNC = 3'd5;

task automatic expect_state(input logic [2:0] state, input string step);
  logic [31:0] v;
  tick(2);
  u_axil.read(A_STATUS, v);
  if (v[2:0] !== state) fail($sformatf("%s: state %0d, expected %0d", step, v[2:0], state));
endtask

task automatic pulse_preset(input bit in_payload);
  acq_preset   = 1'b1;
  new_preamble = in_payload;
  tick();
  acq_preset   = 1'b0;
  new_preamble = 1'b0;
  field        = FIELD_SYNC;
endtask

task automatic pulse_sync(input bit found);
  if (found) sync_found = 1'b1;
  else sync_miss = 1'b1;
  tick();
  sync_found = 1'b0;
  sync_miss  = 1'b0;
endtask

task automatic truncate_by_preamble(input int cw);
  cw_index = 7'(cw);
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
  pulse_preset(1'b1);
endtask

// The chapter fixes the state after loss of signal in the pad but not the
// record, so a truncated record for the first codeword may appear or not.
task automatic lose_signal_in_pad(input mode_t mode, input logic [2:0] rest);
  logic [31:0] v;
  wait_header_time();
  hdr_burst_num = 16'(burst_count);
  cur_burst = burst_count;
  burst_count++;
  cur_mode = mode;
  hdr_done = 1'b1;
  hdr_ok = 1'b1;
  hdr_corrected = 1'b0;
  hdr_mode = mode;
  tick();
  hdr_done = 1'b0;
  field = FIELD_PAD;
  expect_state(ST_PAD, "header accepted");

  cw_index = 7'd0;
  expected.push_back('{is_cw: 0,
                     status:
                     status_word
                     (
                         4'd2,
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
                     burst: 16'(cur_burst), cw: 0, beats: 0, optional: 1});
  los = 1'b1;
  tick();
  los   = 1'b0;
  field = FIELD_NONE;
  expect_state(rest, "loss of signal in the pad");

  // Queue empty and output idle
  do begin
    u_axil.read(A_STATUS, v);
  end while (v[20:16] != 5'd0 || v[6]);
  tick(2);
  if (expected.size() > 0 && expected[$].optional) void'(expected.pop_back());
  overflow_next = 1'b0;
endtask

// Search, a sync miss, a burst cut short by a new preamble, the new burst
// followed to its end, and loss of signal in the sync field and the pad
task automatic live_acq();
  mode_t mode;
  int stops;
  int aborts;
  mode = '{m_code: M_64, rate: RATE_1_2, count_minus1: 7'd3};
  u_axil.write(A_CTRL, ctrl_reset() | 32'h1);
  expect_state(ST_SEARCH, "enabled");

  // Sync miss
  stops = stop_pulses;
  pulse_preset(1'b0);
  expect_state(ST_SYNC, "preset");
  pulse_sync(1'b0);
  field = FIELD_NONE;
  expect_state(ST_SEARCH, "sync miss");
  if (stop_pulses != stops + 1) fail("no framing stop after a sync miss");
  expect_counter(C_SYNC_MISSES, 1);
  expect_counter(C_SYNCS, 0);
  expect_counter(C_BURSTS, 0);

  // Burst truncated by a new preamble
  pulse_preset(1'b0);
  expect_state(ST_SYNC, "second preset");
  pulse_sync(1'b1);
  pulse_frame_start();
  expect_state(ST_HEADER, "frame start");
  header(1'b1, mode);
  expect_state(ST_PAYLOAD, "payload");
  accept_cw(0);
  tick(30);
  accept_cw(1);
  tick(30);
  aborts = abort_pulses;
  stops  = stop_pulses;
  truncate_by_preamble(2);
  expect_state(ST_SYNC, "new preamble");
  if (abort_pulses != aborts + 1) fail("no abort for the truncated codeword");
  if (stop_pulses != stops) fail("framing stopped although the new burst is followed");
  expect_counter(C_TRUNCATED, 1);

  // The new burst is followed to its end
  pulse_sync(1'b1);
  pulse_frame_start();
  expect_state(ST_HEADER, "new burst");
  header(1'b1, mode);
  for (int cw = 0; cw <= int'(mode.count_minus1); cw++) begin
    tick(25);
    accept_cw(cw);
  end
  end_burst();
  expect_state(ST_SEARCH, "burst end");

  // Loss of signal in the sync field
  pulse_preset(1'b0);
  expect_state(ST_SYNC, "third preset");
  los = 1'b1;
  tick();
  los   = 1'b0;
  field = FIELD_NONE;
  expect_state(ST_SEARCH, "loss of signal in sync");

  // A preset with ENABLE clear is not followed
  u_axil.write(A_CTRL, ctrl_reset());
  stops = stop_pulses;
  pulse_preset(1'b0);
  expect_state(ST_SEARCH, "preset while disabled");
  if (stop_pulses != stops + 1) fail("framing not stopped for a preset while disabled");
  field = FIELD_NONE;

  wait_drained();
  expect_counter(C_SYNCS, 2);
  expect_counter(C_SYNC_MISSES, 1);
  expect_counter(C_BURSTS, 2);
  expect_counter(C_TRUNCATED, 1);
  expect_counter(C_CW_ACCEPTED, 6);
  if (delivered_cw != 6 || delivered_events != 1) begin
    fail($sformatf("%0d codewords and %0d events delivered", delivered_cw, delivered_events));
  end

  // Loss of signal in the pad
  u_axil.write(A_CTRL, ctrl_reset() | 32'h1);
  pulse_preset(1'b0);
  pulse_sync(1'b1);
  pulse_frame_start();
  lose_signal_in_pad(mode, ST_SEARCH);
endtask

// Forced timing only: loss of signal returns to idle, a pending start
// survives it, and a re-armed start is followed
task automatic live_forced();
  mode_t mode;
  logic [31:0] v;
  mode = '{m_code: M_16, rate: RATE_2_3, count_minus1: 7'd2};
  enable_block();
  expect_state(ST_IDLE, "enabled");

  // Armed burst ended by loss of signal
  u_axil.write(A_FT_ARM, 32'h1);
  u_axil.expect_read(A_STATUS, 32'h10, 32'h17);
  pulse_frame_start();
  u_axil.expect_read(A_STATUS, 32'h02, 32'h17);
  header(1'b1, mode);
  accept_cw(0);
  tick(20);
  truncate_by_los(1);
  expect_state(ST_IDLE, "loss of signal");
  u_axil.expect_read(A_STATUS, 32'h00, 32'h17);

  // Re-armed burst runs to its end
  u_axil.write(A_FT_ARM, 32'h1);
  u_axil.expect_read(A_STATUS, 32'h10, 32'h17);
  pulse_frame_start();
  header(1'b1, mode);
  for (int cw = 0; cw <= int'(mode.count_minus1); cw++) begin
    tick(20);
    accept_cw(cw);
  end
  end_burst();
  u_axil.expect_read(A_STATUS, 32'h00, 32'h17);

  // A start armed during a payload survives loss of signal
  u_axil.write(A_FT_ARM, 32'h1);
  pulse_frame_start();
  header(1'b1, mode);
  u_axil.write(A_FT_ARM, 32'h1);
  accept_cw(0);
  truncate_by_los(1);
  u_axil.expect_read(A_STATUS, 32'h10, 32'h17);
  pulse_frame_start();
  expect_state(ST_HEADER, "pending start after loss of signal");
  header(1'b1, mode);
  for (int cw = 0; cw <= int'(mode.count_minus1); cw++) begin
    tick(20);
    accept_cw(cw);
  end
  end_burst();
  expect_state(ST_IDLE, "second burst end");

  wait_drained();
  expect_counter(C_BURSTS, 4);
  expect_counter(C_TRUNCATED, 2);
  expect_counter(C_SYNCS, 0);
  expect_counter(C_SYNC_MISSES, 0);
  read_counter(C_CW_ACCEPTED, v);
  if (v != 32'(accepted)) fail($sformatf("%0d codewords accepted, expected %0d", v, accepted));

  // Loss of signal in the pad
  u_axil.write(A_FT_ARM, 32'h1);
  pulse_frame_start();
  lose_signal_in_pad(mode, ST_IDLE);
endtask

task automatic test_live();
  u_sink.ready_percent = 70;
  if (EN_ACQ != 0) live_acq();
  else live_forced();
  $display("live: %0d codewords, %0d events", delivered_cw, delivered_events);
endtask

// -----------------------------------------------------------------------------
// Arm written as the previous start fires
// -----------------------------------------------------------------------------
// cpd_track fires the start it holds and takes the new arm pulse one or two
// cycles later, so the new start is still pending after the frame pulse.
task automatic test_arm_race();
  logic [31:0] v;
  enable_block();
  for (int delay = 0; delay < 2; delay++) begin
    u_axil.write(A_FT_ARM, 32'h1);
    u_axil.expect_read(A_STATUS, 32'h10, 32'h10);
    fork
      u_axil.write(A_FT_ARM, 32'h1);
      begin
        do tick(); while (!ft_arm);
        tick(delay);
        pulse_frame_start();
      end
    join
    u_axil.read(A_STATUS, v);
    if (!v[4]) fail($sformatf("arm pulse %0d cycles before the frame pulse: ARM_PENDING clear", delay));
    pulse_frame_start();
    u_axil.read(A_STATUS, v);
    if (v[4]) fail("ARM_PENDING set after the second start fired");
  end
  $display("arm_race: arm pulses met frame pulses");
endtask

// -----------------------------------------------------------------------------
// Header decision in flight at a start in the header
// -----------------------------------------------------------------------------
// The last beats of the abandoned header are decided one or two cycles after
// the frame pulse of the new burst. The new burst must be followed as if the
// old header had never been decided.
task automatic test_stale_header();
  mode_t       old_mode;
  mode_t       new_mode;
  int          stops;
  int          runs;
  logic [31:0] v;
  enable_block();
  u_sink.ready_percent = 100;
  runs = 0;
  for (int gap = 1; gap <= 2; gap++) begin
    for (int ok = 0; ok < 2; ok++) begin
      old_mode = random_mode();
      do new_mode = random_mode(); while (new_mode == old_mode);
      u_axil.write(A_FT_ARM, 32'h1);
      pulse_frame_start();
      tick(30);

      stops = stop_pulses;
      pulse_frame_start();
      tick(gap - 1);
      hdr_burst_num = 16'(burst_count);
      burst_count++;
      hdr_done      = 1'b1;
      hdr_ok        = 1'(ok);
      hdr_corrected = 1'b0;
      hdr_mode      = old_mode;
      tick();
      hdr_done = 1'b0;
      expect_state(ST_HEADER, $sformatf("old header %0s %0d cycles after the start",
                                        ok ? "ok" : "in error", gap));
      if (stop_pulses != stops) fail("framing stopped by the old header");

      header(1'b1, new_mode);
      u_axil.expect_read(A_BURST_NUM, 32'(cur_burst));
      tick(20);
      accept_cw(0);
      tick(20);
      truncate_by_los(1);
      expect_state(ST_IDLE, "after loss of signal");
      runs++;
    end
  end
  wait_drained();
  expect_counter(C_HDR_FAILED, 0);
  expect_counter(C_TRUNCATED, runs);
  if (delivered_cw != runs || delivered_events != runs) begin
    fail($sformatf("%0d codewords and %0d events delivered", delivered_cw, delivered_events));
  end
  $display("stale_header: %0d starts with a header decision in flight", runs);
endtask

// -----------------------------------------------------------------------------
// Start on the last beats of the old frame
// -----------------------------------------------------------------------------
// The last beat of the old frame reaches the count buffers in the cycle after
// the NCO load, so its acceptance, its drop or the burst end shows on the
// stand-in outputs up to two cycles after that load. The frame pulse of a
// forced start comes one cycle after the load and a preset comes with it, so
// the outputs are driven from 0 to 1 or 0 to 2 cycles after the start.
typedef enum {
  OLD_MID,
  OLD_LAST,
  OLD_DROP,
  OLD_DROP_FIRST
} old_end_e;

longint abort_cycles[$];

always @(posedge clk) begin
  if (rst_n && abort) abort_cycles.push_back(cycle);
end

task automatic expect_event(input logic [3:0] rec_type, input int cw);
  expected.push_back('{is_cw: 0,
                     status:
                     status_word
                     (
                         rec_type,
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

// Drives the count buffer outputs that the last old beat causes, and queues
// the records that the chapter gives for them
task automatic last_old_beat(input old_end_e kind, input mode_t mode);
  int last_cw;
  last_cw = int'(mode.count_minus1);
  unique case (kind)
    OLD_MID: begin
      cw_index = 7'd2;
      accept_cw(1);
      expect_event(4'd2, 2);
    end
    OLD_LAST: begin
      cw_index   = 7'(last_cw + 1);
      burst_done = 1'b1;
      accept_cw(last_cw);
      burst_done = 1'b0;
    end
    OLD_DROP: begin
      drop_cw(1);
    end
    OLD_DROP_FIRST: begin
      drop_cw(0);
    end
  endcase
endtask

task automatic start_on_last_beat(input bit preset, input int delay, input old_end_e kind,
                                  output int truncated, output int cw_dropped,
                                  output int bursts_dropped);
  mode_t  mode;
  mode_t  next_mode;
  longint start_cycle;
  longint judge_cycle;
  int     aborts;
  int     errors_before;
  string  step;
  step = $sformatf("%0s, %0s, outputs %0d cycles after the start", preset ? "preset" : "forced start",
                   kind.name(), delay);
  errors_before = errors;
  mode = '{m_code: M_16, rate: RATE_2_3, count_minus1: 7'd2};
  next_mode = '{m_code: M_32, rate: RATE_1_2, count_minus1: 7'd0};
  truncated = 0;
  cw_dropped = 0;
  bursts_dropped = 0;

  // Old burst up to the codeword that the start lands on
  u_axil.write(A_CTRL, ctrl_reset() | (preset ? 32'h1 : 32'h5));
  if (preset) begin
    pulse_preset(1'b0);
    pulse_sync(1'b1);
  end
  pulse_frame_start();
  header(1'b1, mode);
  cw_index = 7'd0;
  if (kind != OLD_DROP_FIRST) begin
    tick(20);
    cw_index = 7'd1;
    accept_cw(0);
  end
  if (kind == OLD_LAST) begin
    tick(20);
    cw_index = 7'd2;
    accept_cw(1);
  end
  tick(20);

  // Start, and the outputs of the last old beat
  start_cycle = cycle;
  judge_cycle = start_cycle + (preset ? 2 : 1);
  fork
    if (preset) pulse_preset(1'b1);
    else pulse_frame_start();
    begin
      tick(delay);
      last_old_beat(kind, mode);
    end
  join
  unique case (kind)
    OLD_MID: truncated = 1;
    OLD_DROP: cw_dropped = 2;
    OLD_DROP_FIRST: begin
      cw_dropped     = 3;
      bursts_dropped = 1;
    end
    default: ;
  endcase
  tick(6);

  // The abort must reach the count buffers after the last old beat, which
  // they receive in the cycle before the judgement
  aborts = 0;
  foreach (abort_cycles[i]) begin
    if (abort_cycles[i] < start_cycle) continue;
    aborts++;
    if (abort_cycles[i] < judge_cycle) begin
      fail($sformatf("%s: abort seen %0d cycles after the start, with the last old beat",
                     step, abort_cycles[i] - start_cycle));
    end
  end
  if (kind == OLD_MID && aborts != 1) fail($sformatf("%s: %0d aborts", step, aborts));
  abort_cycles.delete();
  expect_state(preset ? ST_SYNC : ST_HEADER, step);

  // The new burst is followed to its end
  if (preset) begin
    pulse_sync(1'b1);
    pulse_frame_start();
  end
  header(1'b1, next_mode);
  cw_index = 7'd0;
  tick(20);
  cw_index   = 7'd1;
  burst_done = 1'b1;
  accept_cw(0);
  burst_done = 1'b0;
  field      = FIELD_NONE;
  expect_state(preset ? ST_SEARCH : ST_IDLE, {step, ", new burst ended"});
  wait_drained(5000);

  // A mismatch leaves the scoreboard out of step, so it starts afresh for the
  // next case
  tick(20);
  expected.delete();
  in_record = 1'b0;
  $display("%0s: %0s", step, (errors == errors_before) ? "pass" : "FAIL");
endtask

task automatic test_start_drain();
  int truncated;
  int cw_dropped;
  int bursts_dropped;
  int exp_truncated_all;
  int exp_cw_dropped_all;
  int exp_bursts_dropped_all;
  int runs;
  exp_truncated_all = 0;
  exp_cw_dropped_all = 0;
  exp_bursts_dropped_all = 0;
  runs = 0;
  u_sink.ready_percent = 80;
  for (int preset = 0; preset < ((EN_ACQ != 0) ? 2 : 1); preset++) begin
    for (int delay = 0; delay <= preset + 1; delay++) begin
      for (int kind = 0; kind < 4; kind++) begin
        start_on_last_beat(1'(preset), delay, old_end_e'(kind), truncated, cw_dropped,
                           bursts_dropped);
        exp_truncated_all += truncated;
        exp_cw_dropped_all += cw_dropped;
        exp_bursts_dropped_all += bursts_dropped;
        runs++;
      end
    end
  end
  expect_counter(C_TRUNCATED, exp_truncated_all);
  expect_counter(C_CW_DROPPED, exp_cw_dropped_all);
  expect_counter(C_BURSTS_DROPPED, exp_bursts_dropped_all);
  expect_counter(C_CW_ACCEPTED, accepted);
  expect_counter(C_CW_DECODED, delivered_cw);
  if (delivered_cw != accepted) fail($sformatf("%0d of %0d codewords delivered", delivered_cw, accepted));
  $display("start_drain: %0d starts on the last old beats, %0d codewords, %0d events", runs,
           delivered_cw, delivered_events);
endtask

// -----------------------------------------------------------------------------
// Pending start and ENABLE
// -----------------------------------------------------------------------------
// Clearing ENABLE keeps a pending start, and a start that fires while ENABLE
// is clear is no longer pending, although the burst is not followed.
task automatic test_arm_enable();
  logic [31:0] forced;
  int          stops;
  forced = ctrl_reset() | 32'h4;
  u_axil.write(A_CTRL, forced | 32'h1);
  u_axil.write(A_FT_ARM, 32'h1);
  u_axil.expect_read(A_STATUS, 32'h10, 32'h17);
  u_axil.write(A_CTRL, forced);
  u_axil.expect_read(A_STATUS, 32'h10, 32'h17);

  stops = stop_pulses;
  pulse_frame_start();
  field = FIELD_NONE;
  expect_state(ST_IDLE, "start fired while disabled");
  u_axil.expect_read(A_STATUS, 32'h00, 32'h17);
  if (stop_pulses != stops + 1) fail("framing not stopped for a start while disabled");
  expect_counter(C_BURSTS, 0);

  // Armed while disabled, fired after ENABLE is set again
  u_axil.write(A_FT_ARM, 32'h1);
  u_axil.expect_read(A_STATUS, 32'h10, 32'h17);
  u_axil.write(A_CTRL, forced | 32'h1);
  pulse_frame_start();
  expect_state(ST_HEADER, "start fired after enabling");
  u_axil.expect_read(A_STATUS, 32'h02, 32'h17);
  expect_counter(C_BURSTS, 1);
  $display("arm_enable: pending start across ENABLE changes");
endtask
