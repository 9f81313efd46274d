// =============================================================================
// cpd_dbuf_own_formal.sv : decision buffer ownership proof harness
// =============================================================================

module cpd_dbuf_own_formal
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
#(
    localparam int DEC_WORD_W      = 2 * WIN_LEN,
    localparam int DEC_SEG_WORDS   = (DEC_BITS_MAX / ENGINES + DEC_WORD_W - 1) / DEC_WORD_W,
    localparam int DEC_WORD_ADDR_W = $clog2(DEC_SEG_WORDS),
    localparam int GAP_W           = 6
) (
    input logic                               i_clk,
    input logic                               i_srst_nxt,
    input logic                               i_desc_valid,
    input cw_desc_t                           i_desc,
    input logic                               i_es_en,
    input logic         [         ITER_W-1:0] i_iter_max,
    input logic                               i_inner_done,
    input logic                               i_outer_done,
    input logic                               i_dec_wr_en,
    input logic         [DEC_WORD_ADDR_W-1:0] i_dec_wr_word,
    input logic                               i_head_valid,
    input queue_entry_t                       i_head,
    input logic                               i_axis_tready,
    input logic                               i_crc_ok
);

  // Soft reset as the units see it, their copy of the free next state
  logic srst;

  assign srst = u_seq.srst_r;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  // The CRC result reaching the sequencer is a free input. With free RAM data
  // it is free anyway, and this keeps the CRC data path out of the proof.
  logic                                            res_valid;
  dec_result_t                                     res;
  logic                                            res_ready;
  logic                                            inner_start;
  logic                                            outer_start;
  rate_e                                           outer_rate;
  logic                                            outer_dbuf;
  logic          [      DBUFS-1:0]                 dbuf_free;
  logic                                            dbuf_take;
  logic                                            dbuf_take_idx;
  logic                                            crc_start;
  logic                                            crc_buf;
  rate_e                                           crc_rate;
  logic                                            crc_busy;
  logic                                            crc_done;
  logic                                            out_rd_en;
  logic                                            out_rd_buf;
  logic          [  DB_ADDR_W-1:0]                 out_rd_addr;
  logic          [AXIS_DATA_W-1:0]                 out_rd_data;
  logic                                            release_en;
  logic                                            release_idx;
  logic          [      DBUFS-1:0]                 hold;
  logic          [    ENGINES-1:0][DEC_WORD_W-1:0] dec_wr_data;

  // Outputs that only feed data paths
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            hb_free;
  logic                                            dec_busy;
  m_code_e                                         inner_m_code;
  logic                                            inner_first;
  metric_table_t                                   inner_metric;
  logic                                            outer_first;
  logic                                            sel_outer;
  logic                                            pop;
  logic                                            tvalid;
  logic          [AXIS_DATA_W-1:0]                 tdata;
  logic                                            tlast;
  logic                                            tuser;
  logic                                            out_busy;
  logic                                            cnt_decoded;
  logic                                            cnt_passed;
  logic                                            cnt_failed;
  logic          [     ITER_W-1:0]                 cnt_iterations;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dec_wr_data = '0;

  cpd_seq u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_srst_nxt        (i_srst_nxt),
      .i_desc_valid      (i_desc_valid),
      .i_desc            (i_desc),
      .o_desc_ready      (),
      .o_hb_free         (hb_free),
      .i_es_en           (i_es_en),
      .i_iter_max        (i_iter_max),
      .o_res_valid       (res_valid),
      .o_res             (res),
      .i_res_ready       (res_ready),
      .o_dec_busy        (dec_busy),
      .o_inner_start     (inner_start),
      .o_inner_m_code    (inner_m_code),
      .o_inner_first_iter(inner_first),
      .o_inner_metric    (inner_metric),
      .i_inner_done      (i_inner_done),
      .o_outer_start     (outer_start),
      .o_outer_rate      (outer_rate),
      .o_outer_first_iter(outer_first),
      .o_outer_dbuf      (outer_dbuf),
      .i_outer_done      (i_outer_done),
      .o_sel_outer       (sel_outer),
      .i_dbuf_free       (dbuf_free),
      .o_dbuf_take       (dbuf_take),
      .o_dbuf_take_idx   (dbuf_take_idx),
      .o_crc_start       (crc_start),
      .o_crc_buf         (crc_buf),
      .o_crc_rate        (crc_rate),
      .i_crc_done        (crc_done),
      .i_crc_ok          (i_crc_ok)
  );

  cpd_dbuf u_dbuf (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_srst_nxt        (i_srst_nxt),
      .i_dec_wr_en       (i_dec_wr_en),
      .i_dec_wr_buf      (outer_dbuf),
      .i_dec_rate        (outer_rate),
      .i_dec_wr_word     (i_dec_wr_word),
      .i_dec_wr_data     (dec_wr_data),
      .i_take            (dbuf_take),
      .i_take_idx        (dbuf_take_idx),
      .o_free            (dbuf_free),
      .i_dbuf_release    (release_en),
      .i_dbuf_release_idx(release_idx),
      .i_dbuf_hold       (hold),
      .i_crc_start       (crc_start),
      .i_crc_buf         (crc_buf),
      .i_crc_rate        (crc_rate),
      .o_crc_busy        (crc_busy),
      .o_crc_done        (crc_done),
      .o_crc_ok          (),
      .i_out_rd_en       (out_rd_en),
      .i_out_rd_buf      (out_rd_buf),
      .i_out_rd_addr     (out_rd_addr),
      .o_out_rd_data     (out_rd_data)
  );

  cpd_ctl_out u_out (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_srst          (srst),
      .i_head_valid    (i_head_valid),
      .i_head          (i_head),
      .o_pop           (pop),
      .i_res_valid     (res_valid),
      .i_res           (res),
      .o_res_ready     (res_ready),
      .o_rd_en         (out_rd_en),
      .o_rd_buf        (out_rd_buf),
      .o_rd_addr       (out_rd_addr),
      .i_rd_data       (out_rd_data),
      .o_release       (release_en),
      .o_release_idx   (release_idx),
      .o_hold          (hold),
      .o_axis_tvalid   (tvalid),
      .i_axis_tready   (i_axis_tready),
      .o_axis_tdata    (tdata),
      .o_axis_tlast    (tlast),
      .o_axis_tuser    (tuser),
      .o_busy          (out_busy),
      .o_cnt_decoded   (cnt_decoded),
      .o_cnt_crc_passed(cnt_passed),
      .o_cnt_crc_failed(cnt_failed),
      .o_cnt_iterations(cnt_iterations)
  );

  // ---------------------------------------------------------------------------
  // Phase stand-ins
  // ---------------------------------------------------------------------------
  // A phase ends at any time after its start, and the outer phase writes
  // engine words at any time while it runs, at least 32 cycles apart as the
  // window schedule spaces them. Both phases stop on a soft reset.
  logic             inner_run_r;
  logic             outer_run_r;
  logic [GAP_W-1:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || srst) begin
      inner_run_r <= 1'b0;
      outer_run_r <= 1'b0;
      gap_r       <= '1;
    end else begin
      if (inner_start) begin
        inner_run_r <= 1'b1;
      end else if (i_inner_done) begin
        inner_run_r <= 1'b0;
      end
      if (outer_start) begin
        outer_run_r <= 1'b1;
      end else if (i_outer_done) begin
        outer_run_r <= 1'b0;
      end
      if (i_dec_wr_en) begin
        gap_r <= '0;
      end else if (gap_r != '1) begin
        gap_r <= gap_r + GAP_W'(1);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!i_inner_done || inner_run_r);
      assume (!i_outer_done || outer_run_r);
      assume (!i_dec_wr_en || (outer_run_r && (gap_r >= GAP_W'(2 * ENGINES - 1))));
      assume (int'(i_dec_wr_word) < DEC_SEG_WORDS);
      assume (i_desc.rate != RATE_RSV);
    end
  end

  // ---------------------------------------------------------------------------
  // Supporting invariants
  // ---------------------------------------------------------------------------
  // Proved along with the ownership assertion in cpd_dbuf, which they make
  // inductive sooner. State codes are those of cpd_seq.
  localparam logic [3:0] SEQ_IDLE = 4'd0;
  localparam logic [3:0] SEQ_INNER_START = 4'd1;
  localparam logic [3:0] SEQ_INNER = 4'd2;
  localparam logic [3:0] SEQ_OUTER = 4'd4;
  localparam logic [3:0] SEQ_RESULT = 4'd6;

  logic [      3:0] seq_state;
  logic             seq_busy;
  logic             seq_buf;
  logic             fin_pend;
  logic             fin_buf;
  logic [DBUFS-1:0] owned;
  logic [DBUFS-1:0] drain_busy;
  logic             crc_active;
  logic             crc_buf_q;

  assign seq_state  = 4'(u_seq.state_r);
  assign seq_busy   = seq_state != SEQ_IDLE;
  assign seq_buf    = u_seq.dbuf_r;
  assign fin_pend   = u_seq.fin_pend_r;
  assign fin_buf    = u_seq.fin_res_r.dbuf;
  assign owned      = u_dbuf.owned_r;
  assign drain_busy = u_dbuf.drain_busy;
  assign crc_active = crc_busy || u_dbuf.pass_wait_r || u_dbuf.rd_run_r;
  assign crc_buf_q  = u_dbuf.crc_buf_r;

  // Buffers with a read or a release still to come in the output stage, and
  // how many records each has there
  logic [         DBUFS-1:0] out_pending;
  int                        out_tokens  [         DBUFS];
  logic [OUT_FIFO_PTR_W-1:0] fifo_age    [OUT_FIFO_DEPTH];

  always_comb begin
    for (int i = 0; i < OUT_FIFO_DEPTH; i++) begin
      fifo_age[i] = OUT_FIFO_PTR_W'(i) - u_out.fifo_rd_r;
    end
    for (int b = 0; b < DBUFS; b++) begin
      out_tokens[b] = 0;
      if (u_out.data_active_r && (u_out.rd_buf_r == 1'(b))) begin
        out_tokens[b]++;
      end
      for (int s = 0; s < DB_RD_LAT; s++) begin
        if (u_out.pipe_valid_r[s] && u_out.pipe_beat_r[s].release_buf
            && (u_out.pipe_beat_r[s].buf_idx == 1'(b))) begin
          out_tokens[b]++;
        end
      end
      for (int i = 0; i < OUT_FIFO_DEPTH; i++) begin
        if ((OUT_LEVEL_W'(fifo_age[i]) < u_out.fifo_level_r)
            && u_out.fifo_r[i].release_buf && (u_out.fifo_r[i].buf_idx == 1'(b))) begin
          out_tokens[b]++;
        end
      end
      if (u_out.release_r && (u_out.release_idx_r == 1'(b))) begin
        out_tokens[b]++;
      end
      out_pending[b] = out_tokens[b] != 0;
    end
  end

  // Results queued in the sequencer
  logic [DBUFS-1:0] queue_valid;
  logic [DBUFS-1:0] queue_buf;
  logic [DBUFS-1:0] queue_clear;

  always_comb begin
    for (int i = 0; i < DBUFS; i++) begin
      queue_valid[i] = (u_seq.res_count_r == 2'd2)
                    || ((u_seq.res_count_r == 2'd1) && (u_seq.res_rd_ptr_r == 1'(i)));
      queue_buf[i] = u_seq.res_mem_r[i].dbuf;
      queue_clear[i] = owned[queue_buf[i]] && !hold[queue_buf[i]] && !out_pending[queue_buf[i]]
                    && !(seq_busy && (queue_buf[i] == seq_buf))
                    && !(fin_pend && (queue_buf[i] == fin_buf)) && !drain_busy[queue_buf[i]]
                    && !(crc_active && (queue_buf[i] == crc_buf_q));
    end
  end

  // Every invariant in one assertion, so the proof can use all of them as
  // the induction hypothesis of each
  logic pass_started;
  logic inv_ok;

  assign pass_started = (crc_busy && !u_dbuf.pass_wait_r) || crc_done;

  localparam int INVS = 32;

  logic [INVS-1:0] inv;

  always_comb begin
    inv[0] = ((out_pending & ~hold) == '0);
    inv[1] = ((queue_valid & ~queue_clear) == '0);
    inv[2] = ((queue_valid != 2'b11) || (queue_buf[0] != queue_buf[1]));
    inv[3] = ((hold & ~owned) == '0);
    inv[4] = ((drain_busy & (~owned | hold)) == '0);
    inv[5] = (!u_out.data_active_r || hold[u_out.rd_buf_r]);
    inv[6] = (!seq_busy || (owned[seq_buf] && !hold[seq_buf]));
    inv[7] = (!outer_run_r || (seq_state == SEQ_OUTER));
    inv[8] = (!crc_active || (owned[crc_buf_q] && !hold[crc_buf_q]));
    inv[9] = (!crc_active || fin_pend || ((seq_state == SEQ_INNER) && u_seq.crc_wait_r && !u_seq.crc_seen_r && (crc_buf_q == seq_buf)));
    inv[10] = (!fin_pend || (seq_state == SEQ_IDLE) || (seq_state == SEQ_INNER_START) || (seq_state == SEQ_INNER));
    inv[11] = (!fin_pend || ((crc_busy || crc_done) && (crc_buf_q == fin_buf)));
    inv[12] = (!fin_pend || !seq_busy || (seq_buf != fin_buf));
    inv[13] = (!drain_busy[seq_buf] || seq_busy || (fin_pend && (fin_buf == seq_buf)));
    inv[14] = (!drain_busy[!seq_buf] || (fin_pend && (fin_buf == !seq_buf)));
    inv[15] = (!pass_started || !drain_busy[crc_buf_q]);
    inv[16] = (!(seq_state == SEQ_INNER && u_seq.crc_seen_r) || !drain_busy[seq_buf]);
    inv[17] = (!(seq_state == SEQ_RESULT) || !drain_busy[seq_buf]);
    inv[18] = (u_out.fifo_wr_r == (u_out.fifo_rd_r + OUT_FIFO_PTR_W'(u_out.fifo_level_r)));
    inv[19] = ((int'(u_out.fifo_level_r) + int'(u_out.inflight)) <= OUT_FIFO_DEPTH);
    inv[20] = (u_seq.res_wr_ptr_r == (u_seq.res_rd_ptr_r + 1'(u_seq.res_count_r)));
    inv[21] = (u_seq.res_count_r <= 2'd2);
    inv[22] = (!u_dbuf.pass_wait_r || (crc_busy && !u_dbuf.rd_run_r && !u_dbuf.ld_valid_r && !u_dbuf.wd_valid_r));
    inv[23] = (!u_dbuf.rd_run_r || crc_busy);
    inv[24] = (!u_dbuf.ld_valid_r || crc_busy);
    inv[25] = (!u_dbuf.wd_valid_r || crc_busy);
    inv[26] = (!u_dbuf.ld_last_r || (u_dbuf.ld_valid_r && !u_dbuf.rd_run_r));
    inv[27] = (!u_dbuf.wd_last_r || (u_dbuf.wd_valid_r && !u_dbuf.rd_run_r && !u_dbuf.ld_valid_r));
    inv[28] = (!crc_done || !crc_busy);
    inv[29] = (!u_dbuf.drain_run_r || (gap_r + GAP_W'(1) == GAP_W'(u_dbuf.drain_cnt_r)));
    inv[31] = (out_tokens[0] <= 1) && (out_tokens[1] <= 1);
    inv[30] = ((u_dbuf.dec_writes & (u_dbuf.crc_rd | u_dbuf.out_rd)) == '0);
  end

  assign inv_ok = &inv;

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      a_invariants : assert (inv_ok);
    end
  end

  // Both units hold the same soft reset copy
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      a_srst_copies : assert (u_dbuf.srst_r == srst);
    end
  end

endmodule
