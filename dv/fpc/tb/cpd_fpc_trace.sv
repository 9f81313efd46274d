// =============================================================================
// cpd_fpc_trace.sv : run trace and observed output writer
// =============================================================================

module cpd_fpc_trace
  import cpd_fpc_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input longint                    i_cycle,
    // samples
    input logic                      i_qd_valid,
    input logic   [    SAMPLE_W-1:0] i_qd_a,
    input logic   [    SAMPLE_W-1:0] i_qd_b,
    input logic   [    SAMPLE_W-1:0] i_qd_c,
    input logic   [    SAMPLE_W-1:0] i_qd_d,
    // host writes
    input logic                      i_awvalid,
    input logic                      i_awready,
    input logic   [  FPC_ADDR_W-1:0] i_awaddr,
    input logic                      i_wvalid,
    input logic                      i_wready,
    input logic   [  FPC_DATA_W-1:0] i_wdata,
    input logic   [FPC_DATA_W/8-1:0] i_wstrb,
    // outputs
    input logic                      i_fsm_valid,
    input logic   [     DRIVE_W-1:0] i_fsm_x,
    input logic   [     DRIVE_W-1:0] i_fsm_y,
    input logic                      i_off_valid,
    input logic   [     DRIVE_W-1:0] i_off_x,
    input logic   [     DRIVE_W-1:0] i_off_y,
    input logic                      i_tlm_tvalid,
    input logic                      i_tlm_tready,
    input logic   [  TLM_DATA_W-1:0] i_tlm_tdata,
    input logic                      i_tlm_tlast,
    input logic                      i_irq
);

  // ---------------------------------------------------------------------------
  // Files
  // ---------------------------------------------------------------------------
  int                        trace_fd;
  int                        observed_fd;
  string                     held_lines     [$];
  string                     read_lines     [$];
  bit                        in_reset;
  longint                    reset_start;
  bit                        ready_last;
  bit                        irq_last;
  bit                        closed;

  bit                        aw_taken;
  bit                        w_taken;
  logic   [  FPC_ADDR_W-1:0] aw_addr;
  logic   [  FPC_DATA_W-1:0] w_data;
  logic   [FPC_DATA_W/8-1:0] w_strb;

  longint                    writes_logged;
  longint                    samples_logged;
  longint                    beats_logged;

  initial begin
    trace_fd       = 0;
    observed_fd    = 0;
    in_reset       = 1'b0;
    reset_start    = 0;
    ready_last     = 1'b0;
    irq_last       = 1'b0;
    closed         = 1'b0;
    aw_taken       = 1'b0;
    w_taken        = 1'b0;
    writes_logged  = 0;
    samples_logged = 0;
    beats_logged   = 0;
  end

  function automatic bit open_files(input string trace_path, input string observed_path);
    trace_fd    = $fopen(trace_path, "w");
    observed_fd = $fopen(observed_path, "w");
    return trace_fd != 0 && observed_fd != 0;
  endfunction

  // Trace lines inside a reset are held back, because the R line that
  // precedes them is written only once the reset length is known.
  function automatic void trace_line(input string line);
    if (in_reset) held_lines.push_back(line);
    else if (trace_fd != 0) $fdisplay(trace_fd, "%s", line);
  endfunction

  function automatic void close_reset(input longint last_cycle);
    if (trace_fd != 0) begin
      $fdisplay(trace_fd, "R %0d %0d", reset_start, last_cycle - reset_start + 1);
      foreach (held_lines[i]) $fdisplay(trace_fd, "%s", held_lines[i]);
    end
    held_lines.delete();
    in_reset = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  // Every pin is sampled at the rising edge, so a line carries the cycle in
  // which the block sees the value. Lines of one cycle go out in the order
  // R, T, S, W in the trace and F, O, B, I in the observed file.
  always @(posedge i_clk) begin
    if (!closed) begin

      // reset
      if (!i_rst_n && !in_reset) begin
        in_reset    = 1'b1;
        reset_start = i_cycle;
      end else if (i_rst_n && in_reset) begin
        close_reset(i_cycle - 1);
      end

      // stream ready
      if (i_cycle == 0 || i_tlm_tready != ready_last)
        trace_line($sformatf("T %0d %0d", i_cycle, i_tlm_tready));
      ready_last = i_tlm_tready;

      // samples
      if (i_qd_valid) begin
        trace_line($sformatf("S %0d %0d %0d %0d %0d", i_cycle, i_qd_a, i_qd_b, i_qd_c, i_qd_d));
        samples_logged++;
      end

      // writes, accepted at the later of the two handshakes
      if (!i_rst_n) begin
        aw_taken = 1'b0;
        w_taken  = 1'b0;
      end else begin
        if (i_awvalid && i_awready && !aw_taken) begin
          aw_taken = 1'b1;
          aw_addr  = i_awaddr;
        end
        if (i_wvalid && i_wready && !w_taken) begin
          w_taken = 1'b1;
          w_data  = i_wdata;
          w_strb  = i_wstrb;
        end
        if (aw_taken && w_taken) begin
          trace_line($sformatf("W %0d %03h %08h %01h", i_cycle, aw_addr, w_data, w_strb));
          aw_taken = 1'b0;
          w_taken  = 1'b0;
          writes_logged++;
        end
      end

      // outputs
      if (observed_fd != 0) begin
        if (i_fsm_valid) $fdisplay(observed_fd, "F %0d %04h %04h", i_cycle, i_fsm_x, i_fsm_y);
        if (i_off_valid) $fdisplay(observed_fd, "O %0d %04h %04h", i_cycle, i_off_x, i_off_y);
        if (i_tlm_tvalid && i_tlm_tready) begin
          $fdisplay(observed_fd, "B %0d %016h %0d", i_cycle, i_tlm_tdata, i_tlm_tlast);
          beats_logged++;
        end
        if (i_irq != irq_last) $fdisplay(observed_fd, "I %0d %0d", i_cycle, i_irq);
      end
      irq_last = i_irq;
    end
  end

  // ---------------------------------------------------------------------------
  // End of run
  // ---------------------------------------------------------------------------
  function automatic void log_read(input logic [FPC_ADDR_W-1:0] addr,
                                   input logic [FPC_DATA_W-1:0] data, input logic [1:0] resp);
    read_lines.push_back($sformatf("Q %03h %08h %0d", addr, data, resp));
  endfunction

  // Called after the last edge of the run, whose cycle is last_cycle
  function automatic void close_files(input longint last_cycle);
    if (closed) return;
    if (in_reset) close_reset(last_cycle);
    if (trace_fd != 0) begin
      $fdisplay(trace_fd, "E %0d", last_cycle);
      $fclose(trace_fd);
    end
    if (observed_fd != 0) begin
      foreach (read_lines[i]) $fdisplay(observed_fd, "%s", read_lines[i]);
      $fclose(observed_fd);
    end
    closed = 1'b1;
  endfunction

endmodule
