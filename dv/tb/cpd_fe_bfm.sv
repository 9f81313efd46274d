// =============================================================================
// cpd_fe_bfm.sv : front-end event player for eight lanes
// =============================================================================

module cpd_fe_bfm
  import cpd_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [        31:0]           i_timebase,
    input  int                            i_epoch,
    output logic [FE_LANES-1:0]           o_fe_valid,
    output logic [FE_LANES-1:0][TS_W-1:0] o_fe_ts
);

  // ---------------------------------------------------------------------------
  // Event file state
  // ---------------------------------------------------------------------------
  int                              fd;
  bit                              have_line;
  int                              line_epoch;
  longint                          line_cycle;
  logic   [FE_LANES-1:0]           line_mask;
  logic   [FE_LANES-1:0]           line_bad;
  logic   [FE_LANES-1:0][TS_W-1:0] line_ts;

  longint                          events_sent;
  longint                          cycles_sent;
  longint                          lines_cut;
  int                              errors;

  initial begin
    o_fe_valid  = '0;
    o_fe_ts     = '0;
    fd          = 0;
    have_line   = 1'b0;
    events_sent = 0;
    cycles_sent = 0;
    lines_cut   = 0;
    errors      = 0;
  end

  task automatic open_file(input string path);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FE-BFM ERROR: cannot open event file %s", path);
      errors++;
    end
    fetch();
  endtask

  task automatic fetch();
    int fields;
    int unsigned ts[FE_LANES];
    have_line = 1'b0;
    if (fd == 0) return;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h\n",
          line_epoch,
          line_cycle,
          line_mask,
          line_bad,
          ts[0],
          ts[1],
          ts[2],
          ts[3],
          ts[4],
          ts[5],
          ts[6],
          ts[7]
      );
      if (fields == 12) begin
        for (int lane = 0; lane < FE_LANES; lane++) line_ts[lane] = ts[lane][TS_W-1:0];
        have_line = 1'b1;
        return;
      end
      if (fields > 0) begin
        $display("FE-BFM ERROR: malformed event line (%0d fields)", fields);
        errors++;
        return;
      end
    end
  endtask

  function automatic bit drained();
    return !have_line;
  endfunction

  // ---------------------------------------------------------------------------
  // Player
  // ---------------------------------------------------------------------------
  // Lines for an earlier epoch, or for a cycle already passed, were cut off
  // by an i_rst_n in mid-run. They are skipped and counted, not played late.
  always @(posedge i_clk) begin
    #0.5;
    o_fe_valid = '0;
    if (i_rst_n && i_epoch >= 0) begin
      while (have_line && (line_epoch < i_epoch ||
                           (line_epoch == i_epoch && line_cycle < longint'(i_timebase)))) begin
        lines_cut++;
        fetch();
      end
      if (have_line && line_epoch == i_epoch && line_cycle == longint'(i_timebase)) begin
        for (int lane = 0; lane < FE_LANES; lane++) begin
          if (line_mask[lane] &&
              (line_ts[lane][TS_W-1:TICK_W] != i_timebase[WIN_W-1:0]) != line_bad[lane]) begin
            $display("FE-BFM ERROR: lane %0d window %0h at time base %0h, bad %0b", lane,
                     line_ts[lane][TS_W-1:TICK_W], i_timebase[WIN_W-1:0], line_bad[lane]);
            errors++;
          end
        end
        o_fe_valid = line_mask;
        o_fe_ts    = line_ts;
        events_sent += $countones(line_mask);
        cycles_sent++;
        fetch();
      end
    end
  end

endmodule
