// =============================================================================
// cpd_top.sv : Cannes-SCPPM burst demodulator and decoder
// =============================================================================

module cpd_top
  import cpd_pkg::*;
  import cpd_ingest_pkg::*;
  import cpd_ctl_pkg::*;
#(
    parameter int EN_ACQ = 1,
    parameter int MAX_M  = 128
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic [     FE_LANES-1:0]           i_fe_valid,
    input  logic [     FE_LANES-1:0][TS_W-1:0] i_fe_ts,
    input  logic                               i_axil_awvalid,
    output logic                               o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0]           i_axil_awaddr,
    input  logic [              2:0]           i_axil_awprot,
    input  logic                               i_axil_wvalid,
    output logic                               o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0]           i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0]           i_axil_wstrb,
    output logic                               o_axil_bvalid,
    input  logic                               i_axil_bready,
    output logic [              1:0]           o_axil_bresp,
    input  logic                               i_axil_arvalid,
    output logic                               o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0]           i_axil_araddr,
    input  logic [              2:0]           i_axil_arprot,
    output logic                               o_axil_rvalid,
    input  logic                               i_axil_rready,
    output logic [  AXIL_DATA_W-1:0]           o_axil_rdata,
    output logic [              1:0]           o_axil_rresp,
    output logic                               o_axis_tvalid,
    input  logic                               i_axis_tready,
    output logic [  AXIS_DATA_W-1:0]           o_axis_tdata,
    output logic                               o_axis_tlast,
    output logic                               o_axis_tuser
);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic                             srst;
  logic                             srst_nxt;
  logic        [    TIMEBASE_W-1:0] timebase;
  logic        [               3:0] evt_count;
  logic        [               3:0] win_err_count;
  logic                             ft_en;
  logic        [    TIMEBASE_W-1:0] ft_rate;
  logic        [    TIMEBASE_W-1:0] ft_phase;
  logic        [    TIMEBASE_W-1:0] ft_start;
  logic                             ft_arm;
  logic        [  LOOP_SHIFT_W-1:0] loop_kp;
  logic        [  LOOP_SHIFT_W-1:0] loop_ki;
  logic        [    LOCK_THR_W-1:0] lock_thr;
  logic        [    LOS_SYMS_W-1:0] los_syms;
  logic        [   LOS_LEVEL_W-1:0] los_level;
  logic                             burst_stop;
  logic                             frame_start;
  field_e                           field;
  logic                             lock;
  logic                             los;
  logic                             fm_en;
  mode_t                            fm_mode;
  logic                             abort;
  logic                             hdr_done;
  logic                             hdr_ok;
  logic                             hdr_corrected;
  mode_t                            hdr_mode;
  logic                             cw_accept;
  logic        [   BURST_NUM_W-1:0] cw_burst_num;
  logic        [    CW_COUNT_W-1:0] cw_num;
  logic                             drop;
  logic        [    CW_COUNT_W-1:0] drop_cw_num;
  logic                             burst_done;
  logic        [    CW_COUNT_W-1:0] cw_index;
  hb_state_e   [  HALF_BUFFERS-1:0] hb_state;
  logic        [   BURST_NUM_W-1:0] burst_num;
  logic                             es_en;
  logic        [        ITER_W-1:0] iter_max;
  logic                             res_valid;
  dec_result_t                      res;
  logic                             res_ready;
  logic                             dec_busy;
  logic                             out_rd_en;
  logic                             out_rd_buf;
  logic        [     DB_ADDR_W-1:0] out_rd_addr;
  logic        [   AXIS_DATA_W-1:0] out_rd_data;
  logic                             dbuf_release;
  logic                             dbuf_release_idx;
  logic        [         DBUFS-1:0] dbuf_hold;

  logic        [ ACQ_DET_MIN_W-1:0] det_min;
  logic        [     ACQ_MUL_W-1:0] det_bg_mul;
  logic        [     ACQ_MUL_W-1:0] sync_floor;
  logic        [     ACQ_MUL_W-1:0] sync_bg_mul;
  logic        [ACQ_SYNC_WIN_W-1:0] sync_window;
  logic                             acq_preset;
  logic        [         NCO_W-1:0] acq_rate;
  logic        [         NCO_W-1:0] acq_phase;
  logic                             acq_frame;
  logic                             new_preamble;
  logic                             sync_found;
  logic                             sync_miss;

  cpd_ctl #(
      .EN_ACQ(EN_ACQ),
      .MAX_M (MAX_M)
  ) u_ctl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_axil_awvalid    (i_axil_awvalid),
      .o_axil_awready    (o_axil_awready),
      .i_axil_awaddr     (i_axil_awaddr),
      .i_axil_awprot     (i_axil_awprot),
      .i_axil_wvalid     (i_axil_wvalid),
      .o_axil_wready     (o_axil_wready),
      .i_axil_wdata      (i_axil_wdata),
      .i_axil_wstrb      (i_axil_wstrb),
      .o_axil_bvalid     (o_axil_bvalid),
      .i_axil_bready     (i_axil_bready),
      .o_axil_bresp      (o_axil_bresp),
      .i_axil_arvalid    (i_axil_arvalid),
      .o_axil_arready    (o_axil_arready),
      .i_axil_araddr     (i_axil_araddr),
      .i_axil_arprot     (i_axil_arprot),
      .o_axil_rvalid     (o_axil_rvalid),
      .i_axil_rready     (i_axil_rready),
      .o_axil_rdata      (o_axil_rdata),
      .o_axil_rresp      (o_axil_rresp),
      .o_axis_tvalid     (o_axis_tvalid),
      .i_axis_tready     (i_axis_tready),
      .o_axis_tdata      (o_axis_tdata),
      .o_axis_tlast      (o_axis_tlast),
      .o_axis_tuser      (o_axis_tuser),
      .o_srst            (srst),
      .o_srst_nxt        (srst_nxt),
      .o_timebase        (timebase),
      .i_evt_count       (evt_count),
      .i_win_err_count   (win_err_count),
      .o_ft_en           (ft_en),
      .o_ft_rate         (ft_rate),
      .o_ft_phase        (ft_phase),
      .o_ft_start        (ft_start),
      .o_ft_arm          (ft_arm),
      .o_loop_kp         (loop_kp),
      .o_loop_ki         (loop_ki),
      .o_lock_thr        (lock_thr),
      .o_los_syms        (los_syms),
      .o_los_level       (los_level),
      .o_det_min         (det_min),
      .o_det_bg_mul      (det_bg_mul),
      .o_sync_floor      (sync_floor),
      .o_sync_bg_mul     (sync_bg_mul),
      .o_sync_window     (sync_window),
      .i_acq_preset      (acq_preset),
      .i_new_preamble    (new_preamble),
      .o_burst_stop      (burst_stop),
      .i_frame_start     (frame_start),
      .i_field           (field),
      .i_lock            (lock),
      .i_los             (los),
      .i_sync_found      (sync_found),
      .i_sync_miss       (sync_miss),
      .o_fm_en           (fm_en),
      .o_fm_mode         (fm_mode),
      .o_abort           (abort),
      .i_hdr_done        (hdr_done),
      .i_hdr_ok          (hdr_ok),
      .i_hdr_corrected   (hdr_corrected),
      .i_hdr_mode        (hdr_mode),
      .i_hdr_burst_num   (burst_num),
      .i_cw_accept       (cw_accept),
      .i_cw_burst_num    (cw_burst_num),
      .i_cw_num          (cw_num),
      .i_drop            (drop),
      .i_drop_cw_num     (drop_cw_num),
      .i_burst_done      (burst_done),
      .i_cw_index        (cw_index),
      .i_hb_state        (hb_state),
      .o_es_en           (es_en),
      .o_iter_max        (iter_max),
      .i_res_valid       (res_valid),
      .i_res             (res),
      .o_res_ready       (res_ready),
      .i_dec_busy        (dec_busy),
      .o_out_rd_en       (out_rd_en),
      .o_out_rd_buf      (out_rd_buf),
      .o_out_rd_addr     (out_rd_addr),
      .i_out_rd_data     (out_rd_data),
      .o_dbuf_release    (dbuf_release),
      .o_dbuf_release_idx(dbuf_release_idx),
      .o_dbuf_hold       (dbuf_hold)
  );

  // ---------------------------------------------------------------------------
  // Slot assignment and tracking
  // ---------------------------------------------------------------------------
  beat_t                                 beat;
  nco_win_t                              nco;
  logic     [   DONE_W-1:0]              nco_done;
  logic     [WIN_SLOTS-1:0]              slot_valid;
  logic     [WIN_SLOTS-1:0][COUNT_W-1:0] slot_count;
  logic     [WIN_SLOTS-1:0][ TSUM_W-1:0] slot_tsum;
  logic     [WIN_SLOTS-1:0]              slot_last;
  field_e   [WIN_SLOTS-1:0]              slot_field;
  logic                                  frame_end;
  logic                                  mode_valid;
  mode_t                                 mode;

  cpd_ingest u_ingest (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_srst_nxt     (srst_nxt),
      .i_fe_valid     (i_fe_valid),
      .i_fe_ts        (i_fe_ts),
      .i_win_num      (timebase[WIN_W-1:0]),
      .i_nco          (nco),
      .i_nco_done     (nco_done),
      .o_beat         (beat),
      .o_evt_count    (evt_count),
      .o_win_err_count(win_err_count),
      .o_slot_valid   (slot_valid),
      .o_slot_count   (slot_count),
      .o_slot_tsum    (slot_tsum),
      .o_slot_last    (slot_last),
      .o_slot_field   (slot_field),
      .o_frame_end    (frame_end)
  );

  cpd_track u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_srst_nxt   (srst_nxt),
      .i_timebase   (timebase),
      .i_ft_en      (ft_en),
      .i_ft_rate    (ft_rate),
      .i_ft_phase   (ft_phase),
      .i_ft_start   (ft_start),
      .i_ft_arm     (ft_arm),
      .i_loop_kp    (loop_kp),
      .i_loop_ki    (loop_ki),
      .i_lock_thr   (lock_thr),
      .i_los_syms   (los_syms),
      .i_los_level  (los_level),
      .i_burst_stop (burst_stop),
      .i_mode_valid (mode_valid),
      .i_mode       (mode),
      .i_acq_preset (acq_preset),
      .i_acq_rate   (acq_rate),
      .i_acq_phase  (acq_phase),
      .i_acq_frame  (acq_frame),
      .i_slot_valid (slot_valid),
      .i_slot_count (slot_count),
      .i_slot_tsum  (slot_tsum),
      .i_slot_last  (slot_last),
      .i_slot_field (slot_field),
      .i_frame_end  (frame_end),
      .o_nco        (nco),
      .o_nco_done   (nco_done),
      .o_frame_start(frame_start),
      .o_field      (field),
      .o_lock       (lock),
      .o_los        (los)
  );

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  if (EN_ACQ != 0) begin : g_acq
    // The search runs whatever ENABLE says, because a preamble found during a
    // payload must still end that burst.
    logic search_en;

    assign search_en = !ft_en;

    cpd_acq u_acq (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_srst_nxt    (srst_nxt),
        .i_fe_valid    (i_fe_valid),
        .i_fe_ts       (i_fe_ts),
        .i_timebase    (timebase),
        .i_enable      (search_en),
        .i_det_min     (det_min),
        .i_det_bg_mul  (det_bg_mul),
        .i_sync_floor  (sync_floor),
        .i_sync_bg_mul (sync_bg_mul),
        .i_sync_window (sync_window),
        .o_sync_found  (sync_found),
        .o_sync_miss   (sync_miss),
        .o_new_preamble(new_preamble),
        .i_nco         (nco),
        .o_acq_preset  (acq_preset),
        .o_acq_rate    (acq_rate),
        .o_acq_phase   (acq_phase),
        .o_acq_frame   (acq_frame)
    );
  end else begin : g_no_acq
    // Forced timing is the only mode, so the settings go unused
    logic unused_settings;

    assign unused_settings = ^{det_min, det_bg_mul, sync_floor, sync_bg_mul, sync_window};
    assign acq_preset      = 1'b0;
    assign acq_rate        = '0;
    assign acq_phase       = '0;
    assign acq_frame       = 1'b0;
    assign new_preamble    = 1'b0;
    assign sync_found      = 1'b0;
    assign sync_miss       = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Count buffers and channel estimate
  // ---------------------------------------------------------------------------
  logic                                       desc_valid;
  cw_desc_t                                   desc;
  logic                                       desc_ready;
  logic                                       hb_free;
  logic          [ENGINES-1:0]                cb_rd_en;
  logic          [ENGINES-1:0][CB_ADDR_W-1:0] cb_rd_addr;
  logic          [ENGINES-1:0][CB_WORD_W-1:0] cb_rd_data;
  beat_t                                      est_beat;
  logic                                       est_first;
  logic                                       est_last;
  m_code_e                                    est_m_code;
  logic                                       est_valid;
  metric_table_t                              est_metric;
  logic          [  EST_W-1:0]                est_ns;
  logic          [  EST_W-1:0]                est_nb;

  cpd_cwbuf #(
      .MAX_M(MAX_M)
  ) u_cwbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_srst_nxt     (srst_nxt),
      .i_beat         (beat),
      .i_fm_en        (fm_en),
      .i_fm_mode      (fm_mode),
      .i_abort        (abort),
      .o_hdr_done     (hdr_done),
      .o_hdr_ok       (hdr_ok),
      .o_hdr_corrected(hdr_corrected),
      .o_hdr_mode     (hdr_mode),
      .o_mode_valid   (mode_valid),
      .o_mode         (mode),
      .o_cw_accept    (cw_accept),
      .o_cw_burst_num (cw_burst_num),
      .o_cw_num       (cw_num),
      .o_drop         (drop),
      .o_drop_cw_num  (drop_cw_num),
      .o_burst_done   (burst_done),
      .o_cw_index     (cw_index),
      .o_hb_state     (hb_state),
      .o_burst_num    (burst_num),
      .o_desc_valid   (desc_valid),
      .o_desc         (desc),
      .i_desc_ready   (desc_ready),
      .i_hb_free      (hb_free),
      .i_cb_rd_en     (cb_rd_en),
      .i_cb_rd_addr   (cb_rd_addr),
      .o_cb_rd_data   (cb_rd_data),
      .o_est_beat     (est_beat),
      .o_est_first    (est_first),
      .o_est_last     (est_last),
      .o_est_m_code   (est_m_code),
      .i_est_valid    (est_valid),
      .i_est_metric   (est_metric),
      .i_est_ns       (est_ns),
      .i_est_nb       (est_nb)
  );

  cpd_chest u_chest (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_srst_nxt (srst_nxt),
      .i_beat     (est_beat),
      .i_cw_first (est_first),
      .i_cw_last  (est_last),
      .i_m_code   (est_m_code),
      .o_est_valid(est_valid),
      .o_metric   (est_metric),
      .o_ns       (est_ns),
      .o_nb       (est_nb)
  );

  // ---------------------------------------------------------------------------
  // Decode sequencer
  // ---------------------------------------------------------------------------
  logic                      inner_start;
  m_code_e                   inner_m_code;
  logic                      inner_first_iter;
  metric_table_t             inner_metric;
  logic                      inner_busy;
  logic                      inner_done;
  logic                      outer_start;
  rate_e                     outer_rate;
  logic                      outer_first_iter;
  logic                      outer_dbuf;
  logic                      outer_busy;
  logic                      outer_done;
  logic                      sel_outer;
  logic          [DBUFS-1:0] dbuf_free;
  logic                      dbuf_take;
  logic                      dbuf_take_idx;
  logic                      crc_start;
  logic                      crc_buf;
  rate_e                     crc_rate;
  logic                      crc_busy;
  logic                      crc_done;
  logic                      crc_ok;

  cpd_seq u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_srst_nxt        (srst_nxt),
      .i_desc_valid      (desc_valid),
      .i_desc            (desc),
      .o_desc_ready      (desc_ready),
      .o_hb_free         (hb_free),
      .i_es_en           (es_en),
      .i_iter_max        (iter_max),
      .o_res_valid       (res_valid),
      .o_res             (res),
      .i_res_ready       (res_ready),
      .o_dec_busy        (dec_busy),
      .o_inner_start     (inner_start),
      .o_inner_m_code    (inner_m_code),
      .o_inner_first_iter(inner_first_iter),
      .o_inner_metric    (inner_metric),
      .i_inner_done      (inner_done),
      .o_outer_start     (outer_start),
      .o_outer_rate      (outer_rate),
      .o_outer_first_iter(outer_first_iter),
      .o_outer_dbuf      (outer_dbuf),
      .i_outer_done      (outer_done),
      .o_sel_outer       (sel_outer),
      .i_dbuf_free       (dbuf_free),
      .o_dbuf_take       (dbuf_take),
      .o_dbuf_take_idx   (dbuf_take_idx),
      .o_crc_start       (crc_start),
      .o_crc_buf         (crc_buf),
      .o_crc_rate        (crc_rate),
      .i_crc_done        (crc_done),
      .i_crc_ok          (crc_ok)
  );

  // ---------------------------------------------------------------------------
  // SISO decoders and LLR memory
  // ---------------------------------------------------------------------------
  logic [      LLR_BANKS-1:0][ LLR_LANES-1:0]                inner_llr_rd_en;
  logic [      LLR_BANKS-1:0][ LLR_LANES-1:0][LLR_ROW_W-1:0] inner_llr_rd_row;
  logic [      LLR_BANKS-1:0][ LLR_LANES-1:0]                inner_llr_wr_en;
  logic [      LLR_BANKS-1:0][ LLR_LANES-1:0][LLR_ROW_W-1:0] inner_llr_wr_row;
  logic [      LLR_BANKS-1:0][ LLR_LANES-1:0][    LLR_W-1:0] inner_llr_wr_data;
  logic [      LLR_BANKS-1:0][ LLR_LANES-1:0]                outer_llr_rd_en;
  logic [      LLR_BANKS-1:0][ LLR_LANES-1:0][LLR_ROW_W-1:0] outer_llr_rd_row;
  logic [      LLR_BANKS-1:0][ LLR_LANES-1:0]                outer_llr_wr_en;
  logic [      LLR_BANKS-1:0][ LLR_LANES-1:0][LLR_ROW_W-1:0] outer_llr_wr_row;
  logic [      LLR_BANKS-1:0][ LLR_LANES-1:0][    LLR_W-1:0] outer_llr_wr_data;
  logic [      LLR_BANKS-1:0][ LLR_LANES-1:0][    LLR_W-1:0] llr_rd_data;
  logic                                                      dec_wr_en;
  logic                                                      dec_wr_buf;
  logic [DEC_WORD_ADDR_W-1:0]                                dec_wr_word;
  logic [        ENGINES-1:0][DEC_WORD_W-1:0]                dec_wr_data;

  cpd_inner #(
      .MAX_M(MAX_M)
  ) u_inner (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_srst_nxt   (srst_nxt),
      .i_start      (inner_start),
      .i_m_code     (inner_m_code),
      .i_first_iter (inner_first_iter),
      .i_metric     (inner_metric),
      .o_busy       (inner_busy),
      .o_done       (inner_done),
      .o_cb_rd_en   (cb_rd_en),
      .o_cb_rd_addr (cb_rd_addr),
      .i_cb_rd_data (cb_rd_data),
      .o_llr_rd_en  (inner_llr_rd_en),
      .o_llr_rd_row (inner_llr_rd_row),
      .i_llr_rd_data(llr_rd_data),
      .o_llr_wr_en  (inner_llr_wr_en),
      .o_llr_wr_row (inner_llr_wr_row),
      .o_llr_wr_data(inner_llr_wr_data)
  );

  cpd_outer u_outer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_srst_nxt   (srst_nxt),
      .i_start      (outer_start),
      .i_rate       (outer_rate),
      .i_first_iter (outer_first_iter),
      .i_dbuf       (outer_dbuf),
      .o_busy       (outer_busy),
      .o_done       (outer_done),
      .o_llr_rd_en  (outer_llr_rd_en),
      .o_llr_rd_row (outer_llr_rd_row),
      .i_llr_rd_data(llr_rd_data),
      .o_llr_wr_en  (outer_llr_wr_en),
      .o_llr_wr_row (outer_llr_wr_row),
      .o_llr_wr_data(outer_llr_wr_data),
      .o_dec_wr_en  (dec_wr_en),
      .o_dec_wr_buf (dec_wr_buf),
      .o_dec_wr_word(dec_wr_word),
      .o_dec_wr_data(dec_wr_data)
  );

  cpd_llrmem u_llrmem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sel_outer    (sel_outer),
      .i_inner_rd_en  (inner_llr_rd_en),
      .i_inner_rd_row (inner_llr_rd_row),
      .i_inner_wr_en  (inner_llr_wr_en),
      .i_inner_wr_row (inner_llr_wr_row),
      .i_inner_wr_data(inner_llr_wr_data),
      .i_outer_rd_en  (outer_llr_rd_en),
      .i_outer_rd_row (outer_llr_rd_row),
      .i_outer_wr_en  (outer_llr_wr_en),
      .i_outer_wr_row (outer_llr_wr_row),
      .i_outer_wr_data(outer_llr_wr_data),
      .o_rd_data      (llr_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Decision buffers
  // ---------------------------------------------------------------------------
  cpd_dbuf u_dbuf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_srst_nxt        (srst_nxt),
      .i_dec_wr_en       (dec_wr_en),
      .i_dec_wr_buf      (dec_wr_buf),
      .i_dec_rate        (outer_rate),
      .i_dec_wr_word     (dec_wr_word),
      .i_dec_wr_data     (dec_wr_data),
      .i_take            (dbuf_take),
      .i_take_idx        (dbuf_take_idx),
      .o_free            (dbuf_free),
      .i_dbuf_release    (dbuf_release),
      .i_dbuf_release_idx(dbuf_release_idx),
      .i_dbuf_hold       (dbuf_hold),
      .i_crc_start       (crc_start),
      .i_crc_buf         (crc_buf),
      .i_crc_rate        (crc_rate),
      .o_crc_busy        (crc_busy),
      .o_crc_done        (crc_done),
      .o_crc_ok          (crc_ok),
      .i_out_rd_en       (out_rd_en),
      .i_out_rd_buf      (out_rd_buf),
      .i_out_rd_addr     (out_rd_addr),
      .o_out_rd_data     (out_rd_data)
  );

  // Phase busy flags and the burst number are not used at this level
  logic unused_status;
  assign unused_status = ^{inner_busy, outer_busy, crc_busy};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Ports in reset
  a_rst_ports_idle :
  assert property (@(posedge i_clk)
    i_rst_n || !(o_axil_awready || o_axil_wready || o_axil_arready || o_axil_bvalid
                 || o_axil_rvalid || o_axis_tvalid));

  // Events presented in either reset are never counted
  a_fe_ignored_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !($past(
      srst, 2
  ) || !$past(
      i_rst_n, 2
  )) || (evt_count == '0 && win_err_count == '0));

  // Every unit's soft reset copy follows the register of cpd_ctl
  localparam int SRST_COPIES = 9 + ENGINES;

  logic [    ENGINES-1:0] engine_srst;
  logic                   acq_srst;
  logic [SRST_COPIES-1:0] srst_copies;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_srst
    assign engine_srst[e] = u_inner.g_engine[e].u_engine.srst_r;
  end

  if (EN_ACQ != 0) begin : g_acq_srst
    assign acq_srst = g_acq.u_acq.srst_r;
  end else begin : g_no_acq_srst
    assign acq_srst = srst;
  end

  assign srst_copies = {
    u_ingest.srst_r,
    u_track.srst_r,
    acq_srst,
    u_chest.srst_r,
    u_cwbuf.srst_r,
    u_inner.srst_r,
    engine_srst,
    u_outer.srst_r,
    u_seq.srst_r,
    u_dbuf.srst_r
  };

  a_srst_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) srst_copies == {SRST_COPIES{srst}});

  // Soft reset: no codeword taken and no record started
  a_no_take_in_srst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(srst && desc_valid && desc_ready));
  a_no_record_in_srst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(srst && (res_ready || u_ctl.u_out.o_pop)));

  // A full half-buffer is taken at once by an idle decoder with a free
  // decision buffer and no result waiting
  logic any_full;

  always_comb begin
    any_full = 1'b0;
    for (int hb = 0; hb < HALF_BUFFERS; hb++) begin
      if (hb_state[hb] == HB_FULL) any_full = 1'b1;
    end
  end

  a_full_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(any_full && !srst && !dec_busy && (|dbuf_free) && !res_valid) || desc_ready);

  // AXI4-Stream held under backpressure
  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axis_tvalid && !i_axis_tready) |=> (o_axis_tvalid || !i_rst_n));
  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axis_tvalid && !i_axis_tready) |=> (!i_rst_n || ($stable(
      o_axis_tdata
  ) && $stable(
      o_axis_tlast
  ) && $stable(
      o_axis_tuser
  ))));

  // AXI4-Lite responses held under backpressure
  a_axil_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axil_bvalid && !i_axil_bready) |=> (!i_rst_n || (o_axil_bvalid && $stable(
      o_axil_bresp
  ))));
  a_axil_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axil_rvalid && !i_axil_rready) |=> (!i_rst_n || (o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ))));

  // Ready outputs never wait on the valid inputs
  a_awready_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axil_awready && !i_axil_awvalid) |=> (!i_rst_n || o_axil_awready));
  a_arready_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axil_arready && !i_axil_arvalid) |=> (!i_rst_n || o_axil_arready));
`endif

endmodule
