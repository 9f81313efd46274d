// =============================================================================
// cpd_scoreboard.sv : output record checker and latency measurement
// =============================================================================

module cpd_scoreboard
  import cpd_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [           31:0] i_timebase,
    input int                     i_epoch,
    input logic                   i_tvalid,
    input logic                   i_tready,
    input logic [AXIS_DATA_W-1:0] i_tdata,
    input logic                   i_tlast,
    input logic                   i_tuser
);

  localparam int REPORT_MAX = 8;

  // ---------------------------------------------------------------------------
  // Expected stream
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [AXIS_DATA_W-1:0] tdata;
    logic                   tuser;
    logic                   tlast;
    int                     record;
    int                     beat;
  } beat_s;

  typedef struct {
    int     epoch;
    longint last_slot_cycle;
    int     first_beat;
    int     beats;
    longint latency_limit;
  } record_s;

  beat_s   exp_beats     [$];
  record_s exp_records   [$];
  int      section_first [int];
  int      section_end   [int];
  bit      section_cut   [int];

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int      errors;
  int      mismatches;
  int      pointer;
  int      section_epoch;
  longint  beats_seen;
  longint  records_seen;
  longint  latency_max;
  longint  latency_sum;
  int      latency_count;
  longint  latency_limit;
  int      latency_over;
  int      records_cut;
  int      epoch_last;
  int      bad_beats     [int];

  initial begin
    errors        = 0;
    mismatches    = 0;
    pointer       = 0;
    section_epoch = -1;
    beats_seen    = 0;
    records_seen  = 0;
    latency_max   = 0;
    latency_sum   = 0;
    latency_count = 0;
    latency_limit = 0;
    latency_over  = 0;
    records_cut   = 0;
    epoch_last    = 0;
  end

  task automatic load(input string path);
    int                        fd;
    int                        fields;
    string                     kind;
    int                        epoch;
    int                        cut;
    int                        index;
    longint                    cycle;
    int                        beats;
    longint                    limit;
    logic    [AXIS_DATA_W-1:0] tdata;
    int                        tuser;
    int                        tlast;
    beat_s                     beat;
    record_s                   record;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("SCOREBOARD ERROR: cannot open expected stream %s", path);
      errors++;
      return;
    end
    epoch = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%s", kind);
      if (fields != 1) break;
      if (kind == "S") begin
        fields = $fscanf(fd, "%d %d\n", epoch, cut);
        section_first[epoch] = exp_beats.size();
        section_end[epoch] = exp_beats.size();
        section_cut[epoch] = cut != 0;
        if (epoch > epoch_last) epoch_last = epoch;
      end else if (kind == "R") begin
        fields                 = $fscanf(fd, "%d %d %d %d\n", index, cycle, beats, limit);
        record.epoch           = epoch;
        record.last_slot_cycle = cycle;
        record.first_beat      = exp_beats.size();
        record.beats           = beats;
        record.latency_limit   = limit;
        exp_records.push_back(record);
      end else if (kind == "B") begin
        fields = $fscanf(fd, "%d %d %h\n", tuser, tlast, tdata);
        beat.tdata = tdata;
        beat.tuser = tuser[0];
        beat.tlast = tlast[0];
        beat.record = exp_records.size() - 1;
        beat.beat = exp_beats.size() - exp_records[$].first_beat;
        exp_beats.push_back(beat);
        section_end[epoch] = exp_beats.size();
      end else begin
        $display("SCOREBOARD ERROR: unknown line kind '%s'", kind);
        errors++;
        break;
      end
    end
    $fclose(fd);
    $display("SCOREBOARD: %0d records, %0d beats expected", exp_records.size(), exp_beats.size());
  endtask

  // ---------------------------------------------------------------------------
  // Epoch change
  // ---------------------------------------------------------------------------
  // An i_rst_n ends the current section. Only a section marked cuttable may be
  // left part-way, because the scenario resets while records are still due.
  task automatic enter_epoch(input int epoch);
    if (section_epoch >= 0 && section_end.exists(
            section_epoch
        ) && pointer < section_end[section_epoch]) begin
      if (section_cut[section_epoch]) begin
        records_cut += exp_beats[section_end[section_epoch]-1].record - exp_beats[pointer].record + 1;
      end else begin
        $display("SCOREBOARD ERROR: epoch %0d ended with %0d beats outstanding (record %0d)",
                 section_epoch, section_end[section_epoch] - pointer, exp_beats[pointer].record);
        errors++;
      end
    end
    section_epoch = epoch;
    pointer = section_first.exists(epoch) ? section_first[epoch] : exp_beats.size();
  endtask

  function automatic string describe(input logic [AXIS_DATA_W-1:0] tdata, input logic tuser);
    if (!tuser) return "data";
    return $sformatf(
        "status type %0d cw %0d burst %0d crc %0d iter %0d m %0d rate %0d",
        tdata[3:0],
        tdata[22:16],
        tdata[31:24],
        tdata[4],
        tdata[11:8],
        tdata[13:12],
        tdata[15:14]
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Beat check
  // ---------------------------------------------------------------------------
  beat_s  expected;
  longint latency;
  longint bound;

  always @(posedge i_clk) begin
    if (i_epoch != section_epoch && i_epoch >= 0) enter_epoch(i_epoch);
    if (i_rst_n && i_tvalid && i_tready) begin
      beats_seen++;
      if (i_tlast) records_seen++;
      if (!section_end.exists(section_epoch) || pointer >= section_end[section_epoch]) begin
        mismatches++;
        if (mismatches <= REPORT_MAX)
          $display(
              "SCOREBOARD MISMATCH: unexpected beat %0d after the end of epoch %0d: tuser %0b tlast %0b tdata %016h (%s)",
              beats_seen - 1,
              section_epoch,
              i_tuser,
              i_tlast,
              i_tdata,
              describe(
                  i_tdata, i_tuser
              )
          );
      end else begin
        expected = exp_beats[pointer];
        if (expected.tdata !== i_tdata || expected.tuser !== i_tuser || expected.tlast !== i_tlast)
        begin
          mismatches++;
          bad_beats[expected.record] = bad_beats.exists(expected.record) ?
              bad_beats[expected.record] + 1 : 1;
          if (mismatches <= REPORT_MAX) begin
            $display("SCOREBOARD MISMATCH: record %0d beat %0d at cycle %0d", expected.record,
                     expected.beat, i_timebase);
            $display("  expected tuser %0b tlast %0b tdata %016h (%s)", expected.tuser,
                     expected.tlast, expected.tdata, describe(expected.tdata, expected.tuser));
            $display("  actual   tuser %0b tlast %0b tdata %016h (%s)", i_tuser, i_tlast, i_tdata,
                     describe(i_tdata, i_tuser));
          end
        end
        if (expected.tlast && exp_records[expected.record].last_slot_cycle >= 0) begin
          latency = longint'(i_timebase) - exp_records[expected.record].last_slot_cycle;
          latency_sum += latency;
          latency_count++;
          if (latency > latency_max) latency_max = latency;
          bound = exp_records[expected.record].latency_limit > 0 ?
              exp_records[expected.record].latency_limit : latency_limit;
          if (bound > 0 && latency > bound) begin
            latency_over++;
            if (latency_over <= REPORT_MAX)
              $display(
                  "SCOREBOARD LATENCY: record %0d took %0d cycles, limit %0d",
                  expected.record,
                  latency,
                  bound
              );
          end
        end
        pointer++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  function automatic bit all_received();
    return section_end.exists(section_epoch) ? pointer >= section_end[section_epoch] : 1'b1;
  endfunction

  task automatic report_records();
    int shown = 0;
    foreach (bad_beats[record]) begin
      if (shown++ < 20)
        $display(
            "SCOREBOARD RECORD %0d: %0d of %0d beats differ",
            record,
            bad_beats[record],
            exp_records[record].beats
        );
    end
  endtask

  function automatic int outstanding();
    return section_end.exists(section_epoch) ? section_end[section_epoch] - pointer : 0;
  endfunction

endmodule
