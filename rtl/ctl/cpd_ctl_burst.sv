// =============================================================================
// cpd_ctl_burst.sv : burst state machine and event records
// =============================================================================

module cpd_ctl_burst
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_srst,
    input  logic                           i_enable,
    input  logic                           i_search,
    // cpd_track
    input  logic                           i_frame_start,
    input  field_e                         i_field,
    input  logic                           i_los,
    output logic                           o_burst_stop,
    // cpd_acq
    input  logic                           i_acq_preset,
    input  logic                           i_new_preamble,
    input  logic                           i_sync_miss,
    // cpd_cwbuf
    input  logic                           i_hdr_done,
    input  logic                           i_hdr_ok,
    input  logic                           i_hdr_corrected,
    input  mode_t                          i_hdr_mode,
    input  logic         [BURST_NUM_W-1:0] i_hdr_burst_num,
    input  logic                           i_drop,
    input  logic         [ CW_COUNT_W-1:0] i_drop_cw_num,
    input  logic                           i_burst_done,
    input  logic         [ CW_COUNT_W-1:0] i_cw_index,
    output logic                           o_abort,
    // Event records and counts
    output logic                           o_event_valid,
    output event_rec_t                     o_event,
    output logic                           o_cnt_burst,
    output logic                           o_cnt_hdr_corrected,
    output logic                           o_cnt_hdr_failed,
    output logic                           o_cnt_truncated,
    output logic                           o_cnt_burst_dropped,
    output logic         [  CNT_INC_W-1:0] o_cnt_cw_dropped,
    // Status
    output burst_state_e                   o_state,
    output logic         [BURST_NUM_W-1:0] o_burst_num
);

  burst_state_e                   state_r;
  burst_state_e                   state_nxt;
  logic         [BURST_NUM_W-1:0] burst_num_r;
  mode_t                          mode_r;
  logic                           dropped_r;
  logic                           in_sync;
  logic                           in_header;
  logic                           after_header;
  logic                           acq_start;
  logic                           new_start;
  logic                           sync_lost;
  logic                           follow;
  logic                           truncate;
  logic                           abandon;
  logic                           los_end;
  logic                           ends_early;
  logic                           header_error;
  logic                           header_new;
  logic                           drop_record;
  burst_state_e                   rest_state;

  // ---------------------------------------------------------------------------
  // Decisions of this cycle
  // ---------------------------------------------------------------------------
  assign rest_state   = i_search ? BST_SEARCH : BST_IDLE;
  assign in_sync      = (state_r == BST_SYNC);
  assign in_header    = (state_r == BST_HEADER);
  assign after_header = (state_r == BST_PAD) || (state_r == BST_PAYLOAD);

  // An acquisition preset starts the next burst as the armed start does
  assign acq_start    = i_search && i_acq_preset;
  assign new_start    = i_frame_start || acq_start;
  assign sync_lost    = in_sync && i_sync_miss && !new_start;

  // A normal end in the same cycle as a loss of signal wins
  assign los_end      = (state_r == BST_PAYLOAD) && !i_burst_done && i_los && !new_start;
  assign truncate     = los_end && !dropped_r && !i_drop;
  assign abandon      = (in_header || (state_r == BST_PAD)) && (new_start || i_los);
  assign follow       = i_frame_start && i_enable;
  assign header_error = header_new && !i_hdr_ok && !i_los;
  assign drop_record  = after_header && i_drop && !dropped_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      BST_IDLE, BST_SEARCH: state_nxt = rest_state;
      BST_SYNC: begin
        if (i_sync_miss || i_los || !i_search) begin
          state_nxt = rest_state;
        end
      end
      BST_HEADER: begin
        if (i_los) begin
          state_nxt = rest_state;
        end else if (header_new) begin
          state_nxt = i_hdr_ok ? BST_PAD : rest_state;
        end
      end
      BST_PAD: begin
        if (i_burst_done || i_los) begin
          state_nxt = rest_state;
        end else if (i_field == FIELD_PAYLOAD) begin
          state_nxt = BST_PAYLOAD;
        end
      end
      BST_PAYLOAD: begin
        if (i_burst_done || i_los) begin
          state_nxt = rest_state;
        end
      end
      default: state_nxt = rest_state;
    endcase

    // A start outranks everything else, because it is the next burst
    if (acq_start) begin
      state_nxt = i_enable ? BST_SYNC : rest_state;
    end
    if (i_frame_start) begin
      state_nxt = i_enable ? BST_HEADER : rest_state;
    end
  end

  // ---------------------------------------------------------------------------
  // Old burst after a new start
  // ---------------------------------------------------------------------------
  // A new start in the payload is judged once the old frame's beats have
  // drained. The last of them reaches cpd_cwbuf in the cycle after the NCO
  // load, and its acceptance, drop or burst end shows one cycle later. The
  // frame pulse of a forced start lags the load by one cycle, while a preset
  // comes with it. The mode and burst number stay those of the old burst
  // until then, because no header is decided within HDR_STALE_CYCLES of a
  // start.
  localparam int OLD_WAIT_W = 2;
  localparam logic [OLD_WAIT_W-1:0] FRAME_PULSE_WAIT = OLD_WAIT_W'(1);
  localparam logic [OLD_WAIT_W-1:0] PRESET_WAIT = OLD_WAIT_W'(2);

  logic [OLD_WAIT_W-1:0] old_wait_r;
  logic                  old_open_r;
  logic                  old_clean_r;
  logic                  old_start;
  logic                  old_pending;
  logic                  old_decide;
  logic                  old_drop;
  logic                  old_truncate;
  logic                  old_abort;

  assign old_start    = (state_r == BST_PAYLOAD) && new_start && !i_burst_done;
  assign old_pending  = (old_wait_r != '0);
  assign old_decide   = (old_wait_r == OLD_WAIT_W'(1));
  assign old_drop     = old_pending && old_open_r && old_clean_r && i_drop;
  assign old_truncate = old_decide && old_open_r && old_clean_r && !i_burst_done && !i_drop;
  assign old_abort    = old_decide && old_open_r && !i_burst_done;
  assign ends_early   = los_end || old_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      old_wait_r  <= '0;
      old_open_r  <= 1'b0;
      old_clean_r <= 1'b0;
    end else if (old_start) begin
      old_wait_r  <= acq_start ? PRESET_WAIT : FRAME_PULSE_WAIT;
      old_open_r  <= 1'b1;
      old_clean_r <= !dropped_r && !i_drop;
    end else if (old_pending) begin
      old_wait_r <= old_wait_r - 1'b1;
      if (i_burst_done) old_open_r <= 1'b0;
      if (i_drop) old_clean_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // State and burst numbers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= BST_IDLE;
      burst_num_r <= '0;
      mode_r      <= '0;
      dropped_r   <= 1'b0;
    end else if (i_srst) begin
      state_r   <= rest_state;
      dropped_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (follow) begin
        dropped_r <= 1'b0;
      end else if (drop_record) begin
        dropped_r <= 1'b1;
      end
      if (header_new) begin
        mode_r      <= i_hdr_mode;
        burst_num_r <= i_hdr_burst_num;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Header decisions of abandoned bursts
  // ---------------------------------------------------------------------------
  // The last beats of a header that a start abandons are still decided up to
  // HDR_STALE_CYCLES after the frame pulse. That decision is dropped, because
  // the header of the new burst takes hundreds of cycles to arrive.
  logic [HDR_STALE_CYCLES-1:0] start_age_r;

  assign header_new = in_header && i_hdr_done && !new_start && (start_age_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      start_age_r <= '0;
    end else begin
      start_age_r <= {start_age_r[HDR_STALE_CYCLES-2:0], new_start};
    end
  end

  // ---------------------------------------------------------------------------
  // Commands, records and counts
  // ---------------------------------------------------------------------------
  logic                       burst_stop_r;
  logic                       abort_r;
  logic                       event_valid_r;
  event_rec_t                 event_r;
  logic                       cnt_burst_r;
  logic                       cnt_hdr_corrected_r;
  logic                       cnt_hdr_failed_r;
  logic                       cnt_truncated_r;
  logic                       cnt_burst_dropped_r;
  logic       [CNT_INC_W-1:0] cnt_cw_dropped_r;
  logic       [ CW_COUNT_W:0] declared;

  assign declared = {1'b0, mode_r.count_minus1} + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      burst_stop_r        <= 1'b0;
      abort_r             <= 1'b0;
      event_valid_r       <= 1'b0;
      event_r             <= '0;
      cnt_burst_r         <= 1'b0;
      cnt_hdr_corrected_r <= 1'b0;
      cnt_hdr_failed_r    <= 1'b0;
      cnt_truncated_r     <= 1'b0;
      cnt_burst_dropped_r <= 1'b0;
      cnt_cw_dropped_r    <= '0;
    end else begin
      // Framing stops on a header error, a sync miss, loss of signal and a
      // start that is not followed. A followed start keeps the framing it
      // just began.
      burst_stop_r <= (new_start && !i_enable) || header_error || sync_lost
                      || (!new_start && i_los && (in_header || (after_header && !i_burst_done)));
      abort_r <= ends_early || abandon;

      cnt_burst_r <= follow;
      cnt_hdr_corrected_r <= header_new && i_hdr_ok && i_hdr_corrected && !i_los;
      cnt_hdr_failed_r <= header_error;
      cnt_truncated_r <= truncate || old_truncate;
      cnt_burst_dropped_r <= (drop_record || old_drop) && (i_drop_cw_num == '0);
      cnt_cw_dropped_r <= (drop_record || old_drop) ? CNT_INC_W'(declared - {1'b0, i_drop_cw_num})
                                                    : '0;

      event_valid_r <= header_error || truncate || old_truncate || drop_record || old_drop;
      event_r.burst_num <= header_error ? i_hdr_burst_num : burst_num_r;
      if (header_error) begin
        event_r.rec_type <= REC_HDR_ERROR;
        event_r.m_code   <= i_hdr_mode.m_code;
        event_r.rate     <= i_hdr_mode.rate;
        event_r.cw_num   <= '0;
      end else if (drop_record || old_drop) begin
        event_r.rec_type <= REC_DROPPED;
        event_r.m_code   <= mode_r.m_code;
        event_r.rate     <= mode_r.rate;
        event_r.cw_num   <= i_drop_cw_num;
      end else begin
        event_r.rec_type <= REC_TRUNCATED;
        event_r.m_code   <= mode_r.m_code;
        event_r.rate     <= mode_r.rate;
        event_r.cw_num   <= i_cw_index;
      end
    end
  end

  assign o_burst_stop        = burst_stop_r;
  assign o_abort             = abort_r;
  assign o_event_valid       = event_valid_r;
  assign o_event             = event_r;
  assign o_cnt_burst         = cnt_burst_r;
  assign o_cnt_hdr_corrected = cnt_hdr_corrected_r;
  assign o_cnt_hdr_failed    = cnt_hdr_failed_r;
  assign o_cnt_truncated     = cnt_truncated_r;
  assign o_cnt_burst_dropped = cnt_burst_dropped_r;
  assign o_cnt_cw_dropped    = cnt_cw_dropped_r;
  assign o_state             = state_r;
  assign o_burst_num         = burst_num_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {header_error, truncate, old_truncate, drop_record, old_drop}
  ));
  a_drop_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    (drop_record || old_drop) |-> (i_drop_cw_num <= mode_r.count_minus1));
  a_old_burst_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    old_pending |-> !header_new && !after_header);
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {BST_IDLE, BST_SEARCH, BST_SYNC, BST_HEADER, BST_PAD, BST_PAYLOAD});

  // A preset in a running payload comes from the new-preamble watch
  a_new_preamble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    (acq_start && (state_r == BST_PAYLOAD) && (i_field == FIELD_PAYLOAD)) |-> i_new_preamble);

  a_sync_after_preset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    ((state_r != BST_SYNC) ##1 (state_r == BST_SYNC)) |-> $past(
      acq_start
  ));
  a_no_record_in_srst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_srst |=> !event_valid_r);
`endif

endmodule
