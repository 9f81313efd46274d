// =============================================================================
// cpd_ctl_dec_stub.sv : stand-in decoder and decision buffers
// =============================================================================

module cpd_ctl_dec_stub
  import cpd_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_srst_nxt,
    // Results
    output logic                          o_res_valid,
    output dec_result_t                   o_res,
    input  logic                          i_res_ready,
    output logic                          o_dec_busy,
    // Output read port
    input  logic                          i_rd_en,
    input  logic                          i_rd_buf,
    input  logic        [  DB_ADDR_W-1:0] i_rd_addr,
    output logic        [AXIS_DATA_W-1:0] o_rd_data,
    input  logic                          i_release,
    input  logic                          i_release_idx,
    input  logic        [      DBUFS-1:0] i_hold
);

  typedef struct {
    dec_result_t res;
    int          delay;
  } job_t;

  job_t        jobs            [    $];

  // Decode time range in cycles
  int          min_delay = 5;
  int          max_delay = 200;
  int          errors = 0;

  // Buffer ownership: 0 free, 1 decoding or holding a result
  bit          buf_busy        [DBUFS];
  dec_result_t buf_res         [DBUFS];
  bit          decoding;
  int          countdown;
  int          cur_buf;

  // Data of beat a of a codeword, a pattern the testbench can recompute
  function automatic logic [63:0] beat_data(input logic [15:0] burst, input logic [6:0] cw,
                                            input int addr);
    logic [63:0] x;
    x = {burst, 9'(cw), 7'(addr), 32'h9E37_79B9} ^ (64'(addr) * 64'h0000_0001_0000_01B3);
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    return x;
  endfunction

  task automatic push(input dec_result_t res);
    job_t job;
    job.res   = res;
    job.delay = $urandom_range(max_delay, min_delay);
    jobs.push_back(job);
  endtask

  initial begin
    o_res_valid = 1'b0;
    o_res       = '0;
    decoding    = 1'b0;
    countdown   = 0;
    cur_buf     = 0;
    for (int b = 0; b < DBUFS; b++) buf_busy[b] = 1'b0;
  end

  assign o_dec_busy = decoding;

  // Soft reset copy, as in the decoder units
  logic srst_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) srst_r <= 1'b0;
    else srst_r <= i_srst_nxt;
  end

  // ---------------------------------------------------------------------------
  // Decode and deliver in order
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      jobs.delete();
      decoding    <= 1'b0;
      o_res_valid <= 1'b0;
      for (int b = 0; b < DBUFS; b++) begin
        if (!i_rst_n || !i_hold[b]) buf_busy[b] = 1'b0;
      end
    end else begin
      if (i_release) begin
        if (!buf_busy[i_release_idx] || !i_hold[i_release_idx]) begin
          $display("ERROR: release of buffer %0d that is not held", i_release_idx);
          errors++;
        end
        buf_busy[i_release_idx] = 1'b0;
      end
      if (o_res_valid && i_res_ready) begin
        o_res_valid <= 1'b0;
      end
      if (!decoding && jobs.size() > 0) begin
        for (int b = 0; b < DBUFS; b++) begin
          if (!decoding && !buf_busy[b]) begin
            job_t job;
            job = jobs.pop_front();
            buf_busy[b] = 1'b1;
            job.res.dbuf = 1'(b);
            buf_res[b] = job.res;
            cur_buf = b;
            countdown = job.delay;
            decoding <= 1'b1;
            break;
          end
        end
      end else if (decoding && !(o_res_valid && !i_res_ready)) begin
        if (countdown > 0) begin
          countdown--;
        end else if (!o_res_valid || i_res_ready) begin
          o_res_valid <= 1'b1;
          o_res       <= buf_res[cur_buf];
          decoding    <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port, two cycles of latency
  // ---------------------------------------------------------------------------
  logic [AXIS_DATA_W-1:0] rd_stage_r;

  always @(posedge i_clk) begin
    if (i_rst_n && i_rd_en) begin
      if (!buf_busy[i_rd_buf] || !i_hold[i_rd_buf]) begin
        $display("ERROR: read of buffer %0d that is not held", i_rd_buf);
        errors++;
      end
      rd_stage_r <= beat_data(
          buf_res[i_rd_buf].burst_num, buf_res[i_rd_buf].cw_num, int'(i_rd_addr)
      );
    end else begin
      rd_stage_r <= 'x;
    end
    o_rd_data <= rd_stage_r;
  end

endmodule
