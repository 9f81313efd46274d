// =============================================================================
// cpd_seq.sv : decode sequencer
// =============================================================================

module cpd_seq
  import cpd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_srst_nxt,
    input  logic                       i_desc_valid,
    input  cw_desc_t                   i_desc,
    output logic                       o_desc_ready,
    output logic                       o_hb_free,
    input  logic                       i_es_en,
    input  logic          [ITER_W-1:0] i_iter_max,
    output logic                       o_res_valid,
    output dec_result_t                o_res,
    input  logic                       i_res_ready,
    output logic                       o_dec_busy,
    output logic                       o_inner_start,
    output m_code_e                    o_inner_m_code,
    output logic                       o_inner_first_iter,
    output metric_table_t              o_inner_metric,
    input  logic                       i_inner_done,
    output logic                       o_outer_start,
    output rate_e                      o_outer_rate,
    output logic                       o_outer_first_iter,
    output logic                       o_outer_dbuf,
    input  logic                       i_outer_done,
    output logic                       o_sel_outer,
    input  logic          [ DBUFS-1:0] i_dbuf_free,
    output logic                       o_dbuf_take,
    output logic                       o_dbuf_take_idx,
    output logic                       o_crc_start,
    output logic                       o_crc_buf,
    output rate_e                      o_crc_rate,
    input  logic                       i_crc_done,
    input  logic                       i_crc_ok
);

  typedef enum logic [3:0] {
    ST_IDLE        = 4'd0,
    ST_INNER_START = 4'd1,
    ST_INNER       = 4'd2,
    ST_OUTER_START = 4'd3,
    ST_OUTER       = 4'd4,
    ST_CRC_START   = 4'd5,
    ST_RESULT      = 4'd6
  } state_e;

  localparam int RES_DEPTH = DBUFS;
  localparam int RES_PTR_W = $clog2(RES_DEPTH);

  // ---------------------------------------------------------------------------
  // Soft reset copy
  // ---------------------------------------------------------------------------
  logic srst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srst_r <= 1'b0;
    end else begin
      srst_r <= i_srst_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Result queue
  // ---------------------------------------------------------------------------
  dec_result_t                 res_mem_r    [RES_DEPTH];
  logic        [RES_PTR_W-1:0] res_wr_ptr_r;
  logic        [RES_PTR_W-1:0] res_rd_ptr_r;
  logic        [  RES_PTR_W:0] res_count_r;
  logic                        res_push;
  logic                        res_pop;
  dec_result_t                 res_new;
  logic                        fin_pend_r;

  assign res_pop     = o_res_valid && i_res_ready;
  assign o_res_valid = (res_count_r != '0);
  assign o_res       = res_mem_r[res_rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      res_wr_ptr_r <= '0;
      res_rd_ptr_r <= '0;
      res_count_r  <= '0;
    end else begin
      if (res_push) begin
        res_wr_ptr_r <= res_wr_ptr_r + RES_PTR_W'(1);
      end
      if (res_pop) begin
        res_rd_ptr_r <= res_rd_ptr_r + RES_PTR_W'(1);
      end
      res_count_r <= res_count_r + (RES_PTR_W + 1)'(res_push) - (RES_PTR_W + 1)'(res_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_push) begin
      res_mem_r[res_wr_ptr_r] <= res_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Decode state
  // ---------------------------------------------------------------------------
  state_e                state_r;
  cw_desc_t              desc_r;
  logic                  dbuf_r;
  logic     [ITER_W-1:0] iter_r;
  logic     [ITER_W-1:0] iter_max_r;
  logic                  es_r;
  logic                  crc_wait_r;
  logic                  inner_seen_r;
  logic                  crc_seen_r;
  logic                  crc_ok_r;
  logic                  early_r;
  logic                  take;
  logic                  take_idx;
  logic     [ITER_W-1:0] iter_limit;
  logic                  last_iter;
  logic                  inner_end;
  logic                  stop_early;

  // Iteration limits outside 1 to 8 are clamped
  always_comb begin
    if (i_iter_max == '0) begin
      iter_limit = ITER_W'(1);
    end else if (i_iter_max > ITER_W'(MAX_ITER)) begin
      iter_limit = ITER_W'(MAX_ITER);
    end else begin
      iter_limit = i_iter_max;
    end
  end

  assign take_idx = !i_dbuf_free[0];
  assign take       = (state_r == ST_IDLE) && i_desc_valid && (|i_dbuf_free)
                    && ((res_count_r + (RES_PTR_W + 1)'(fin_pend_r)) < (RES_PTR_W + 1)'(RES_DEPTH));
  assign last_iter = (iter_r == iter_max_r);
  assign inner_end  = (state_r == ST_INNER) && (inner_seen_r || i_inner_done)
                    && (!crc_wait_r || crc_seen_r || i_crc_done) && !fin_pend_r;
  assign stop_early = crc_wait_r && (crc_seen_r ? crc_ok_r : i_crc_ok);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      state_r      <= ST_IDLE;
      dbuf_r       <= 1'b0;
      iter_r       <= ITER_W'(1);
      iter_max_r   <= ITER_W'(MAX_ITER);
      es_r         <= 1'b0;
      crc_wait_r   <= 1'b0;
      inner_seen_r <= 1'b0;
      crc_seen_r   <= 1'b0;
      crc_ok_r     <= 1'b0;
      early_r      <= 1'b0;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (take) begin
            state_r    <= ST_INNER_START;
            dbuf_r     <= take_idx;
            iter_r     <= ITER_W'(1);
            iter_max_r <= iter_limit;
            es_r       <= i_es_en;
            early_r    <= 1'b0;
          end
        end

        ST_INNER_START: begin
          state_r      <= ST_INNER;
          crc_wait_r   <= es_r && (iter_r != ITER_W'(1));
          inner_seen_r <= 1'b0;
          crc_seen_r   <= 1'b0;
        end

        ST_INNER: begin
          if (i_inner_done) begin
            inner_seen_r <= 1'b1;
          end
          if (i_crc_done && !fin_pend_r) begin
            crc_seen_r <= 1'b1;
            crc_ok_r   <= i_crc_ok;
          end
          if (inner_end) begin
            if (stop_early) begin
              state_r  <= ST_RESULT;
              iter_r   <= iter_r - ITER_W'(1);
              crc_ok_r <= 1'b1;
              early_r  <= 1'b1;
            end else begin
              state_r <= ST_OUTER_START;
            end
          end
        end

        ST_OUTER_START: begin
          state_r <= ST_OUTER;
        end

        ST_OUTER: begin
          if (i_outer_done) begin
            if (last_iter) begin
              state_r <= ST_CRC_START;
            end else begin
              state_r <= ST_INNER_START;
              iter_r  <= iter_r + ITER_W'(1);
            end
          end
        end

        // The final pass runs alongside the next codeword's first inner
        // phase and pushes the result when it ends. That inner phase ends
        // only after the pass, so no other pass can start meanwhile.
        ST_CRC_START: begin
          state_r <= ST_IDLE;
        end

        ST_RESULT: begin
          state_r <= ST_IDLE;
        end

        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      desc_r <= i_desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase commands
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      o_sel_outer <= 1'b0;
    end else if (state_r == ST_OUTER_START) begin
      o_sel_outer <= 1'b1;
    end else if ((state_r == ST_OUTER) && i_outer_done) begin
      o_sel_outer <= 1'b0;
    end
  end

  assign o_desc_ready = take;
  assign o_dbuf_take = take;
  assign o_dbuf_take_idx = take_idx;
  assign o_dec_busy = (state_r != ST_IDLE);

  assign o_inner_start = (state_r == ST_INNER_START);
  assign o_inner_m_code = desc_r.m_code;
  assign o_inner_first_iter = (iter_r == ITER_W'(1));
  assign o_inner_metric = desc_r.metric;

  assign o_outer_start = (state_r == ST_OUTER_START);
  assign o_outer_rate = desc_r.rate;
  assign o_outer_first_iter = (iter_r == ITER_W'(1));
  assign o_outer_dbuf = dbuf_r;

  assign o_crc_start        = (state_r == ST_CRC_START)
                            || ((state_r == ST_INNER_START) && es_r && (iter_r != ITER_W'(1)));
  assign o_crc_buf = dbuf_r;
  assign o_crc_rate = desc_r.rate;

  // Count buffers are free once no further inner phase can follow
  assign o_hb_free = inner_end && (stop_early || last_iter);

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  dec_result_t res_now;
  dec_result_t fin_res_r;
  logic        fin_push;

  always_comb begin
    res_now            = '0;
    res_now.dbuf       = dbuf_r;
    res_now.crc_ok     = crc_ok_r;
    res_now.early_stop = early_r;
    res_now.iterations = iter_r;
    res_now.m_code     = desc_r.m_code;
    res_now.rate       = desc_r.rate;
    res_now.burst_num  = desc_r.burst_num;
    res_now.cw_num     = desc_r.cw_num;
    res_now.ns         = desc_r.ns;
    res_now.nb         = desc_r.nb;
  end

  // Final pass in flight
  assign fin_push = fin_pend_r && i_crc_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      fin_pend_r <= 1'b0;
    end else if (state_r == ST_CRC_START) begin
      fin_pend_r <= 1'b1;
    end else if (fin_push) begin
      fin_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_CRC_START) begin
      fin_res_r <= res_now;
    end
  end

  assign res_push = (state_r == ST_RESULT) || fin_push;

  always_comb begin
    res_new = res_now;
    if (fin_push) begin
      res_new        = fin_res_r;
      res_new.crc_ok = i_crc_ok;
    end
  end

`ifndef SYNTHESIS
  logic unused_desc;
  assign unused_desc = ^{desc_r.hb, desc_r.two_half};

  a_res_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    res_push |-> (res_count_r != (RES_PTR_W + 1)'(RES_DEPTH)) || res_pop);
  a_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r) o_desc_ready |-> i_desc_valid);
  a_inner_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    i_inner_done |-> (state_r == ST_INNER));
  a_outer_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    i_outer_done |-> (state_r == ST_OUTER));
  a_iter_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    (state_r != ST_IDLE) |-> (iter_r != '0) && (iter_r <= ITER_W'(MAX_ITER)));
  a_final_pass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    (o_crc_start && (state_r != ST_CRC_START)) |-> !fin_pend_r);
  a_final_push_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    fin_push |-> (state_r != ST_RESULT));
  a_hb_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r) o_hb_free |=> !o_hb_free);
`endif

endmodule
