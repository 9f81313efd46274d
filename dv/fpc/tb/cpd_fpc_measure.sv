// =============================================================================
// cpd_fpc_measure.sv : drive word and telemetry log, target figures
// =============================================================================

module cpd_fpc_measure
  import cpd_fpc_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input longint                  i_cycle,
    input logic                    i_fsm_valid,
    input logic   [   DRIVE_W-1:0] i_fsm_x,
    input logic   [   DRIVE_W-1:0] i_fsm_y,
    input logic                    i_tlm_tvalid,
    input logic                    i_tlm_tready,
    input logic   [TLM_DATA_W-1:0] i_tlm_tdata,
    input logic                    i_tlm_tlast
);

  // ---------------------------------------------------------------------------
  // Logs
  // ---------------------------------------------------------------------------
  typedef struct {
    longint cycle;
    int     x;
    int     y;
  } word_t;

  typedef struct {
    longint sigma;
    bit     dark;
    bit     timeout;
    int     ex;
    int     ey;
    int     x;
    int     y;
    int     mode;
    bit     ran;
    bit     limit_x;
    bit     limit_y;
    bit     took_set;
    int     tick;
  } record_t;

  word_t                    words          [$];
  record_t                  records        [$];
  logic    [TLM_DATA_W-1:0] first_beat;
  bit                       have_first;
  bit                       dac_offset;
  int                       errors;
  int                       result_fd;
  longint                   last_fsm_cycle;
  longint                   reset_end;

  initial begin
    have_first     = 1'b0;
    dac_offset     = 1'b0;
    errors         = 0;
    result_fd      = 0;
    last_fsm_cycle = -1;
    reset_end      = -1;
  end

  function automatic int drive_value(input logic [DRIVE_W-1:0] word);
    logic [DRIVE_W-1:0] twos;
    twos = dac_offset ? {~word[DRIVE_W-1], word[DRIVE_W-2:0]} : word;
    return int'($signed(twos));
  endfunction

  // A hard reset restarts the tick numbers, so the logs restart with it
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      words.delete();
      records.delete();
      have_first     = 1'b0;
      last_fsm_cycle = -1;
      reset_end      = i_cycle;
    end else begin
      if (i_fsm_valid) begin
        words.push_back('{i_cycle, drive_value(i_fsm_x), drive_value(i_fsm_y)});
        last_fsm_cycle = i_cycle;
      end
      if (i_tlm_tvalid && i_tlm_tready) begin
        if (!i_tlm_tlast) begin
          if (have_first) fail($sformatf("two first beats in a row at cycle %0d", i_cycle));
          first_beat = i_tlm_tdata;
          have_first = 1'b1;
        end else if (!have_first) begin
          fail($sformatf("second beat without a first at cycle %0d", i_cycle));
        end else begin
          records.push_back(decode(first_beat, i_tlm_tdata));
          have_first = 1'b0;
        end
      end
    end
  end

  function automatic record_t decode(input logic [63:0] beat0, input logic [63:0] beat1);
    record_t record;
    record.sigma    = longint'(beat0[29:0]);
    record.dark     = beat0[30];
    record.timeout  = beat0[31];
    record.ex       = int'($signed(beat0[47:32]));
    record.ey       = int'($signed(beat0[63:48]));
    record.x        = int'($signed(beat1[15:0]));
    record.y        = int'($signed(beat1[31:16]));
    record.mode     = int'(beat1[34:32]);
    record.ran      = beat1[35];
    record.limit_x  = beat1[36];
    record.limit_y  = beat1[37];
    record.took_set = beat1[38];
    record.tick     = int'(beat1[63:40]);
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // A missed figure does not fail the run, so that the replay still runs. The
  // make target of the figure reads the result lines and fails instead.
  function automatic void fail(input string text);
    $display("MEASURE ERROR: %s", text);
    errors++;
  endfunction

  function automatic void result(input string target, input string figure, input string measured,
                                 input string limit, input bit pass);
    string line;
    line = $sformatf("RESULT %s %s %s limit %s %s", target, figure, measured, limit,
                     pass ? "pass" : "FAIL");
    $display("%s", line);
    if (result_fd != 0) $fdisplay(result_fd, "%s", line);
  endfunction

  // Records must be one per tick with no gap, or a figure drawn from them
  // would skip ticks.
  function automatic bit records_whole(input int first, input int last);
    for (int i = first + 1; i <= last; i++)
    if (records[i].tick != ((records[i-1].tick + 1) & 24'hFF_FFFF)) begin
      fail($sformatf("telemetry skips from tick %0d to %0d", records[i-1].tick, records[i].tick));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Update rate
  // ---------------------------------------------------------------------------
  function automatic void check_rate(input int updates, input longint interval,
                                     input longint overruns, input longint ticks);
    int spaced;
    spaced = 0;
    for (int i = 1; i < words.size(); i++)
    if (words[i].cycle - words[i-1].cycle == interval) spaced++;
    result("fpc-rate", "drive_words_at_interval", $sformatf("%0d/%0d", spaced + 1, updates),
           $sformatf("%0d", updates),
           words.size() == updates && spaced == updates - 1 && overruns == 0 &&
           ticks == longint'(updates));
    $display("MEASURE rate interval %0d drive words %0d ticks %0d overruns %0d", interval,
             words.size(), ticks, overruns);
  endfunction

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  // The driver's updates and the drive words pair up one for one in a run
  // with no timeout, overrun or reset.
  function automatic void check_latency(ref longint last_cycles[$], input int limit);
    longint worst;
    longint best;
    longint delay;
    worst = -1;
    best  = 1 << 30;
    if (last_cycles.size() != words.size())
      fail($sformatf("%0d updates against %0d drive words", last_cycles.size(), words.size()));
    for (int i = 0; i < words.size() && i < last_cycles.size(); i++) begin
      delay = words[i].cycle - last_cycles[i];
      if (delay > worst) worst = delay;
      if (delay < best) best = delay;
    end
    $display("MEASURE latency min %0d max %0d over %0d updates", best, worst, words.size());
    result("fpc-latency", "max_cycles", $sformatf("%0d", worst), $sformatf("%0d", limit),
           worst >= 0 && worst <= limit && last_cycles.size() == words.size());
  endfunction

  // ---------------------------------------------------------------------------
  // Ratio accuracy
  // ---------------------------------------------------------------------------
  // The exact ratio is 32768 X / sigma, saturated to the Q1.15 range, from the
  // sums the driver sent. Dark offsets are zero in this run.
  function automatic real exact_ratio(input longint difference, input longint sigma);
    real value;
    value = 32768.0 * real'(difference) / real'(sigma);
    if (value > 32767.0) value = 32767.0;
    if (value < -32768.0) value = -32768.0;
    return value;
  endfunction

  // Empty updates, sent around commits, and their records are left out of
  // the pairing, because the first of them may go out before telemetry is on.
  function automatic void check_ratio(ref longint sums[$][4], input real limit,
                                      input longint sig_min);
    real     worst;
    real     error;
    longint  sigma;
    longint  x;
    longint  y;
    longint  sent     [$]   [4];
    record_t received [$];
    int      positions[int];
    int      checked;
    worst   = 0.0;
    checked = 0;
    foreach (sums[i])
    if (sums[i][0] + sums[i][1] + sums[i][2] + sums[i][3] != 0) sent.push_back(sums[i]);
    foreach (records[i]) if (records[i].sigma != 0) received.push_back(records[i]);
    if (sent.size() != received.size())
      fail($sformatf("%0d updates against %0d records", sent.size(), received.size()));
    for (int i = 0; i < received.size() && i < sent.size(); i++) begin
      sigma = sent[i][0] + sent[i][1] + sent[i][2] + sent[i][3];
      x     = (sent[i][0] + sent[i][3]) - (sent[i][1] + sent[i][2]);
      y     = (sent[i][0] + sent[i][1]) - (sent[i][2] + sent[i][3]);
      if (received[i].sigma != sigma) begin
        fail($sformatf("tick %0d sigma %0d, sent %0d", received[i].tick, received[i].sigma, sigma));
        continue;
      end
      if (sigma < sig_min) continue;
      error = exact_ratio(x, sigma) - real'(received[i].ex);
      error = (error < 0.0) ? -error : error;
      if (error > worst) worst = error;
      if (error > limit)
        $display(
            "MEASURE ratio tick %0d sigma %0d X %0d e_x %0d exact %.3f",
            received[i].tick,
            sigma,
            x,
            received[i].ex,
            exact_ratio(
                x, sigma
            )
        );
      error = exact_ratio(y, sigma) - real'(received[i].ey);
      error = (error < 0.0) ? -error : error;
      if (error > worst) worst = error;
      if (error > limit)
        $display(
            "MEASURE ratio tick %0d sigma %0d Y %0d e_y %0d exact %.3f",
            received[i].tick,
            sigma,
            y,
            received[i].ey,
            exact_ratio(
                y, sigma
            )
        );
      positions[$clog2(sigma+1)-1] = 1;
      checked++;
    end
    $display("MEASURE ratio %0d updates over %0d leading-one positions", checked, positions.num());
    result("fpc-ratio", "max_error_lsb", $sformatf("%.3f", worst), $sformatf("%.1f", limit),
           checked > 0 && worst <= limit && sent.size() == received.size());
  endfunction

  // ---------------------------------------------------------------------------
  // Tick of a cycle
  // ---------------------------------------------------------------------------
  // Every tick gives one drive word pair FPC_LATENCY cycles later, so the
  // n-th word since the hard reset belongs to tick n.
  function automatic int tick_of_cycle(input longint cycle);
    for (int i = 0; i < words.size(); i++) if (words[i].cycle - FPC_LATENCY == cycle) return i;
    return -1;
  endfunction

  function automatic int record_of_tick(input int tick);
    for (int i = 0; i < records.size(); i++) if (records[i].tick == (tick & 24'hFF_FFFF)) return i;
    return -1;
  endfunction

  // Error of one axis averaged over the records from first to i, at most
  // AVERAGE of them. The shot noise of one update is about 130 error LSB
  // rms at full signal, so a settled error is judged on the average.
  localparam int AVERAGE = 16;

  function automatic real mean_error(input int i, input int first, input bit axis);
    real sum;
    int  start;
    start = (i - AVERAGE + 1 > first) ? i - AVERAGE + 1 : first;
    sum   = 0.0;
    for (int k = start; k <= i; k++) sum += real'(axis ? records[k].ey : records[k].ex);
    return sum / real'(i - start + 1);
  endfunction

  function automatic bit settled_at(input int i, input int first, input int error_max);
    real mean_x;
    real mean_y;
    mean_x = mean_error(i, first, 1'b0);
    mean_y = mean_error(i, first, 1'b1);
    return mean_x * mean_x <= real'(error_max) * real'(error_max) &&
           mean_y * mean_y <= real'(error_max) * real'(error_max);
  endfunction

  // ---------------------------------------------------------------------------
  // Limit cycle
  // ---------------------------------------------------------------------------
  // Each commit starts a segment (its first record carries the set flag).
  // Past settle records of a TRACK segment the drive words must stay within
  // max_span LSB peak to peak on each axis.
  function automatic void check_limit_cycle(input string target, input int settle,
                                            input int max_span);
    int start;
    int segments;
    int worst;
    int low_x, high_x, low_y, high_y;
    int stop;
    bit pass;
    segments = 0;
    worst    = 0;
    pass     = records_whole(0, records.size() - 1);
    start    = 0;
    while (start < records.size()) begin
      stop = start + 1;
      while (stop < records.size() && !records[stop].took_set) stop++;
      if (records[start].mode == MODE_TRACK && stop - start > settle) begin
        low_x  = records[start+settle].x;
        high_x = low_x;
        low_y  = records[start+settle].y;
        high_y = low_y;
        for (int i = start + settle; i < stop; i++) begin
          if (records[i].mode != MODE_TRACK)
            fail($sformatf("tick %0d left TRACK", records[i].tick));
          low_x  = (records[i].x < low_x) ? records[i].x : low_x;
          high_x = (records[i].x > high_x) ? records[i].x : high_x;
          low_y  = (records[i].y < low_y) ? records[i].y : low_y;
          high_y = (records[i].y > high_y) ? records[i].y : high_y;
        end
        $display("MEASURE limit cycle segment ticks %0d..%0d span x %0d y %0d drive %0d %0d",
                 records[start].tick, records[stop-1].tick, high_x - low_x, high_y - low_y,
                 records[stop-1].x, records[stop-1].y);
        if (high_x - low_x > worst) worst = high_x - low_x;
        if (high_y - low_y > worst) worst = high_y - low_y;
        segments++;
      end
      start = stop;
    end
    result(target, "drive_span_lsb_after_settle", $sformatf("%0d over %0d segments", worst, segments
           ), $sformatf("%0d", max_span), pass && segments > 0 && worst <= max_span);
  endfunction

  // ---------------------------------------------------------------------------
  // Anti-windup
  // ---------------------------------------------------------------------------
  // The cause is removed at the first plant update after a run of
  // disturbance on the axis returns to zero. The held run before it and the
  // recovery after it are read from the records of the matching ticks.
  function automatic void check_antiwindup(input longint removal_cycle, input int low,
                                           input int high, input int hold_min,
                                           input int recover_max, input int error_max);
    int tick;
    int first;
    int held;
    int recovered;
    bit at_low;
    bit crossed;
    int crossing;
    tick  = tick_of_cycle(removal_cycle);
    first = record_of_tick(tick);
    if (tick < 0 || first < 1) begin
      fail($sformatf("no record of the tick at cycle %0d", removal_cycle));
      result("fpc-antiwindup", "updates_to_return", "none", $sformatf("%0d", recover_max), 1'b0);
      return;
    end
    void'(records_whole(0, records.size() - 1));
    at_low = records[first-1].x == low;
    held   = 0;
    for (int i = first - 1; i >= 0; i--) begin
      if (records[i].x != (at_low ? low : high) || !records[i].limit_x) break;
      held++;
    end
    recovered = -1;
    crossed   = 1'b0;
    crossing  = -1;
    for (int i = first; i < records.size() && !records[i].timeout; i++) begin
      if (records[i].x == (at_low ? high : low) && !crossed) begin
        crossed  = 1'b1;
        crossing = i - first;
      end
      if (!settled_at(i, first, error_max) || records[i].dark) recovered = -1;
      else if (recovered < 0) recovered = i - first;
    end
    $display("MEASURE antiwindup held %0d ticks at %0d, recovered after %0d, opposite limit %s",
             held, at_low ? low : high, recovered, crossed ? $sformatf
             ("reached after %0d", crossing) : "not reached");
    result("fpc-antiwindup", "updates_to_return", $sformatf("%0d", recovered), $sformatf(
           "%0d", recover_max),
           held >= hold_min && recovered >= 0 && recovered <= recover_max && !crossed);
  endfunction

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  // Point index of offset (px, py) on the square spiral
  function automatic int spiral_index(input int px, input int py);
    int x, y, leg, dir, index;
    x     = 0;
    y     = 0;
    index = 0;
    leg   = 1;
    dir   = 0;
    while (!(x == px && y == py)) begin
      for (int turn = 0; turn < 2; turn++) begin
        for (int step = 0; step < leg; step++) begin
          case (dir)
            0: x++;
            1: y++;
            2: x--;
            default: y--;
          endcase
          index++;
          if (x == px && y == py) return index;
        end
        dir = (dir + 1) % 4;
      end
      leg++;
      if (leg > 200) return -1;
    end
    return index;
  endfunction

  // The scan starts at the first SCAN record. The spot sits at mirror
  // (spot_x, spot_y) in drive LSB, so the nearest point is the rounded
  // offset from the scan center.
  function automatic void check_acquisition(
      input string label, input int center_x, input int center_y, input int step, input int dwell,
      input int acq_n, input int spot_x, input int spot_y, input int settle, input int error_max,
      input int settle_max, input int tolerance);
    int scan;
    int track;
    int px, py;
    int arrival;
    int delay;
    int settled;
    int last_x, last_y;
    bit pass;
    scan  = -1;
    track = -1;
    for (int i = 0; i < records.size(); i++) begin
      if (scan < 0 && records[i].mode == MODE_SCAN) scan = i;
      if (scan >= 0 && records[i].mode == MODE_TRACK) begin
        track = i;
        break;
      end
    end
    if (scan < 0 || track < 0) begin
      fail($sformatf("%s: no SCAN to TRACK transition", label));
      result("fpc-acquisition", label, "no acquisition", "", 1'b0);
      return;
    end
    void'(records_whole(scan, records.size() - 1));
    px      = int'($floor(real'(spot_x - center_x) / real'(step) + 0.5));
    py      = int'($floor(real'(spot_y - center_y) / real'(step) + 0.5));
    arrival = scan + spiral_index(px, py) * ((dwell < 1) ? 1 : dwell);
    delay   = track - arrival;
    last_x  = records[track-1].x;
    last_y  = records[track-1].y;
    settled = -1;
    for (int i = track; i < records.size() && !records[i].timeout; i++) begin
      if (!settled_at(i, track, error_max) || records[i].mode != MODE_TRACK) settled = -1;
      else if (settled < 0) settled = i - track;
    end
    // tolerance widens the window around the nearest point, in scan steps
    pass = delay >= acq_n - 1 && delay <= acq_n + settle && settled >= 0 &&
           settled <= settle_max &&
           (last_x - (center_x + px * step)) * 2 <= step * (2 * tolerance + 1) &&
           (center_x + px * step - last_x) * 2 <= step * (2 * tolerance + 1) &&
           (last_y - (center_y + py * step)) * 2 <= step * (2 * tolerance + 1) &&
           (center_y + py * step - last_y) * 2 <= step * (2 * tolerance + 1);
    $display("MEASURE acquisition %s point (%0d,%0d) index %0d, TRACK %0d ticks after arrival, \
last scan drive %0d %0d, settled after %0d",
             label, px, py, spiral_index(px, py), delay, last_x, last_y, settled);
    result("fpc-acquisition", label, $sformatf("track_after_arrival %0d settled %0d", delay, settled
           ), $sformatf("%0d..%0d, %0d", acq_n - 1, acq_n + settle, settle_max), pass);
  endfunction

endmodule
