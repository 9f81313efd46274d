// =============================================================================
// cpd_ctl_order_formal.sv : record order harness for queue and output
// =============================================================================

module cpd_ctl_order_formal
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_srst,
    input logic       i_cw_accept,
    input logic       i_event_valid,
    input event_rec_t i_event,
    input logic       i_res_valid,
    input logic       i_res_dbuf,
    input rate_e      i_res_rate,
    input logic       i_axis_tready
);

  localparam int TAG_W = CW_COUNT_W;

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------
  // Codewords take consecutive tags in acceptance order, so the design, which
  // only moves tags, must deliver consecutive tags.
  logic        [TAG_W-1:0] accept_tag_r;
  logic        [TAG_W-1:0] decode_tag_r;
  logic        [      3:0] queued_r;
  dec_result_t             res;
  logic                    res_ready;
  logic        [DBUFS-1:0] hold;

  // Only the record type of an event and the tags matter to the order, so
  // every other field and the decision data are held at zero
  event_rec_t              event_rec;

  always_comb begin
    event_rec          = '0;
    event_rec.rec_type = i_event.rec_type;
  end

  always_comb begin
    res            = '0;
    res.dbuf       = i_res_dbuf;
    res.rate       = i_res_rate;
    res.cw_num     = decode_tag_r;
    res.iterations = ITER_W'(1);
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                           head_valid;
  queue_entry_t                   head;
  logic                           pop;
  logic                           axis_tvalid;
  logic         [AXIS_DATA_W-1:0] axis_tdata;
  logic                           axis_tlast;
  logic                           axis_tuser;

  cpd_ctl_queue u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_srst        (i_srst),
      .i_cw_accept   (i_cw_accept),
      .i_cw_burst_num('0),
      .i_cw_num      (accept_tag_r),
      .i_event_valid (i_event_valid),
      .i_event       (event_rec),
      .o_head_valid  (head_valid),
      .o_head        (head),
      .i_pop         (pop),
      .o_level       (),
      .o_event_lost  (),
      .o_discarded   ()
  );

  cpd_ctl_out u_out (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_srst          (i_srst),
      .i_head_valid    (head_valid),
      .i_head          (head),
      .o_pop           (pop),
      .i_res_valid     (i_res_valid),
      .i_res           (res),
      .o_res_ready     (res_ready),
      .o_rd_en         (),
      .o_rd_buf        (),
      .o_rd_addr       (),
      .i_rd_data       ('0),
      .o_release       (),
      .o_release_idx   (),
      .o_hold          (hold),
      .o_axis_tvalid   (axis_tvalid),
      .i_axis_tready   (i_axis_tready),
      .o_axis_tdata    (axis_tdata),
      .o_axis_tlast    (axis_tlast),
      .o_axis_tuser    (axis_tuser),
      .o_busy          (),
      .o_cnt_decoded   (),
      .o_cnt_crc_passed(),
      .o_cnt_crc_failed(),
      .o_cnt_iterations()
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Decoder model
  // ---------------------------------------------------------------------------
  // Results come in acceptance order, each held until taken. A soft reset
  // discards every codeword accepted before its end.
  logic  res_held_r;
  logic  dbuf_r;
  rate_e rate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_tag_r <= '0;
      decode_tag_r <= '0;
      queued_r     <= '0;
      res_held_r   <= 1'b0;
    end else begin
      accept_tag_r <= accept_tag_r + TAG_W'(i_cw_accept);
      res_held_r   <= i_res_valid && !res_ready && !i_srst;
      if (i_srst) begin
        decode_tag_r <= accept_tag_r + TAG_W'(i_cw_accept);
        queued_r     <= '0;
      end else begin
        decode_tag_r <= decode_tag_r + TAG_W'(res_ready);
        queued_r     <= queued_r + 4'(i_cw_accept) - 4'(res_ready);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    dbuf_r <= i_res_dbuf;
    rate_r <= i_res_rate;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!i_res_valid || (decode_tag_r != accept_tag_r));
    assume (!i_res_valid || !hold[i_res_dbuf]);
    assume (!res_held_r || (i_res_valid && (i_res_dbuf == dbuf_r) && (i_res_rate == rate_r)));
    assume (i_res_rate != RATE_RSV);
    assume (!i_event_valid || (i_event.rec_type inside {REC_DROPPED, REC_TRUNCATED, REC_HDR_ERROR}));
    // Half-buffers, decoder and decision buffers hold at most 8 codewords
    assume (!i_cw_accept || (queued_r < 4'd8));
  end

  // ---------------------------------------------------------------------------
  // Expected output
  // ---------------------------------------------------------------------------
  status_beat_t               status;
  logic                       beat;
  logic                       cw_status;
  logic         [  TAG_W-1:0] expect_tag_r;
  logic         [  TAG_W-1:0] expect_tag;
  logic         [  TAG_W-1:0] resume_tag_r;
  logic                       resume_r;
  logic         [        2:0] started_r;
  logic         [        2:0] started_nxt;
  logic         [        2:0] old_r;
  logic                       in_record_r;
  logic                       in_codeword_r;
  logic         [DB_ADDR_W:0] data_beats_r;
  logic         [DB_ADDR_W:0] data_expect_r;

  assign status      = status_beat_t'(axis_tdata);
  assign beat        = axis_tvalid && i_axis_tready;
  assign cw_status   = beat && axis_tuser && (status.rec_type == REC_CODEWORD);
  assign started_nxt = started_r + 3'(res_ready) - 3'(cw_status);

  // Records started before a soft reset still leave, then the first codeword
  // accepted after it
  assign expect_tag  = (resume_r && (old_r == '0)) ? resume_tag_r : expect_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_tag_r  <= '0;
      resume_tag_r  <= '0;
      resume_r      <= 1'b0;
      started_r     <= '0;
      old_r         <= '0;
      in_record_r   <= 1'b0;
      in_codeword_r <= 1'b0;
      data_beats_r  <= '0;
      data_expect_r <= '0;
    end else begin
      started_r    <= started_nxt;
      expect_tag_r <= expect_tag + TAG_W'(cw_status);
      if (i_srst) begin
        resume_r     <= 1'b1;
        resume_tag_r <= accept_tag_r + TAG_W'(i_cw_accept);
        old_r        <= started_nxt;
      end else begin
        if (resume_r && (old_r == '0)) resume_r <= 1'b0;
        if (cw_status && (old_r != '0)) old_r <= old_r - 1'b1;
      end
      if (beat) begin
        in_record_r <= !axis_tlast;
        if (axis_tuser) begin
          in_codeword_r <= status.rec_type == REC_CODEWORD;
          data_beats_r  <= '0;
          unique case (status.rate)
            RATE_1_3: data_expect_r <= (DB_ADDR_W + 1)'(DATA_BEATS_1_3);
            RATE_1_2: data_expect_r <= (DB_ADDR_W + 1)'(DATA_BEATS_1_2);
            default:  data_expect_r <= (DB_ADDR_W + 1)'(DATA_BEATS_2_3);
          endcase
        end else begin
          data_beats_r <= data_beats_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Codeword records leave in acceptance order with no repeat and no gap,
  // except for the codewords a soft reset discards.
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cw_status || (status.cw_num == expect_tag));

  // A record opens with its status beat, an event record is that beat alone,
  // and a codeword record ends after its rate's data beats.
  a_status_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !beat || (axis_tuser == !in_record_r));
  a_event_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(beat && axis_tuser && (status.rec_type != REC_CODEWORD)) || axis_tlast);
  a_codeword_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(beat && !axis_tuser) || (axis_tlast == (data_beats_r + 1'b1 == data_expect_r)));
  a_no_stray_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(beat && !axis_tuser) || in_codeword_r);

  // ---------------------------------------------------------------------------
  // Helper invariants
  // ---------------------------------------------------------------------------
  // The beats in the read pipeline and the beat FIFO, oldest first, and the
  // codeword entries of the record queue carry consecutive tags, and the
  // beats form whole records with the reads still to be issued. Each is
  // proved with the rest.
  localparam int PATH = OUT_FIFO_DEPTH + DB_RD_LAT;

  out_beat_t [PATH-1:0] path_beat;
  logic      [PATH-1:0] path_valid;
  logic                 path_ok;
  logic                 queue_ok;
  logic      [     2:0] path_codewords;

  always_comb begin
    for (int i = 0; i < OUT_FIFO_DEPTH; i++) begin
      path_beat[i]  = u_out.fifo_r[u_out.fifo_rd_r+OUT_FIFO_PTR_W'(i)];
      path_valid[i] = (i < int'(u_out.fifo_level_r));
    end
    for (int i = 0; i < DB_RD_LAT; i++) begin
      path_beat[OUT_FIFO_DEPTH+i]  = u_out.pipe_beat_r[DB_RD_LAT-1-i];
      path_valid[OUT_FIFO_DEPTH+i] = u_out.pipe_valid_r[DB_RD_LAT-1-i];
    end
  end

  always_comb begin
    logic                       in_record;
    logic                       codeword;
    logic         [  TAG_W-1:0] tag;
    logic         [        2:0] seen;
    status_beat_t               beat_status;
    logic         [DB_ADDR_W:0] count;
    logic         [DB_ADDR_W:0] length;
    logic         [  DBUFS-1:0] ended;
    path_ok   = 1'b1;
    in_record = in_record_r;
    codeword  = in_codeword_r;
    tag       = expect_tag;
    seen      = '0;
    count     = data_beats_r;
    ended     = '0;
    if (u_out.release_r) ended[u_out.release_idx_r] = 1'b1;
    length = data_expect_r;
    for (int i = 0; i < PATH; i++) begin
      beat_status = status_beat_t'(path_beat[i].data);
      if (path_valid[i]) begin
        if (path_beat[i].user == in_record) path_ok = 1'b0;
        if (path_beat[i].user) begin
          codeword = beat_status.rec_type == REC_CODEWORD;
          count    = '0;
          unique case (beat_status.rate)
            RATE_1_3: length = (DB_ADDR_W + 1)'(DATA_BEATS_1_3);
            RATE_1_2: length = (DB_ADDR_W + 1)'(DATA_BEATS_1_2);
            default:  length = (DB_ADDR_W + 1)'(DATA_BEATS_2_3);
          endcase
          if (path_beat[i].last == codeword) path_ok = 1'b0;
          if (path_beat[i].release_buf) path_ok = 1'b0;
          if (codeword) begin
            if (resume_r && (seen == old_r)) tag = resume_tag_r;
            if (beat_status.cw_num != tag) path_ok = 1'b0;
            tag  = tag + 1'b1;
            seen = seen + 1'b1;
          end
        end else begin
          if (!codeword || (count >= length)) path_ok = 1'b0;
          if (!u_out.hold_r[path_beat[i].buf_idx]) path_ok = 1'b0;
          if (path_beat[i].release_buf != path_beat[i].last) path_ok = 1'b0;
          if (ended[path_beat[i].buf_idx]) path_ok = 1'b0;
          if (path_beat[i].last) ended[path_beat[i].buf_idx] = 1'b1;
          if (path_beat[i].last != (count + 1'b1 == length)) path_ok = 1'b0;
          count = count + 1'b1;
        end
        in_record = !path_beat[i].last;
      end
    end
    path_codewords = seen;
    if (u_out.data_active_r != (in_record && codeword)) path_ok = 1'b0;
    if (u_out.data_active_r && ((u_out.rd_final_r + 1'b1 != DB_ADDR_W'(length))
                                || (count + (DB_ADDR_W + 1)'(u_out.rd_final_r - u_out.rd_addr_r) + 1'b1
                                    != length))) begin
      path_ok = 1'b0;
    end
    if (in_record && codeword && (count >= length)) path_ok = 1'b0;
    if (in_record_r && in_codeword_r
        && !(data_expect_r inside {(DB_ADDR_W + 1)'(DATA_BEATS_1_3), (DB_ADDR_W + 1)'(DATA_BEATS_1_2),
                                   (DB_ADDR_W + 1)'(DATA_BEATS_2_3)})) begin
      path_ok = 1'b0;
    end
    if (in_record_r && !in_codeword_r) path_ok = 1'b0;
    if (u_out.data_active_r && (!u_out.hold_r[u_out.rd_buf_r] || ended[u_out.rd_buf_r])) begin
      path_ok = 1'b0;
    end
    if (u_out.release_r && !u_out.hold_r[u_out.release_idx_r]) path_ok = 1'b0;
    if (resume_r && (seen < old_r)) path_ok = 1'b0;
  end

  always_comb begin
    logic [TAG_W-1:0] tag;
    logic [      4:0] codewords;
    queue_ok  = 1'b1;
    tag       = decode_tag_r;
    codewords = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_entry_t entry;
      entry = u_queue.entry_r[u_queue.rd_ptr_r+QUEUE_PTR_W'(i)];
      if (i < int'(u_queue.level_r)) begin
        if (entry.is_cw) begin
          if (entry.rec.cw_num != tag || entry.rec.burst_num != '0) queue_ok = 1'b0;
          tag       = tag + 1'b1;
          codewords = codewords + 1'b1;
        end else if (entry.rec.rec_type == REC_CODEWORD) begin
          queue_ok = 1'b0;
        end
      end
    end
    if (codewords != 5'(u_queue.cw_level_r)) queue_ok = 1'b0;
    if (tag != accept_tag_r) queue_ok = 1'b0;
  end

  a_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) path_ok);
  a_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) queue_ok);
  a_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r == path_codewords);
  a_decode_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    decode_tag_r == (resume_r ? resume_tag_r + TAG_W'(started_r - old_r)
                              : expect_tag_r + TAG_W'(started_r)));
  a_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    (5'(queued_r) == 5'(u_queue.cw_level_r)) && (queued_r <= 4'd8)
    && (int'(u_queue.level_r) - int'(u_queue.cw_level_r) <= EVENT_LIMIT));
  a_levels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(u_out.fifo_level_r) <= OUT_FIFO_DEPTH) && (int'(u_queue.level_r) <= QUEUE_DEPTH)
    && (OUT_FIFO_PTR_W'(u_out.fifo_wr_r - u_out.fifo_rd_r) == u_out.fifo_level_r[OUT_FIFO_PTR_W-1:0])
    && (int'(u_out.fifo_level_r) + int'(u_out.inflight) <= OUT_FIFO_DEPTH));
  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_out.data_active_r || (u_out.rd_addr_r <= u_out.rd_final_r
                             && u_out.rd_final_r inside {DATA_BEATS_1_3 - 1'b1, DATA_BEATS_1_2 - 1'b1,
                                                         DATA_BEATS_2_3 - 1'b1}));

endmodule
