// =============================================================================
// tb_acq.sv : cpd_acq unit testbench with the tracking front end
// =============================================================================

module tb_acq;

  timeunit 1ns; timeprecision 1ps;

  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
  import cpd_acq_pkg::*;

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
  // Stimulus
  // ---------------------------------------------------------------------------
  logic     [      FE_LANES-1:0]              fe_valid;
  logic     [      FE_LANES-1:0][   TS_W-1:0] fe_ts;
  logic                                       enable;
  logic     [ ACQ_DET_MIN_W-1:0]              det_min;
  logic     [     ACQ_MUL_W-1:0]              det_bg_mul;
  logic     [     ACQ_MUL_W-1:0]              sync_floor;
  logic     [     ACQ_MUL_W-1:0]              sync_bg_mul;
  logic     [ACQ_SYNC_WIN_W-1:0]              sync_window;
  logic                                       mode_valid;
  mode_t                                      mode;
  logic                                       srst_nxt;
  logic                                       burst_stop;

  // ---------------------------------------------------------------------------
  // Front end and acquisition
  // ---------------------------------------------------------------------------
  nco_win_t                                   nco;
  logic     [        DONE_W-1:0]              nco_done;
  beat_t                                      beat;
  logic     [               3:0]              evt_count;
  logic     [               3:0]              win_err_count;
  logic     [     WIN_SLOTS-1:0]              slot_valid;
  logic     [     WIN_SLOTS-1:0][COUNT_W-1:0] slot_count;
  logic     [     WIN_SLOTS-1:0][ TSUM_W-1:0] slot_tsum;
  logic     [     WIN_SLOTS-1:0]              slot_last;
  field_e   [     WIN_SLOTS-1:0]              slot_field;
  logic                                       frame_end;
  logic                                       frame_start;
  field_e                                     field;
  logic                                       lock;
  logic                                       los;
  logic                                       acq_preset;
  logic     [         NCO_W-1:0]              acq_rate;
  logic     [         NCO_W-1:0]              acq_phase;
  logic                                       acq_frame;
  logic                                       sync_found;
  logic                                       sync_miss;
  logic                                       new_preamble;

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
      .i_ft_en      (1'b0),
      .i_ft_rate    ('0),
      .i_ft_phase   ('0),
      .i_ft_start   ('0),
      .i_ft_arm     (1'b0),
      .i_loop_kp    (GAIN_SHIFT_W'(6)),
      .i_loop_ki    (GAIN_SHIFT_W'(6)),
      .i_lock_thr   (LOCK_LEVEL_W'(16'h0200)),
      .i_los_syms   (DARK_RUN_W'(24)),
      .i_los_level  (DARK_LEVEL_W'(2)),
      .i_burst_stop (burst_stop),
      .i_mode_valid (mode_valid),
      .i_mode       (mode),
      .i_acq_preset (acq_preset),
      .i_acq_rate   (acq_rate),
      .i_acq_phase  (acq_phase),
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

  cpd_acq u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_srst_nxt    (srst_nxt),
      .i_fe_valid    (fe_valid),
      .i_fe_ts       (fe_ts),
      .i_timebase    (timebase),
      .i_enable      (enable),
      .i_det_min     (det_min),
      .i_det_bg_mul  (det_bg_mul),
      .i_sync_floor  (sync_floor),
      .i_sync_bg_mul (sync_bg_mul),
      .i_sync_window (sync_window),
      .o_sync_found  (sync_found),
      .o_sync_miss   (sync_miss),
      .o_new_preamble(new_preamble),
      .i_nco         (nco),
      .o_acq_preset  (acq_preset),
      .o_acq_rate    (acq_rate),
      .o_acq_phase   (acq_phase),
      .o_acq_frame   (acq_frame)
  );

  // ---------------------------------------------------------------------------
  // NCO stop after the declared payload, as a stop from cpd_ctl
  // ---------------------------------------------------------------------------
  int stop_symbols;
  int payload_done;

  always @(posedge clk) begin
    int done;
    if (!rst_n || acq_preset) begin
      payload_done <= 0;
      burst_stop   <= 1'b0;
    end else begin
      done = payload_done;
      for (int k = 0; k < WIN_SLOTS; k++) begin
        if (slot_valid[k] && slot_last[k] && (slot_field[k] == FIELD_PAYLOAD)) done++;
      end
      burst_stop   <= (stop_symbols > 0) && (payload_done < stop_symbols) && (done >= stop_symbols);
      payload_done <= done;
    end
  end

  // ---------------------------------------------------------------------------
  // Event log
  // ---------------------------------------------------------------------------
  int     log_fd;
  int     cycle;
  field_e last_field;
  logic   last_lock;
  logic   last_active;

  // The sync threshold is internal, taken by the correlator with the preset
  always @(posedge clk) begin
    if (rst_n && (cycle >= 0)) begin
      if (field != last_field) begin
        $fdisplay(log_fd, "field %0d %0d", cycle, int'(field));
        last_field = field;
      end
      if (lock != last_lock) begin
        $fdisplay(log_fd, "lock %0d %0d", cycle, int'(lock));
        last_lock = lock;
      end
      if (nco.active != last_active) begin
        $fdisplay(log_fd, "active %0d %0d", cycle, int'(nco.active));
        last_active = nco.active;
      end
      if (acq_preset) begin
        $fdisplay(log_fd, "preset %0d 0x%08h 0x%08h %0d %0d", cycle, acq_rate, acq_phase,
                  int'(new_preamble), int'(u_dut.sync_thr));
      end
      if (acq_frame) $fdisplay(log_fd, "frame %0d", cycle);
      if (sync_found) $fdisplay(log_fd, "found %0d", cycle);
      if (sync_miss) $fdisplay(log_fd, "miss %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus from the case files
  // ---------------------------------------------------------------------------
  initial begin
    string        dir;
    int           fd;
    int           rc;
    int           ncycles;
    int           enable_cycle;
    int           mcode;
    int           count;
    int           cfg          [       5];
    int           resets       [       6];
    logic  [31:0] next_cycle;
    int           mask;
    logic  [19:0] ts           [FE_LANES];

    if (!$value$plusargs("case=%s", dir)) $fatal(1, "no +case=<directory>");
    fd = $fopen({dir, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/config.txt", dir);
    rc = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        ncycles,
        enable_cycle,
        mcode,
        cfg[0],
        cfg[1],
        cfg[2],
        cfg[3],
        cfg[4],
        resets[0],
        resets[1],
        resets[2],
        resets[3],
        resets[4],
        resets[5],
        count,
        stop_symbols
    );
    if (rc != 16) $fatal(1, "short config.txt");
    $fclose(fd);

    log_fd = $fopen({dir, "/log.txt"}, "w");
    if (log_fd == 0) $fatal(1, "cannot write %s/log.txt", dir);

    det_min           = ACQ_DET_MIN_W'(cfg[0]);
    det_bg_mul        = ACQ_MUL_W'(cfg[1]);
    sync_floor        = ACQ_MUL_W'(cfg[2]);
    sync_bg_mul       = ACQ_MUL_W'(cfg[3]);
    sync_window       = ACQ_SYNC_WIN_W'(cfg[4]);
    mode              = '0;
    mode.m_code       = m_code_e'(mcode);
    mode.count_minus1 = CW_COUNT_W'(count - 1);
    mode_valid        = 1'b0;
    srst_nxt          = 1'b0;
    enable            = 1'b0;
    fe_valid          = '0;
    fe_ts             = '0;
    timebase          = '0;
    cycle             = -1;
    last_field        = FIELD_NONE;
    last_lock         = 1'b0;
    last_active       = 1'b0;

    rst_n             = 1'b0;
    repeat (4) @(posedge clk);
    #0.5;
    rst_n = 1'b1;

    fd    = $fopen({dir, "/events.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/events.txt", dir);
    rc = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h",
        next_cycle,
        mask,
        ts[0],
        ts[1],
        ts[2],
        ts[3],
        ts[4],
        ts[5],
        ts[6],
        ts[7]
    );
    if (rc != 10) $fatal(1, "short events.txt");

    for (int t = 0; t < ncycles; t++) begin
      cycle    = t;
      timebase = TIMEBASE_W'(t);
      enable   = (t >= enable_cycle) && !((resets[5] > 0) && (t >= resets[4])
                                          && (t < resets[4] + resets[5]));
      fe_valid = '0;
      if (next_cycle == 32'(t)) begin
        fe_valid = FE_LANES'(mask);
        for (int l = 0; l < FE_LANES; l++) fe_ts[l] = ts[l];
        rc = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h",
            next_cycle,
            mask,
            ts[0],
            ts[1],
            ts[2],
            ts[3],
            ts[4],
            ts[5],
            ts[6],
            ts[7]
        );
      end
      mode_valid = (field == FIELD_HEADER);
      // The units register their soft reset, so it is driven a cycle ahead
      srst_nxt   = (resets[1] > 0) && (t + 1 >= resets[0]) && (t + 1 < resets[0] + resets[1]);
      rst_n      = !((resets[3] > 0) && (t >= resets[2]) && (t < resets[2] + resets[3]));
      @(posedge clk);
      #0.5;
    end
    $fclose(fd);
    $fdisplay(log_fd, "end %0d", ncycles);
    $fclose(log_fd);
    $finish;
  end

endmodule
