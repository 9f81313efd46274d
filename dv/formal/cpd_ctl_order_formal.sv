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
  localparam int COUNT_W = DB_ADDR_W + 1;

  // ---------------------------------------------------------------------------
  // Codeword stream
  // ---------------------------------------------------------------------------
  // Codewords take consecutive tags in acceptance order. The design only
  // moves tags, so the records must carry them out in the same order.
  logic        [TAG_W-1:0] accept_tag_r;
  logic        [TAG_W-1:0] decode_tag_r;
  logic        [TAG_W-1:0] queued;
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

  assign queued = accept_tag_r - decode_tag_r;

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
  // discards every codeword accepted before its end and not yet started.
  logic  res_held_r;
  logic  dbuf_r;
  rate_e rate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_tag_r <= '0;
      decode_tag_r <= '0;
      res_held_r   <= 1'b0;
    end else begin
      accept_tag_r <= accept_tag_r + TAG_W'(i_cw_accept);
      res_held_r   <= i_res_valid && !res_ready && !i_srst;
      if (i_srst) begin
        decode_tag_r <= accept_tag_r + TAG_W'(i_cw_accept);
      end else begin
        decode_tag_r <= decode_tag_r + TAG_W'(res_ready);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    dbuf_r <= i_res_dbuf;
    rate_r <= i_res_rate;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!i_res_valid || (queued != '0));
    assume (!i_res_valid || !hold[i_res_dbuf]);
    assume (!res_held_r || (i_res_valid && (i_res_dbuf == dbuf_r) && (i_res_rate == rate_r)));
    assume (i_res_rate != RATE_RSV);
    assume (!i_event_valid || (i_event.rec_type inside {REC_DROPPED, REC_TRUNCATED, REC_HDR_ERROR}));
    // Half-buffers, decoder and decision buffers hold at most 8 codewords
    assume (!i_cw_accept || (queued < TAG_W'(8)));
  end

  // ---------------------------------------------------------------------------
  // Expected output
  // ---------------------------------------------------------------------------
  // A codeword record starts when its result is taken and carries the tag of
  // that result. A codeword record is longer than the four beats the path
  // holds, so the status beat of one codeword leaves before the next can
  // start, and only the last tag started is kept.
  status_beat_t               status;
  logic                       beat;
  logic                       cw_status;
  logic                       pending_r;
  logic         [  TAG_W-1:0] started_tag_r;
  logic                       in_record_r;
  logic                       in_codeword_r;
  logic         [COUNT_W-1:0] data_beats_r;
  logic         [COUNT_W-1:0] data_expect_r;

  assign status    = status_beat_t'(axis_tdata);
  assign beat      = axis_tvalid && i_axis_tready;
  assign cw_status = beat && axis_tuser && (status.rec_type == REC_CODEWORD);

  function automatic logic [COUNT_W-1:0] data_beats(input rate_e rate);
    unique case (rate)
      RATE_1_3: return COUNT_W'(DATA_BEATS_1_3);
      RATE_1_2: return COUNT_W'(DATA_BEATS_1_2);
      default:  return COUNT_W'(DATA_BEATS_2_3);
    endcase
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= 1'b0;
      started_tag_r <= '0;
      in_record_r   <= 1'b0;
      in_codeword_r <= 1'b0;
      data_beats_r  <= '0;
      data_expect_r <= '0;
    end else begin
      if (res_ready) begin
        pending_r     <= 1'b1;
        started_tag_r <= decode_tag_r;
      end else if (cw_status) begin
        pending_r <= 1'b0;
      end
      if (beat) begin
        in_record_r <= !axis_tlast;
        if (axis_tuser) begin
          in_codeword_r <= status.rec_type == REC_CODEWORD;
          data_beats_r  <= '0;
          data_expect_r <= data_beats(status.rate);
        end else begin
          data_beats_r <= data_beats_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Together with the decoder model and a_result_matches of cpd_ctl_out, which
  // ties the queue head to the result taken, a_order and a_one_pending give
  // exactly one record per started codeword, in acceptance order, with the
  // codewords that a soft reset discards left out.
  always_comb begin
    if (!init_r) begin
      a_order : assert (!cw_status || (pending_r && (status.cw_num == started_tag_r)));
      a_one_pending : assert (!(res_ready && pending_r));
    end
  end

  // A record opens with its status beat, an event record is that beat alone,
  // and a codeword record ends after its rate's data beats.
  always_comb begin
    if (!init_r) begin
      a_status_first : assert (!beat || (axis_tuser == !in_record_r));
      a_event_single : assert (!(beat && axis_tuser && (status.rec_type != REC_CODEWORD)) || axis_tlast);
      a_codeword_length :
      assert (!(beat && !axis_tuser) || (axis_tlast == (data_beats_r + 1'b1 == data_expect_r)));
      a_no_stray_data : assert (!(beat && !axis_tuser) || in_codeword_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Queue invariants
  // ---------------------------------------------------------------------------
  // Each entry is given the tag of the first codeword at or after it, written
  // alongside the entry, so that every invariant below relates one entry to
  // its neighbour. Chained from the head, they give the queued codewords
  // consecutive tags from decode_tag_r to accept_tag_r.
  logic [QUEUE_DEPTH-1:0][TAG_W-1:0] next_tag_r;

  always_ff @(posedge i_clk) begin
    if (u_queue.push_cw) begin
      next_tag_r[u_queue.wr_ptr_r] <= accept_tag_r;
    end
    if (u_queue.push_event) begin
      next_tag_r[u_queue.event_slot] <= accept_tag_r + TAG_W'(u_queue.push_cw);
    end
  end

  logic queue_ok;

  always_comb begin
    queue_ok = 1'b1;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      logic         [QUEUE_LEVEL_W-1:0] offset;
      queue_entry_t                     entry;
      logic         [        TAG_W-1:0] after;
      logic         [  QUEUE_PTR_W-1:0] next_slot;
      next_slot = QUEUE_PTR_W'(j) + 1'b1;
      offset    = QUEUE_LEVEL_W'(QUEUE_PTR_W'(QUEUE_PTR_W'(j) - u_queue.rd_ptr_r));
      entry     = u_queue.entry_r[j];
      after     = next_tag_r[j] + TAG_W'(entry.is_cw);
      if (offset < u_queue.level_r) begin
        if (entry.is_cw && ((entry.rec.cw_num != next_tag_r[j]) || (entry.rec.burst_num != '0))) begin
          queue_ok = 1'b0;
        end
        if (!entry.is_cw && (entry.rec.rec_type == REC_CODEWORD)) queue_ok = 1'b0;
        if ((offset == '0) && (next_tag_r[j] != decode_tag_r)) queue_ok = 1'b0;
        if (offset + 1'b1 == u_queue.level_r) begin
          if (after != accept_tag_r) queue_ok = 1'b0;
        end else if (next_tag_r[next_slot] != after) begin
          queue_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!init_r) begin
      a_queue : assert (queue_ok);
      a_queued :
      assert ((QUEUE_LEVEL_W'(queued) == u_queue.cw_level_r) && (queued <= TAG_W'(8))
              && ((u_queue.level_r - u_queue.cw_level_r) <= QUEUE_LEVEL_W'(EVENT_LIMIT)));
      a_queue_pointers :
      assert ((u_queue.cw_level_r <= u_queue.level_r)
              && (QUEUE_PTR_W'(u_queue.wr_ptr_r - u_queue.rd_ptr_r)
                  == u_queue.level_r[QUEUE_PTR_W-1:0]));
    end
  end

  // ---------------------------------------------------------------------------
  // Output invariants
  // ---------------------------------------------------------------------------
  // The beats in the beat FIFO and the read pipeline, oldest first, continue
  // the record at the port and form whole records with the reads still to be
  // issued.
  localparam int PATH = OUT_FIFO_DEPTH + DB_RD_LAT;

  out_beat_t [PATH-1:0] path_beat;
  logic      [PATH-1:0] path_valid;
  logic                 path_ok;

  always_comb begin
    for (int i = 0; i < OUT_FIFO_DEPTH; i++) begin
      path_beat[i]  = u_out.fifo_r[u_out.fifo_rd_r+OUT_FIFO_PTR_W'(i)];
      path_valid[i] = OUT_LEVEL_W'(i) < u_out.fifo_level_r;
    end
    for (int i = 0; i < DB_RD_LAT; i++) begin
      path_beat[OUT_FIFO_DEPTH+i]  = u_out.pipe_beat_r[DB_RD_LAT-1-i];
      path_valid[OUT_FIFO_DEPTH+i] = u_out.pipe_valid_r[DB_RD_LAT-1-i];
    end
  end

  always_comb begin
    logic                       in_record;
    logic                       codeword;
    logic                       status_seen;
    status_beat_t               beat_status;
    logic         [COUNT_W-1:0] count;
    logic         [COUNT_W-1:0] length;
    logic         [  DBUFS-1:0] ended;
    path_ok     = 1'b1;
    in_record   = in_record_r;
    codeword    = in_codeword_r;
    status_seen = 1'b0;
    count       = data_beats_r;
    length      = data_expect_r;
    ended       = '0;
    if (u_out.release_r) ended[u_out.release_idx_r] = 1'b1;

    // Beats in flight
    for (int i = 0; i < PATH; i++) begin
      beat_status = status_beat_t'(path_beat[i].data);
      if (path_valid[i]) begin
        if (path_beat[i].user == in_record) path_ok = 1'b0;
        if (path_beat[i].user) begin
          codeword = beat_status.rec_type == REC_CODEWORD;
          count    = '0;
          length   = data_beats(beat_status.rate);
          if (path_beat[i].last == codeword) path_ok = 1'b0;
          if (path_beat[i].release_buf) path_ok = 1'b0;
          if (codeword) begin
            if (status_seen || (beat_status.cw_num != started_tag_r)) path_ok = 1'b0;
            status_seen = 1'b1;
          end
        end else begin
          if (!codeword || (count >= length)) path_ok = 1'b0;
          if (!u_out.hold_r[path_beat[i].buf_idx] || ended[path_beat[i].buf_idx]) path_ok = 1'b0;
          if (path_beat[i].release_buf != path_beat[i].last) path_ok = 1'b0;
          if (path_beat[i].last != (count + 1'b1 == length)) path_ok = 1'b0;
          if (path_beat[i].last) ended[path_beat[i].buf_idx] = 1'b1;
          count = count + 1'b1;
        end
        in_record = !path_beat[i].last;
      end
    end
    if (status_seen != pending_r) path_ok = 1'b0;

    // Reads still to be issued
    if (u_out.data_active_r != (in_record && codeword)) path_ok = 1'b0;
    if (u_out.data_active_r) begin
      if (u_out.rd_final_r + 1'b1 != DB_ADDR_W'(length)) path_ok = 1'b0;
      if (count + COUNT_W'(u_out.rd_final_r - u_out.rd_addr_r) + 1'b1 != length) path_ok = 1'b0;
      if (!u_out.hold_r[u_out.rd_buf_r] || ended[u_out.rd_buf_r]) path_ok = 1'b0;
    end

    // Record at the port
    if (in_record_r && !in_codeword_r) path_ok = 1'b0;
    if (in_record_r && !(data_expect_r inside {COUNT_W'(DATA_BEATS_1_3), COUNT_W'(DATA_BEATS_1_2),
                                               COUNT_W'(DATA_BEATS_2_3)})) begin
      path_ok = 1'b0;
    end
    if (u_out.release_r && !u_out.hold_r[u_out.release_idx_r]) path_ok = 1'b0;
  end

  always_comb begin
    if (!init_r) begin
      a_path : assert (path_ok);
      a_levels :
      assert ((u_out.fifo_level_r <= OUT_LEVEL_W'(OUT_FIFO_DEPTH))
              && (OUT_FIFO_PTR_W'(u_out.fifo_wr_r - u_out.fifo_rd_r)
                  == u_out.fifo_level_r[OUT_FIFO_PTR_W-1:0])
              && (u_out.fifo_level_r + u_out.inflight <= OUT_LEVEL_W'(OUT_FIFO_DEPTH)));
      a_read_range : assert (!u_out.data_active_r || (u_out.rd_addr_r <= u_out.rd_final_r));
    end
  end

endmodule
