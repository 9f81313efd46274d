// =============================================================================
// tb_track_accept.sv : tracking accuracy testbench, ingest to acquisition
// =============================================================================

module tb_track_accept;

  timeunit 1ns; timeprecision 1ps;

  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
  import cpd_acq_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and time base
  // ---------------------------------------------------------------------------
  logic                  clk;
  logic                  rst_n;
  logic [TIMEBASE_W-1:0] timebase;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Settings from the case
  // ---------------------------------------------------------------------------
  logic     [    FE_LANES-1:0]              fe_valid;
  logic     [    FE_LANES-1:0][   TS_W-1:0] fe_ts;
  logic                                     ft_en;
  logic     [       NCO_W-1:0]              ft_rate;
  logic     [       NCO_W-1:0]              ft_phase;
  logic     [  TIMEBASE_W-1:0]              ft_start;
  logic                                     ft_arm;
  logic     [GAIN_SHIFT_W-1:0]              loop_kp;
  logic     [GAIN_SHIFT_W-1:0]              loop_ki;
  logic                                     mode_valid;
  mode_t                                    mode;

  // ---------------------------------------------------------------------------
  // Units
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
  logic                                     acq_preset;
  logic     [       NCO_W-1:0]              acq_rate;
  logic     [       NCO_W-1:0]              acq_phase;
  logic                                     acq_frame;
  logic                                     sync_found;
  logic                                     sync_miss;
  logic                                     new_preamble;

  cpd_ingest u_ingest (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_srst_nxt     (1'b0),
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
      .i_srst_nxt   (1'b0),
      .i_timebase   (timebase),
      .i_ft_en      (ft_en),
      .i_ft_rate    (ft_rate),
      .i_ft_phase   (ft_phase),
      .i_ft_start   (ft_start),
      .i_ft_arm     (ft_arm),
      .i_loop_kp    (loop_kp),
      .i_loop_ki    (loop_ki),
      .i_lock_thr   (LOCK_LEVEL_W'(16'h0200)),
      .i_los_syms   (DARK_RUN_W'(24)),
      .i_los_level  (DARK_LEVEL_W'(2)),
      .i_burst_stop (1'b0),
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

  cpd_acq u_acq (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_srst_nxt    (1'b0),
      .i_fe_valid    (fe_valid),
      .i_fe_ts       (fe_ts),
      .i_timebase    (timebase),
      .i_enable      (!ft_en),
      .i_det_min     (ACQ_DET_MIN_RESET),
      .i_det_bg_mul  (ACQ_DET_BG_MUL_RESET),
      .i_sync_floor  (ACQ_SYNC_FLOOR_RESET),
      .i_sync_bg_mul (ACQ_SYNC_BG_MUL_RESET),
      .i_sync_window (ACQ_SYNC_WIN_RESET),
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
  // Phase log and gain change
  // ---------------------------------------------------------------------------
  // The descriptor seen in cycle t belongs to window t - 1. One line is
  // written for the first window of every symbol. The loop takes the
  // tracking gains as a host would, once o_lock is set some symbols after the
  // frame start.
  int                      log_fd;
  int                      trace_fd;
  int                      cycle;
  int                      switch_syms;
  int                      framed_syms;
  logic                    framed;
  logic                    switched;
  logic [GAIN_SHIFT_W-1:0] track_kp;
  logic [GAIN_SHIFT_W-1:0] track_ki;
  logic [  SLOT_IDX_W-1:0] last_int;

  always @(posedge clk) begin
    if (rst_n && (cycle >= 1)) begin
      if (nco.active && (nco.flush || (nco.pos[NCO_W-1:NCO_FRAC_W] < last_int))) begin
        $fdisplay(log_fd, "sym %0d %0d %0d %0d", cycle - 1, nco.pos, int'(nco.field), int'(lock));
        if (framed) framed_syms++;
      end
      last_int <= nco.active ? nco.pos[NCO_W-1:NCO_FRAC_W] : '1;
      if (framed && !switched && lock && (framed_syms >= switch_syms)) begin
        loop_kp  = track_kp;
        loop_ki  = track_ki;
        switched = 1'b1;
        $fdisplay(log_fd, "switch %0d", cycle);
      end
      if (frame_start) begin
        framed = 1'b1;
        $fdisplay(log_fd, "frame %0d", cycle);
      end
      if (acq_preset) $fdisplay(log_fd, "preset %0d %0d", cycle, int'(new_preamble));
      if (sync_found) $fdisplay(log_fd, "found %0d", cycle);
      if (sync_miss) $fdisplay(log_fd, "miss %0d", cycle);
      if (los) $fdisplay(log_fd, "los %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Loop trace
  // ---------------------------------------------------------------------------
  // With +trace, every active window, every batch of completed data slots and
  // the rate word of every acquisition preset go to trace.txt, so that the NCO
  // can be checked against the loop equations from the slots alone.
  always @(posedge clk) begin
    if ((trace_fd != 0) && rst_n && (cycle >= 1)) begin
      if (nco.active) $fdisplay(trace_fd, "win %0d %0d", cycle - 1, nco.pos);
    end
    if ((trace_fd != 0) && rst_n && (cycle >= 0)) begin
      if (acq_preset && !ft_en) $fdisplay(trace_fd, "load %0d %0d", cycle, acq_rate);
      if (|slot_valid) begin
        $fwrite(trace_fd, "slots %0d", cycle);
        for (int k = 0; k < WIN_SLOTS; k++) begin
          if (slot_valid[k]) begin
            $fwrite(trace_fd, " %0d:%0d:%0d:%0d", slot_count[k], slot_tsum[k], slot_last[k],
                    int'(slot_field[k]));
          end
        end
        $fwrite(trace_fd, "\n");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    string        dir;
    int           fd;
    int           rc;
    int           ncycles;
    int           mcode;
    int           use_ft;
    int           kp;
    int           ki;
    int           kp2;
    int           ki2;
    logic  [31:0] rate_word;
    logic  [31:0] phase_word;
    logic  [31:0] start_word;
    logic  [31:0] next_cycle;
    int           mask;
    logic  [19:0] ts         [FE_LANES];

    if (!$value$plusargs("case=%s", dir)) $fatal(1, "no +case=<directory>");
    fd = $fopen({dir, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/config.txt", dir);
    rc = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %h %h %h",
        ncycles,
        use_ft,
        mcode,
        kp,
        ki,
        kp2,
        ki2,
        switch_syms,
        rate_word,
        phase_word,
        start_word
    );
    if (rc != 11) $fatal(1, "short config.txt");
    $fclose(fd);

    log_fd = $fopen({dir, "/log.txt"}, "w");
    if (log_fd == 0) $fatal(1, "cannot write %s/log.txt", dir);
    trace_fd = 0;
    if ($test$plusargs("trace")) begin
      trace_fd = $fopen({dir, "/trace.txt"}, "w");
      if (trace_fd == 0) $fatal(1, "cannot write %s/trace.txt", dir);
    end

    ft_en       = (use_ft != 0);
    ft_rate     = rate_word;
    ft_phase    = phase_word;
    ft_start    = start_word;
    ft_arm      = 1'b0;
    loop_kp     = GAIN_SHIFT_W'(kp);
    loop_ki     = GAIN_SHIFT_W'(ki);
    track_kp    = GAIN_SHIFT_W'(kp2);
    track_ki    = GAIN_SHIFT_W'(ki2);
    framed      = 1'b0;
    framed_syms = 0;
    switched    = 1'b0;
    mode        = '0;
    mode.m_code = m_code_e'(mcode);
    mode_valid  = 1'b0;
    fe_valid    = '0;
    fe_ts       = '0;
    timebase    = '0;
    cycle       = -1;

    rst_n       = 1'b0;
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
      ft_arm     = ft_en && (t == 2);
      mode_valid = (field == FIELD_HEADER);
      @(posedge clk);
      #0.5;
    end
    $fclose(fd);
    $fdisplay(log_fd, "end %0d", ncycles);
    $fclose(log_fd);
    if (trace_fd != 0) $fclose(trace_fd);
    $finish;
  end

endmodule
