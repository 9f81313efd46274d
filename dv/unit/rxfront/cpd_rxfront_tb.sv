// =============================================================================
// cpd_rxfront_tb.sv : cpd_ingest and cpd_track unit testbench
// =============================================================================

module cpd_rxfront_tb;

  timeunit 1ns; timeprecision 1ps;

  import cpd_pkg::*;
  import cpd_ingest_pkg::*;

  localparam int MAX_BEATS = 65536;
  localparam int CTL_ARM = 1;
  localparam int CTL_MODE = 2;
  localparam int CTL_STOP = 4;
  localparam int CTL_SRST = 8;
  localparam int CTL_PRESET = 16;
  localparam int CTL_FRAME = 32;
  localparam int CTL_RST = 64;

  // ---------------------------------------------------------------------------
  // Clock, reset and time base
  // ---------------------------------------------------------------------------
  logic                  clk;
  logic                  rst_n;
  logic [TIMEBASE_W-1:0] timebase;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Stimulus signals
  // ---------------------------------------------------------------------------
  logic     [    FE_LANES-1:0]              fe_valid;
  logic     [    FE_LANES-1:0][   TS_W-1:0] fe_ts;
  logic                                     srst_nxt;
  logic                                     ft_en;
  logic                                     acq_preset;
  logic                                     acq_frame;
  logic                                     ft_arm;
  logic     [       NCO_W-1:0]              ft_rate;
  logic     [       NCO_W-1:0]              ft_phase;
  logic     [  TIMEBASE_W-1:0]              ft_start;
  logic                                     burst_stop;
  logic                                     mode_valid;
  mode_t                                    mode;
  logic     [GAIN_SHIFT_W-1:0]              loop_kp;
  logic     [GAIN_SHIFT_W-1:0]              loop_ki;
  logic     [LOCK_LEVEL_W-1:0]              lock_thr;
  logic     [  DARK_RUN_W-1:0]              los_syms;
  logic     [DARK_LEVEL_W-1:0]              los_level;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  nco_win_t                                 nco;
  logic     [      DONE_W-1:0]              nco_done;
  beat_t                                    beat;
  logic     [             3:0]              evt_count;
  logic     [             3:0]              win_err_count;
  logic     [   WIN_SLOTS-1:0]              slot_valid;
  logic     [   WIN_SLOTS-1:0][COUNT_W-1:0] slot_count;
  logic     [   WIN_SLOTS-1:0][ TSUM_W-1:0] slot_tsum;
  logic     [   WIN_SLOTS-1:0]              slot_last;
  field_e   [   WIN_SLOTS-1:0]              slot_field;
  logic                                     frame_end;
  logic                                     frame_start;
  field_e                                   field;
  logic                                     lock;
  logic                                     los;

  cpd_ingest u_ingest (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_srst_nxt     (srst_nxt),
      .i_fe_valid     (fe_valid),
      .i_fe_ts        (fe_ts),
      .i_win_num      (timebase[WIN_W-1:0]),
      .i_nco          (nco),
      .i_nco_done     (nco_done),
      .o_beat         (beat),
      .o_evt_count    (evt_count),
      .o_win_err_count(win_err_count),
      .o_slot_valid   (slot_valid),
      .o_slot_count   (slot_count),
      .o_slot_tsum    (slot_tsum),
      .o_slot_last    (slot_last),
      .o_slot_field   (slot_field),
      .o_frame_end    (frame_end)
  );

  cpd_track u_track (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_srst_nxt   (srst_nxt),
      .i_timebase   (timebase),
      .i_ft_en      (ft_en),
      .i_ft_rate    (ft_rate),
      .i_ft_phase   (ft_phase),
      .i_ft_start   (ft_start),
      .i_ft_arm     (ft_arm),
      .i_loop_kp    (loop_kp),
      .i_loop_ki    (loop_ki),
      .i_lock_thr   (lock_thr),
      .i_los_syms   (los_syms),
      .i_los_level  (los_level),
      .i_burst_stop (burst_stop),
      .i_mode_valid (mode_valid),
      .i_mode       (mode),
      .i_acq_preset (acq_preset),
      .i_acq_rate   (ft_rate),
      .i_acq_phase  (ft_phase),
      .i_acq_frame  (acq_frame),
      .i_slot_valid (slot_valid),
      .i_slot_count (slot_count),
      .i_slot_tsum  (slot_tsum),
      .i_slot_last  (slot_last),
      .i_slot_field (slot_field),
      .i_frame_end  (frame_end),
      .o_nco        (nco),
      .o_nco_done   (nco_done),
      .o_frame_start(frame_start),
      .o_field      (field),
      .o_lock       (lock),
      .o_los        (los)
  );

  // ---------------------------------------------------------------------------
  // Expected results
  // ---------------------------------------------------------------------------
  int          exp_beats;
  int          exp_evt;
  int          exp_err;
  int          exp_los;
  int          exp_frames;
  int          exp_lock;
  logic [31:0] exp_word        [MAX_BEATS];
  int          exp_first       [MAX_BEATS];
  int          exp_last        [MAX_BEATS];
  int          exp_field       [MAX_BEATS];
  int          exp_guard       [MAX_BEATS];
  int          exp_frame       [MAX_BEATS];
  int          exp_must        [MAX_BEATS];

  // Observed
  logic [31:0] got_word        [MAX_BEATS];
  int          got_first       [MAX_BEATS];
  int          got_last        [MAX_BEATS];
  int          got_field       [MAX_BEATS];
  int          got_guard       [MAX_BEATS];
  int          got_frame       [MAX_BEATS];
  int          got_beats;
  int          got_evt;
  int          got_err;
  int          got_los;
  int          got_frames;
  int          got_loads;
  int          last_beat_cycle;
  int          cycle;
  int          errors;
  logic        los_seen;

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      got_evt = got_evt + int'(evt_count);
      got_err = got_err + int'(win_err_count);
      if (beat.valid && los_seen) begin
        $display("ERROR: beat after loss of signal in cycle %0d", cycle);
        errors++;
      end
      if (beat.valid) begin
        if (got_beats < MAX_BEATS) begin
          for (int i = 0; i < BEAT_SLOTS; i++) begin
            got_word[got_beats][4*i+:4] = beat.count[i];
          end
          got_first[got_beats] = int'(beat.sym_first);
          got_last[got_beats]  = int'(beat.sym_last);
          got_field[got_beats] = int'(beat.field);
          got_guard[got_beats] = int'(beat.guard_sum);
          got_frame[got_beats] = got_loads - 1;
        end
        got_beats++;
        last_beat_cycle = cycle;
      end
      if (los) begin
        got_los++;
        los_seen = 1'b1;
        if (last_beat_cycle != cycle - 1) begin
          $display("ERROR: o_los in cycle %0d, last beat in cycle %0d", cycle, last_beat_cycle);
          errors++;
        end
      end
      if (nco.active && nco.flush) begin
        got_loads++;
        los_seen = 1'b0;
      end
      if (frame_start) begin
        got_frames++;
        los_seen = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  initial begin
    string        dir;
    int           fd;
    int           ncycles;
    int           drain;
    int           ft_en_cfg;
    logic  [31:0] base;
    int           kp;
    int           ki;
    int           thr;
    int           lsyms;
    int           llevel;
    int           mcode;
    int           mask;
    int           ctl;
    logic         srst_column  [       $];
    logic  [31:0] arm_rate;
    logic  [31:0] arm_phase;
    logic  [31:0] arm_start;
    logic  [19:0] ts           [FE_LANES];
    int           frame_pos    [int];
    int           matched;
    int           must_missing;
    int           rc;

    if (!$value$plusargs("case=%s", dir)) begin
      $fatal(1, "no +case=<directory>");
    end

    // Configuration
    fd = $fopen({dir, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/config.txt", dir);
    rc = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d",
        ncycles,
        drain,
        base,
        ft_en_cfg,
        kp,
        ki,
        thr,
        lsyms,
        llevel,
        mcode
    );
    if (rc != 10) $fatal(1, "short config.txt");
    $fclose(fd);

    // Expected beats
    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expect.txt", dir);
    rc = $fscanf(fd, "%d %d %d %d %d %d", exp_beats, exp_evt, exp_err, exp_los, exp_frames,
                 exp_lock);
    for (int b = 0; b < exp_beats; b++) begin
      rc = $fscanf(
          fd,
          "%h %d %d %d %h %d %d",
          exp_word[b],
          exp_first[b],
          exp_last[b],
          exp_field[b],
          exp_guard[b],
          exp_frame[b],
          exp_must[b]
      );
    end
    $fclose(fd);

    loop_kp         = GAIN_SHIFT_W'(kp);
    loop_ki         = GAIN_SHIFT_W'(ki);
    lock_thr        = LOCK_LEVEL_W'(thr);
    los_syms        = DARK_RUN_W'(lsyms);
    los_level       = DARK_LEVEL_W'(llevel);
    mode            = '0;
    mode.m_code     = m_code_e'(mcode);
    fe_valid        = '0;
    fe_ts           = '0;
    srst_nxt        = 1'b0;
    ft_en           = (ft_en_cfg != 0);
    acq_preset      = 1'b0;
    acq_frame       = 1'b0;
    ft_arm          = 1'b0;
    ft_rate         = '0;
    ft_phase        = '0;
    ft_start        = '0;
    burst_stop      = 1'b0;
    mode_valid      = 1'b0;
    timebase        = '0;
    got_beats       = 0;
    got_evt         = 0;
    got_err         = 0;
    got_los         = 0;
    got_loads       = 0;
    got_frames      = 0;
    errors          = 0;
    last_beat_cycle = -10;
    los_seen        = 1'b0;
    cycle           = -1;

    // Reset from random register contents
    rst_n           = 1'b0;
    repeat (4) @(posedge clk);
    #0.5;
    rst_n = 1'b1;

    // The units register their soft reset, so its bit is read a line ahead
    fd = $fopen({dir, "/cycles.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cycles.txt", dir);
    for (int t = 0; t < ncycles; t++) begin
      rc = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h",
          mask,
          ts[0],
          ts[1],
          ts[2],
          ts[3],
          ts[4],
          ts[5],
          ts[6],
          ts[7],
          ctl,
          arm_rate,
          arm_phase,
          arm_start
      );
      if (rc != 13) $fatal(1, "short cycles.txt at line %0d", t);
      srst_column.push_back((ctl & CTL_SRST) != 0);
    end
    $fclose(fd);
    if (ncycles > 0 && srst_column[0]) $fatal(1, "soft reset in the first line of cycles.txt");

    // One line of cycles.txt per cycle, time base equal to the line number
    fd = $fopen({dir, "/cycles.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cycles.txt", dir);
    for (int t = 0; t < ncycles + drain; t++) begin
      if (t < ncycles) begin
        rc = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h %h %h %h",
            mask,
            ts[0],
            ts[1],
            ts[2],
            ts[3],
            ts[4],
            ts[5],
            ts[6],
            ts[7],
            ctl,
            arm_rate,
            arm_phase,
            arm_start
        );
        if (rc != 13) $fatal(1, "short cycles.txt at line %0d", t);
      end else begin
        mask = 0;
        ctl  = 0;
      end
      timebase = base + TIMEBASE_W'(t);
      cycle    = t;
      fe_valid = FE_LANES'(mask);
      for (int l = 0; l < FE_LANES; l++) begin
        fe_ts[l] = ts[l];
      end
      ft_arm     = (ctl & CTL_ARM) != 0;
      ft_rate    = arm_rate;
      ft_phase   = arm_phase;
      ft_start   = arm_start;
      mode_valid = (ctl & CTL_MODE) != 0;
      burst_stop = (ctl & CTL_STOP) != 0;
      srst_nxt   = (t + 1 < ncycles) && srst_column[t+1];
      acq_preset = (ctl & CTL_PRESET) != 0;
      acq_frame  = (ctl & CTL_FRAME) != 0;
      rst_n      = (ctl & CTL_RST) == 0;
      @(posedge clk);
      #0.5;
    end
    $fclose(fd);

    // Beats, frame by frame: a prefix of the reference, holding every
    // beat the reference says must have left
    matched      = 0;
    must_missing = 0;
    for (int b = 0; b < got_beats && b < MAX_BEATS; b++) begin
      int f;
      int pos;
      int e;
      f   = got_frame[b];
      pos = frame_pos.exists(f) ? frame_pos[f] : 0;
      e   = -1;
      for (int x = 0, n = 0; x < exp_beats; x++) begin
        if (exp_frame[x] == f) begin
          if (n == pos) begin
            e = x;
            break;
          end
          n++;
        end
      end
      frame_pos[f] = pos + 1;
      if (e < 0) begin
        if (errors < 20) $display("ERROR: beat %0d (frame %0d) not in the reference", b, f);
        errors++;
      end else if ((got_word[b] != exp_word[e]) || (got_first[b] != exp_first[e])
                   || (got_last[b] != exp_last[e]) || (got_field[b] != exp_field[e])
                   || (got_guard[b] != exp_guard[e])) begin
        if (errors < 20) begin
          $display(
              "ERROR: beat %0d frame %0d: got %08h f%0d l%0d field %0d guard %0d, expected %08h f%0d l%0d field %0d guard %0d",
              b, f, got_word[b], got_first[b], got_last[b], got_field[b], got_guard[b],
              exp_word[e], exp_first[e], exp_last[e], exp_field[e], exp_guard[e]);
        end
        errors++;
      end else begin
        matched++;
      end
    end
    for (int x = 0, n = 0, f = -1; x < exp_beats; x++) begin
      if (exp_frame[x] != f) begin
        f = exp_frame[x];
        n = 0;
      end
      if (exp_must[x] != 0 && !(frame_pos.exists(f) && n < frame_pos[f])) begin
        must_missing++;
      end
      n++;
    end
    if (must_missing != 0) begin
      $display("ERROR: %0d expected beats never left", must_missing);
      errors++;
    end

    // Totals
    if (got_evt != exp_evt) begin
      $display("ERROR: %0d events counted, expected %0d", got_evt, exp_evt);
      errors++;
    end
    if (got_err != exp_err) begin
      $display("ERROR: %0d window errors counted, expected %0d", got_err, exp_err);
      errors++;
    end
    if (got_los != exp_los) begin
      $display("ERROR: %0d loss-of-signal pulses, expected %0d", got_los, exp_los);
      errors++;
    end
    if (got_frames != exp_frames) begin
      $display("ERROR: %0d frame starts, expected %0d", got_frames, exp_frames);
      errors++;
    end
    if (int'(lock) != exp_lock) begin
      $display("ERROR: lock %0d at the end, expected %0d", lock, exp_lock);
      errors++;
    end

    $display("%s: %0d beats matched of %0d, %0d events, %0d window errors, %0d los, %0d starts",
             dir, matched, got_beats, got_evt, got_err, got_los, got_frames);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Cover points shared with the top level
  // ---------------------------------------------------------------------------
  cp_lanes_full :
  cover property (@(posedge clk) rst_n && &fe_valid);
  cp_slip_plus :
  cover property (@(posedge clk) rst_n && lock && nco_done == DONE_W'(9));
  cp_slip_minus :
  cover property (@(posedge clk) rst_n && lock && nco_done == DONE_W'(7));

endmodule
