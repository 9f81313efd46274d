// =============================================================================
// cpd_ctl_regs.sv : control and status registers
// =============================================================================

module cpd_ctl_regs
  import cpd_pkg::*;
  import cpd_ctl_pkg::*;
#(
    parameter int EN_ACQ = 1,
    parameter int MAX_M  = 128
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Register bus
    input  logic                              i_wr_en,
    input  logic         [   AXIL_ADDR_W-1:0] i_wr_addr,
    input  logic         [   AXIL_DATA_W-1:0] i_wr_data,
    input  logic         [ AXIL_DATA_W/8-1:0] i_wr_strb,
    output logic                              o_wr_err,
    input  logic                              i_rd_en,
    input  logic         [   AXIL_ADDR_W-1:0] i_rd_addr,
    output logic         [   AXIL_DATA_W-1:0] o_rd_data,
    output logic                              o_rd_err,
    // Status
    input  logic                              i_srst,
    input  burst_state_e                      i_state,
    input  logic                              i_lock,
    input  logic                              i_out_busy,
    input  hb_state_e    [  HALF_BUFFERS-1:0] i_hb_state,
    input  logic         [ QUEUE_LEVEL_W-1:0] i_queue_level,
    input  logic         [    TIMEBASE_W-1:0] i_timebase,
    input  logic         [   BURST_NUM_W-1:0] i_burst_num,
    input  logic                              i_frame_start,
    input  logic                              i_rec_overflow,
    input  cnt_value_t                        i_count,
    // Control
    output logic                              o_enable,
    output logic                              o_srst_start,
    output logic                              o_ft_en,
    output logic                              o_fm_en,
    output mode_t                             o_fm_mode,
    output logic                              o_es_en,
    output logic         [        ITER_W-1:0] o_iter_max,
    output logic         [    TIMEBASE_W-1:0] o_ft_rate,
    output logic         [    TIMEBASE_W-1:0] o_ft_phase,
    output logic         [    TIMEBASE_W-1:0] o_ft_start,
    output logic                              o_ft_arm,
    output logic         [  LOOP_SHIFT_W-1:0] o_loop_kp,
    output logic         [  LOOP_SHIFT_W-1:0] o_loop_ki,
    output logic         [    LOCK_THR_W-1:0] o_lock_thr,
    output logic         [    LOS_SYMS_W-1:0] o_los_syms,
    output logic         [   LOS_LEVEL_W-1:0] o_los_level,
    output logic         [ ACQ_DET_MIN_W-1:0] o_det_min,
    output logic         [     ACQ_MUL_W-1:0] o_det_bg_mul,
    output logic         [     ACQ_MUL_W-1:0] o_sync_floor,
    output logic         [     ACQ_MUL_W-1:0] o_sync_bg_mul,
    output logic         [ACQ_SYNC_WIN_W-1:0] o_sync_window,
    output logic                              o_cnt_clear
);

  localparam logic FT_ONLY = (EN_ACQ == 0);
  localparam logic M_128_REFUSED = (MAX_M != 128);
  localparam logic [7:0] MAX_M_VALUE = 8'(MAX_M);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic                       enable_r;
  logic                       ft_en_r;
  logic                       fm_en_r;
  logic                       es_en_r;
  logic  [        ITER_W-1:0] iter_max_r;
  logic  [         ERR_W-1:0] error_r;
  logic  [    TIMEBASE_W-1:0] ft_rate_r;
  logic  [    TIMEBASE_W-1:0] ft_phase_r;
  logic  [    TIMEBASE_W-1:0] ft_start_r;
  logic  [    TIMEBASE_W-1:0] armed_rate_r;
  logic  [    TIMEBASE_W-1:0] armed_phase_r;
  logic  [    TIMEBASE_W-1:0] armed_start_r;
  logic                       arm_r;
  logic                       arm_late_r;
  logic                       arm_pending_r;
  mode_t                      fm_mode_r;
  logic  [  LOOP_SHIFT_W-1:0] loop_kp_r;
  logic  [  LOOP_SHIFT_W-1:0] loop_ki_r;
  logic  [    LOCK_THR_W-1:0] lock_thr_r;
  logic  [    LOS_SYMS_W-1:0] los_syms_r;
  logic  [   LOS_LEVEL_W-1:0] los_level_r;
  logic  [   AXIL_DATA_W-1:0] los_read;
  logic  [ ACQ_DET_MIN_W-1:0] det_min_r;
  logic  [     ACQ_MUL_W-1:0] det_bg_mul_r;
  logic  [     ACQ_MUL_W-1:0] sync_floor_r;
  logic  [     ACQ_MUL_W-1:0] sync_bg_mul_r;
  logic  [ACQ_SYNC_WIN_W-1:0] sync_window_r;
  logic  [   AXIL_DATA_W-1:0] acq_detect_read;
  logic  [   AXIL_DATA_W-1:0] acq_sync_read;

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  function automatic logic [AXIL_DATA_W-1:0] merge(input logic [AXIL_DATA_W-1:0] old_value,
                                                   input logic [AXIL_DATA_W-1:0] new_value,
                                                   input logic [AXIL_DATA_W/8-1:0] strb);
    logic [AXIL_DATA_W-1:0] result;
    for (int b = 0; b < AXIL_DATA_W / 8; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic address_known(input logic [AXIL_ADDR_W-1:2] addr);
    logic [AXIL_ADDR_W-1:0] word;
    word = {addr, 2'b00};
    case (word)
      REG_ID, REG_VERSION, REG_CTRL, REG_ERROR, REG_FT_RATE, REG_FT_PHASE, REG_FT_START,
      REG_FT_ARM, REG_FM_MODE, REG_LOOP_GAIN, REG_LOCK_THR, REG_LOS, REG_ACQ_DETECT, REG_ACQ_SYNC,
      REG_STATUS,
      REG_TIMEBASE, REG_BURST_NUM, REG_CNT_CLEAR, RSV_TRACK:
      return 1'b1;
      default: begin
        if ((word >= RSV_ACQ_FIRST) && (word <= RSV_ACQ_LAST)) begin
          return 1'b1;
        end
        if ((word >= REG_CNT_BASE) && (word < REG_CNT_BASE + AXIL_ADDR_W'(4 * COUNTERS))) begin
          return 1'b1;
        end
        return 1'b0;
      end
    endcase
  endfunction

  function automatic logic [ITER_W-1:0] clamp_iter(input logic [ITER_W-1:0] value);
    if (value == '0) begin
      return ITER_W'(1);
    end else if (value > ITER_W'(MAX_ITER)) begin
      return ITER_W'(MAX_ITER);
    end
    return value;
  endfunction

  logic  [AXIL_DATA_W-1:0] ctrl_read;
  logic  [AXIL_DATA_W-1:0] ctrl_merged;
  logic  [AXIL_DATA_W-1:0] loop_read;

  // Only the low bits of each merged word are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [AXIL_DATA_W-1:0] fm_merged;
  logic  [AXIL_DATA_W-1:0] loop_merged;
  logic  [AXIL_DATA_W-1:0] lock_merged;
  logic  [AXIL_DATA_W-1:0] los_merged;
  logic  [AXIL_DATA_W-1:0] acq_detect_merged;
  logic  [AXIL_DATA_W-1:0] acq_sync_merged;
  logic  [AXIL_ADDR_W-1:0] cnt_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    wr_known;
  logic                    fm_refused;
  logic                    wr_ctrl;
  logic                    wr_fm;
  mode_t                   fm_candidate;
  logic  [AXIL_DATA_W-1:0] fm_read;

  assign ctrl_read = {20'd0, iter_max_r, 3'd0, es_en_r, fm_en_r, ft_en_r, i_srst, enable_r};
  assign loop_read = {20'd0, loop_ki_r, 4'd0, loop_kp_r};

  assign ctrl_merged = merge(ctrl_read, i_wr_data, i_wr_strb);
  assign fm_merged = merge(fm_read, i_wr_data, i_wr_strb);
  assign fm_read = {21'd0, fm_mode_r.count_minus1, fm_mode_r.rate, fm_mode_r.m_code};

  // Header bit order, M in the low bits
  assign fm_candidate.m_code = m_code_e'(fm_merged[FM_M_LSB+:2]);
  assign fm_candidate.rate = rate_e'(fm_merged[FM_RATE_LSB+:2]);
  assign fm_candidate.count_minus1 = fm_merged[FM_COUNT_LSB+:CW_COUNT_W];
  assign loop_merged = merge(loop_read, i_wr_data, i_wr_strb);
  assign lock_merged = merge({16'd0, lock_thr_r}, i_wr_data, i_wr_strb);
  assign los_read = {20'd0, los_level_r, los_syms_r};
  assign los_merged = merge(los_read, i_wr_data, i_wr_strb);
  assign acq_detect_read = {8'd0, det_bg_mul_r, 4'd0, det_min_r};
  assign acq_sync_read = {6'd0, sync_window_r, sync_bg_mul_r, sync_floor_r};
  assign acq_detect_merged = merge(acq_detect_read, i_wr_data, i_wr_strb);
  assign acq_sync_merged = merge(acq_sync_read, i_wr_data, i_wr_strb);
  assign fm_refused   = (M_128_REFUSED && (fm_candidate.m_code == M_128)) || (fm_candidate.rate == RATE_RSV);

  assign wr_ctrl = i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_CTRL[AXIL_ADDR_W-1:2]);
  assign wr_fm = i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_FM_MODE[AXIL_ADDR_W-1:2]);

  assign o_srst_start = wr_ctrl && i_wr_strb[0] && i_wr_data[CTRL_SOFT_RESET];
  assign o_cnt_clear  = i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_CNT_CLEAR[AXIL_ADDR_W-1:2])
                        && i_wr_strb[0] && i_wr_data[0];

  logic arm_write;
  assign arm_write = i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_FT_ARM[AXIL_ADDR_W-1:2])
                     && i_wr_strb[0] && i_wr_data[0];

  assign wr_known = address_known(i_wr_addr[AXIL_ADDR_W-1:2]);
  assign o_wr_err = !wr_known || (wr_fm && fm_refused);

  // ---------------------------------------------------------------------------
  // Register update
  // ---------------------------------------------------------------------------
  logic [ERR_W-1:0] error_set;
  logic [ERR_W-1:0] error_clear;

  always_comb begin
    error_set                   = '0;
    error_set[ERR_FM_REFUSED]   = wr_fm && fm_refused;
    error_set[ERR_REC_OVERFLOW] = i_rec_overflow;
    error_clear                 = '0;
    if (i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_ERROR[AXIL_ADDR_W-1:2]) && i_wr_strb[0]) begin
      error_clear = i_wr_data[ERR_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= 1'b0;
      ft_en_r       <= FT_ONLY;
      fm_en_r       <= 1'b0;
      es_en_r       <= 1'b0;
      iter_max_r    <= ITER_W'(MAX_ITER);
      error_r       <= '0;
      ft_rate_r     <= FT_RATE_RESET;
      ft_phase_r    <= '0;
      ft_start_r    <= '0;
      armed_rate_r  <= FT_RATE_RESET;
      armed_phase_r <= '0;
      armed_start_r <= '0;
      arm_r         <= 1'b0;
      arm_late_r    <= 1'b0;
      arm_pending_r <= 1'b0;
      fm_mode_r     <= FM_MODE_RESET;
      loop_kp_r     <= LOOP_KP_RESET;
      loop_ki_r     <= LOOP_KI_RESET;
      lock_thr_r    <= LOCK_THR_RESET;
      los_syms_r    <= LOS_SYMS_RESET;
      los_level_r   <= LOS_LEVEL_RESET;
      det_min_r     <= ACQ_DET_MIN_RESET;
      det_bg_mul_r  <= ACQ_DET_BG_MUL_RESET;
      sync_floor_r  <= ACQ_SYNC_FLOOR_RESET;
      sync_bg_mul_r <= ACQ_SYNC_BG_MUL_RESET;
      sync_window_r <= ACQ_SYNC_WIN_RESET;
    end else begin
      // Control
      if (wr_ctrl) begin
        enable_r   <= ctrl_merged[CTRL_ENABLE];
        ft_en_r    <= FT_ONLY || ctrl_merged[CTRL_FT_EN];
        fm_en_r    <= ctrl_merged[CTRL_FM_EN];
        es_en_r    <= ctrl_merged[CTRL_ES_EN];
        iter_max_r <= clamp_iter(ctrl_merged[CTRL_ITER_LSB+:ITER_W]);
      end

      error_r <= (error_r & ~error_clear) | error_set;

      // Forced timing
      if (i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_FT_RATE[AXIL_ADDR_W-1:2])) begin
        ft_rate_r <= merge(ft_rate_r, i_wr_data, i_wr_strb);
      end
      if (i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_FT_PHASE[AXIL_ADDR_W-1:2])) begin
        ft_phase_r <= merge(ft_phase_r, i_wr_data, i_wr_strb);
      end
      if (i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_FT_START[AXIL_ADDR_W-1:2])) begin
        ft_start_r <= merge(ft_start_r, i_wr_data, i_wr_strb);
      end

      // Arm
      // The armed copies hold still while a start is pending, because cpd_track
      // may read them at any time up to the start.
      arm_r      <= arm_write && !i_srst;
      arm_late_r <= arm_r;
      if (arm_write && !i_srst) begin
        armed_rate_r  <= ft_rate_r;
        armed_phase_r <= ft_phase_r;
        armed_start_r <= ft_start_r;
      end

      // A frame pulse in the two cycles after an arm pulse comes from the start
      // that cpd_track fired before taking the new arm, which stays pending.
      if (i_srst || !ft_en_r) begin
        arm_pending_r <= 1'b0;
      end else if (arm_write) begin
        arm_pending_r <= 1'b1;
      end else if (i_frame_start && !arm_r && !arm_late_r) begin
        arm_pending_r <= 1'b0;
      end

      // Forced mode
      if (wr_fm && !fm_refused) begin
        fm_mode_r <= fm_candidate;
      end

      // Tracking loop
      if (i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_LOOP_GAIN[AXIL_ADDR_W-1:2])) begin
        loop_kp_r <= loop_merged[0+:LOOP_SHIFT_W];
        loop_ki_r <= loop_merged[LOOP_KI_LSB+:LOOP_SHIFT_W];
      end
      if (i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_LOCK_THR[AXIL_ADDR_W-1:2])) begin
        lock_thr_r <= lock_merged[LOCK_THR_W-1:0];
      end
      if (i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_LOS[AXIL_ADDR_W-1:2])) begin
        los_syms_r  <= los_merged[LOS_SYMS_W-1:0];
        los_level_r <= los_merged[LOS_LEVEL_LSB+:LOS_LEVEL_W];
      end

      // Acquisition
      if (i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_ACQ_DETECT[AXIL_ADDR_W-1:2])) begin
        det_min_r    <= acq_detect_merged[0+:ACQ_DET_MIN_W];
        det_bg_mul_r <= acq_detect_merged[ACQ_DET_BG_MUL_LSB+:ACQ_MUL_W];
      end
      if (i_wr_en && (i_wr_addr[AXIL_ADDR_W-1:2] == REG_ACQ_SYNC[AXIL_ADDR_W-1:2])) begin
        sync_floor_r  <= acq_sync_merged[0+:ACQ_MUL_W];
        sync_bg_mul_r <= acq_sync_merged[ACQ_SYNC_BG_MUL_LSB+:ACQ_MUL_W];
        sync_window_r <= acq_sync_merged[ACQ_SYNC_WIN_LSB+:ACQ_SYNC_WIN_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------

  logic [AXIL_DATA_W-1:0] status_read;
  logic [AXIL_DATA_W-1:0] version_read;
  logic [AXIL_ADDR_W-1:0] rd_word;

  always_comb begin
    status_read = '0;
    status_read[2:0] = i_state;
    status_read[STAT_LOCK] = i_lock;
    status_read[STAT_ARM_PENDING] = arm_pending_r;
    status_read[STAT_SRST_ACTIVE] = i_srst;
    status_read[STAT_OUT_BUSY] = i_out_busy;
    for (int h = 0; h < HALF_BUFFERS; h++) begin
      status_read[STAT_HB_LSB+2*h+:2] = i_hb_state[h];
    end
    status_read[STAT_QUEUE_LSB+:QUEUE_LEVEL_W] = i_queue_level;
  end

  assign version_read = {MAX_M_VALUE, 7'd0, 1'(EN_ACQ != 0), VERSION_MAJOR, VERSION_MINOR};
  assign rd_word      = {i_rd_addr[AXIL_ADDR_W-1:2], 2'b00};
  assign cnt_offset   = rd_word - REG_CNT_BASE;

  always_comb begin
    o_rd_data = '0;
    o_rd_err  = !address_known(i_rd_addr[AXIL_ADDR_W-1:2]);
    case (rd_word)
      REG_ID:         o_rd_data = ID_VALUE;
      REG_VERSION:    o_rd_data = version_read;
      REG_CTRL:       o_rd_data = ctrl_read;
      REG_ERROR:      o_rd_data = {{(AXIL_DATA_W - ERR_W) {1'b0}}, error_r};
      REG_FT_RATE:    o_rd_data = ft_rate_r;
      REG_FT_PHASE:   o_rd_data = ft_phase_r;
      REG_FT_START:   o_rd_data = ft_start_r;
      REG_FM_MODE:    o_rd_data = fm_read;
      REG_LOOP_GAIN:  o_rd_data = loop_read;
      REG_LOCK_THR:   o_rd_data = {16'd0, lock_thr_r};
      REG_LOS:        o_rd_data = los_read;
      REG_ACQ_DETECT: o_rd_data = acq_detect_read;
      REG_ACQ_SYNC:   o_rd_data = acq_sync_read;
      REG_STATUS:     o_rd_data = status_read;
      REG_TIMEBASE:   o_rd_data = i_timebase;
      REG_BURST_NUM:  o_rd_data = {16'd0, i_burst_num};
      default: begin
        if ((rd_word >= REG_CNT_BASE) && (rd_word < REG_CNT_BASE + AXIL_ADDR_W'(4 * COUNTERS))) begin
          o_rd_data = i_count[cnt_offset[AXIL_ADDR_W-1:2]];
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_enable   = enable_r;
  assign o_ft_en    = ft_en_r;
  assign o_fm_en    = fm_en_r;
  assign o_fm_mode  = fm_mode_r;
  assign o_es_en    = es_en_r;
  assign o_iter_max = iter_max_r;
  assign o_ft_rate  = armed_rate_r;
  assign o_ft_phase = armed_phase_r;
  assign o_ft_start = armed_start_r;
  assign o_ft_arm   = arm_r;
  assign o_loop_kp  = loop_kp_r;
  assign o_loop_ki  = loop_ki_r;
  assign o_lock_thr = lock_thr_r;
  assign o_los_syms = los_syms_r;
  assign o_los_level = los_level_r;
  assign o_det_min = det_min_r;
  assign o_det_bg_mul = det_bg_mul_r;
  assign o_sync_floor = sync_floor_r;
  assign o_sync_bg_mul = sync_bg_mul_r;
  assign o_sync_window = sync_window_r;

  logic unused_bus;
  assign unused_bus = ^{i_rd_en, i_wr_addr[1:0], i_rd_addr[1:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_iter_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (iter_max_r >= ITER_W'(1)) && (iter_max_r <= ITER_W'(MAX_ITER)));
  a_fm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(M_128_REFUSED && (fm_mode_r.m_code == M_128)) && (fm_mode_r.rate != RATE_RSV));
  if (FT_ONLY) begin : g_ft_only
    a_ft_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ft_en_r);
  end
  a_armed_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !arm_r |-> $stable(armed_start_r));
`endif

endmodule
