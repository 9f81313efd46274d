// =============================================================================
// cpd_fpc_regs.sv : fine-pointing controller registers and loop sets
// =============================================================================

module cpd_fpc_regs
  import cpd_fpc_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // register bus
    input  logic                                       i_wr_en,
    input  logic       [  FPC_ADDR_W-1:0]              i_wr_addr,
    input  logic       [  FPC_DATA_W-1:0]              i_wr_data,
    input  logic       [FPC_DATA_W/8-1:0]              i_wr_strb,
    output logic                                       o_wr_err,
    input  logic                                       i_rd_en,
    input  logic       [  FPC_ADDR_W-1:0]              i_rd_addr,
    output logic       [  FPC_DATA_W-1:0]              o_rd_data,
    output logic                                       o_rd_err,
    // loop sets
    output fpc_cfg_t                                   o_cfg,
    output logic                                       o_pend_valid,
    output logic       [       SPU_W-1:0]              o_pend_spu,
    output logic       [   TICK_TO_W-1:0]              o_pend_tick_to,
    input  logic                                       i_take_set,
    // mode requests and open-loop drive
    output logic                                       o_req_valid,
    output fpc_mode_e                                  o_req_mode,
    input  logic                                       i_req_taken,
    output logic       [    NUM_AXES-1:0][DRIVE_W-1:0] o_open,
    input  fpc_mode_e                                  i_mode,
    input  logic                                       i_hold_los,
    // soft reset
    output logic                                       o_srst_hold,
    output logic                                       o_srst_clear,
    input  logic                                       i_busy,
    // events and results
    input  fpc_event_t                                 i_events,
    input  fpc_cent_t                                  i_cent,
    input  logic                                       i_drive_valid,
    input  fpc_drive_t                                 i_drive,
    output logic                                       o_irq
);

  // ---------------------------------------------------------------------------
  // Address regions
  // ---------------------------------------------------------------------------
  // Each region is a word array indexed straight from the address bits, so
  // the read mux is a balanced tree with no comparators in front of it.
  localparam int CTL_WORDS = 32;
  localparam int LOOP_WORDS = 32;
  localparam int COEF_WORDS = 64;
  localparam int CTL_IDX_W = $clog2(CTL_WORDS);
  localparam int LOOP_IDX_W = $clog2(LOOP_WORDS);
  localparam int COEF_IDX_W = $clog2(COEF_WORDS);
  localparam int WORD_W = FPC_ADDR_W - 2;

  localparam logic [WORD_W-1:0] CTL_REGION = FREG_ID[FPC_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] LOOP_REGION = FREG_SPU[FPC_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] COEF_REGION = FREG_COEF_BASE[FPC_ADDR_W-1:2];

  // Control and status words
  localparam logic [CTL_IDX_W-1:0] C_ID = FREG_ID[6:2];
  localparam logic [CTL_IDX_W-1:0] C_VERSION = FREG_VERSION[6:2];
  localparam logic [CTL_IDX_W-1:0] C_CTRL = FREG_CTRL[6:2];
  localparam logic [CTL_IDX_W-1:0] C_MODE = FREG_MODE[6:2];
  localparam logic [CTL_IDX_W-1:0] C_STATUS = FREG_STATUS[6:2];
  localparam logic [CTL_IDX_W-1:0] C_IRQ_MASK = FREG_IRQ_MASK[6:2];
  localparam logic [CTL_IDX_W-1:0] C_OPEN_X = FREG_OPEN_X[6:2];
  localparam logic [CTL_IDX_W-1:0] C_OPEN_Y = FREG_OPEN_Y[6:2];
  localparam logic [CTL_IDX_W-1:0] C_LAST_ERR = FREG_LAST_ERR[6:2];
  localparam logic [CTL_IDX_W-1:0] C_LAST_SIGMA = FREG_LAST_SIGMA[6:2];
  localparam logic [CTL_IDX_W-1:0] C_LAST_DRIVE = FREG_LAST_DRIVE[6:2];
  localparam logic [CTL_IDX_W-1:0] C_CNT = FREG_CNT_BASE[6:2];
  localparam logic [CTL_IDX_W-1:0] C_STAT_MSX = FREG_STAT_MSX[6:2];
  localparam logic [CTL_IDX_W-1:0] C_STAT_MSY = FREG_STAT_MSY[6:2];
  localparam logic [CTL_IDX_W-1:0] C_STAT_SEQ = FREG_STAT_SEQ[6:2];

  // Loop set words
  localparam int L_SPU = int'(FREG_SPU[6:2]);
  localparam int L_TICK_TO = int'(FREG_TICK_TO[6:2]);
  localparam int L_DARK_A = int'(FREG_DARK_A[6:2]);
  localparam int L_SIG_MIN = int'(FREG_SIG_MIN[6:2]);
  localparam int L_ACQ_THR = int'(FREG_ACQ_THR[6:2]);
  localparam int L_SETPOINT = int'(FREG_SETPOINT[6:2]);
  localparam int L_MAT00 = int'(FREG_MAT00[6:2]);
  localparam int L_INT_DB = int'(FREG_INT_DB[6:2]);
  localparam int L_OUT_CFG = int'(FREG_OUT_CFG[6:2]);
  localparam int L_LIMIT_X = int'(FREG_LIMIT_X[6:2]);
  localparam int L_SLEW = int'(FREG_SLEW[6:2]);
  localparam int L_PARK = int'(FREG_PARK[6:2]);
  localparam int L_SCAN_CTR = int'(FREG_SCAN_CTR[6:2]);
  localparam int L_SCAN_CFG = int'(FREG_SCAN_CFG[6:2]);
  localparam int L_DWELL_ACQ = int'(FREG_DWELL_ACQ[6:2]);
  localparam int L_LOS_HOLD = int'(FREG_LOS_HOLD[6:2]);
  localparam int L_SECT_X = int'(FREG_SECT_X[6:2]);

  // Field positions
  localparam int OUT_DAC_OFFSET = 0;
  localparam int OUT_OFF_K = 8;
  localparam int OUT_OFF_DEC = 12;
  localparam int OUT_TLM_DEC = 16;
  localparam int OUT_TLM_EN = 20;
  localparam int OUT_STAT_W = 24;
  localparam int SCAN_RINGS_LSB = 16;
  localparam int SCAN_RESTART = 24;
  localparam int HOLD_TO_SCAN = 25;
  localparam int ACQ_N_LSB = 16;
  localparam int HOLD_MAX_LSB = 16;
  localparam int SECT_STRIDE = 8;
  localparam int SECT_BYPASS = 3;
  localparam int SECT_INTEG = 4;
  localparam int COEF_PER_SECT_W = 3;
  localparam int MODE_PENDING = 4;
  localparam int MODE_HOLD_LOS = 5;

  // Mapped words of each region
  localparam logic [CTL_WORDS-1:0] CTL_MAPPED = 32'h71FF_07FF;
  localparam logic [LOOP_WORDS-1:0] LOOP_MAPPED = 32'h01FF_FFFF;
  localparam logic [COEF_WORDS-1:0] COEF_MAPPED = {NUM_AXES * NUM_SECTIONS{8'h1F}};

  // ---------------------------------------------------------------------------
  // Loop set images
  // ---------------------------------------------------------------------------
  // A register image holds only the fields of its own words, and the bits
  // outside the fields read zero, so each conversion leaves bits unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [COEF_W-1:0] coef_get(input fpc_coef_t coef, input int c);
    case (c)
      0:       return coef.b0;
      1:       return coef.b1;
      2:       return coef.b2;
      3:       return coef.a1;
      default: return coef.a2;
    endcase
  endfunction

  function automatic logic [LOOP_WORDS-1:0][FPC_DATA_W-1:0] loop_image(input fpc_cfg_t cfg);
    logic [LOOP_WORDS-1:0][FPC_DATA_W-1:0] image;
    image                           = '0;
    image[L_SPU][SPU_W-1:0]         = cfg.spu;
    image[L_TICK_TO][TICK_TO_W-1:0] = cfg.tick_to;
    for (int q = 0; q < 4; q++) begin
      image[L_DARK_A+q][SUM_W-1:0] = cfg.dark[q];
    end
    image[L_SIG_MIN][SIGMA_W-1:0] = cfg.sig_min;
    image[L_ACQ_THR][SIGMA_W-1:0] = cfg.acq_thr;
    image[L_SETPOINT]             = cfg.setpoint;
    for (int r = 0; r < NUM_AXES; r++) begin
      for (int c = 0; c < NUM_AXES; c++) begin
        image[L_MAT00+NUM_AXES*r+c][COEF_W-1:0] = cfg.matrix[r][c];
      end
    end
    image[L_INT_DB][DB_W-1:0]                = cfg.int_db;
    image[L_OUT_CFG][OUT_DAC_OFFSET]         = cfg.dac_offset;
    image[L_OUT_CFG][OUT_OFF_K+:OFF_K_W]     = cfg.off_k;
    image[L_OUT_CFG][OUT_OFF_DEC+:OFF_DEC_W] = cfg.off_dec;
    image[L_OUT_CFG][OUT_TLM_DEC+:TLM_DEC_W] = cfg.tlm_dec;
    image[L_OUT_CFG][OUT_TLM_EN]             = cfg.tlm_en;
    image[L_OUT_CFG][OUT_STAT_W+:STAT_W_W]   = cfg.stat_w;
    for (int a = 0; a < NUM_AXES; a++) begin
      image[L_LIMIT_X+a] = {cfg.limit[a].hi, cfg.limit[a].lo};
    end
    image[L_SLEW][SLEW_W-1:0]                   = cfg.slew;
    image[L_PARK]                               = cfg.park;
    image[L_SCAN_CTR]                           = cfg.scan_center;
    image[L_SCAN_CFG][STEP_W-1:0]               = cfg.scan_step;
    image[L_SCAN_CFG][SCAN_RINGS_LSB+:RINGS_W]  = cfg.scan_rings;
    image[L_SCAN_CFG][SCAN_RESTART]             = cfg.scan_restart;
    image[L_SCAN_CFG][HOLD_TO_SCAN]             = cfg.hold_to_scan;
    image[L_DWELL_ACQ][DWELL_W-1:0]             = cfg.scan_dwell;
    image[L_DWELL_ACQ][ACQ_N_LSB+:ACQ_N_W]      = cfg.acq_n;
    image[L_LOS_HOLD][LOS_N_W-1:0]              = cfg.los_n;
    image[L_LOS_HOLD][HOLD_MAX_LSB+:HOLD_MAX_W] = cfg.hold_max;
    for (int a = 0; a < NUM_AXES; a++) begin
      for (int s = 0; s < NUM_SECTIONS; s++) begin
        image[L_SECT_X+a][SECT_STRIDE*s+:SHIFT_W]    = cfg.sect[a][s].shift;
        image[L_SECT_X+a][SECT_STRIDE*s+SECT_BYPASS] = cfg.sect[a][s].bypass;
        image[L_SECT_X+a][SECT_STRIDE*s+SECT_INTEG]  = cfg.sect[a][s].integ;
      end
    end
    return image;
  endfunction

  function automatic logic [COEF_WORDS-1:0][FPC_DATA_W-1:0] coef_image(input fpc_cfg_t cfg);
    logic [COEF_WORDS-1:0][FPC_DATA_W-1:0] image;
    image = '0;
    for (int a = 0; a < NUM_AXES; a++) begin
      for (int s = 0; s < NUM_SECTIONS; s++) begin
        for (int c = 0; c < NUM_COEFS; c++) begin
          image[((a*NUM_SECTIONS+s)<<COEF_PER_SECT_W)+c][COEF_W-1:0] = coef_get(cfg.coef[a][s], c);
        end
      end
    end
    return image;
  endfunction

  function automatic fpc_cfg_t image_cfg(input logic [LOOP_WORDS-1:0][FPC_DATA_W-1:0] image,
                                         input logic [COEF_WORDS-1:0][FPC_DATA_W-1:0] coef);
    fpc_cfg_t cfg;
    cfg.spu     = image[L_SPU][SPU_W-1:0];
    cfg.tick_to = image[L_TICK_TO][TICK_TO_W-1:0];
    for (int q = 0; q < 4; q++) begin
      cfg.dark[q] = image[L_DARK_A+q][SUM_W-1:0];
    end
    cfg.sig_min  = image[L_SIG_MIN][SIGMA_W-1:0];
    cfg.acq_thr  = image[L_ACQ_THR][SIGMA_W-1:0];
    cfg.setpoint = image[L_SETPOINT];
    for (int r = 0; r < NUM_AXES; r++) begin
      for (int c = 0; c < NUM_AXES; c++) begin
        cfg.matrix[r][c] = image[L_MAT00+NUM_AXES*r+c][COEF_W-1:0];
      end
    end
    cfg.int_db     = image[L_INT_DB][DB_W-1:0];
    cfg.dac_offset = image[L_OUT_CFG][OUT_DAC_OFFSET];
    cfg.off_k      = image[L_OUT_CFG][OUT_OFF_K+:OFF_K_W];
    cfg.off_dec    = image[L_OUT_CFG][OUT_OFF_DEC+:OFF_DEC_W];
    cfg.tlm_dec    = image[L_OUT_CFG][OUT_TLM_DEC+:TLM_DEC_W];
    cfg.tlm_en     = image[L_OUT_CFG][OUT_TLM_EN];
    cfg.stat_w     = image[L_OUT_CFG][OUT_STAT_W+:STAT_W_W];
    for (int a = 0; a < NUM_AXES; a++) begin
      {cfg.limit[a].hi, cfg.limit[a].lo} = image[L_LIMIT_X+a];
    end
    cfg.slew         = image[L_SLEW][SLEW_W-1:0];
    cfg.park         = image[L_PARK];
    cfg.scan_center  = image[L_SCAN_CTR];
    cfg.scan_step    = image[L_SCAN_CFG][STEP_W-1:0];
    cfg.scan_rings   = image[L_SCAN_CFG][SCAN_RINGS_LSB+:RINGS_W];
    cfg.scan_restart = image[L_SCAN_CFG][SCAN_RESTART];
    cfg.hold_to_scan = image[L_SCAN_CFG][HOLD_TO_SCAN];
    cfg.scan_dwell   = image[L_DWELL_ACQ][DWELL_W-1:0];
    cfg.acq_n        = image[L_DWELL_ACQ][ACQ_N_LSB+:ACQ_N_W];
    cfg.los_n        = image[L_LOS_HOLD][LOS_N_W-1:0];
    cfg.hold_max     = image[L_LOS_HOLD][HOLD_MAX_LSB+:HOLD_MAX_W];
    for (int a = 0; a < NUM_AXES; a++) begin
      for (int s = 0; s < NUM_SECTIONS; s++) begin
        cfg.sect[a][s].shift  = image[L_SECT_X+a][SECT_STRIDE*s+:SHIFT_W];
        cfg.sect[a][s].bypass = image[L_SECT_X+a][SECT_STRIDE*s+SECT_BYPASS];
        cfg.sect[a][s].integ  = image[L_SECT_X+a][SECT_STRIDE*s+SECT_INTEG];
      end
    end
    for (int a = 0; a < NUM_AXES; a++) begin
      for (int s = 0; s < NUM_SECTIONS; s++) begin
        cfg.coef[a][s].b0 = coef[((a*NUM_SECTIONS+s)<<COEF_PER_SECT_W)+0][COEF_W-1:0];
        cfg.coef[a][s].b1 = coef[((a*NUM_SECTIONS+s)<<COEF_PER_SECT_W)+1][COEF_W-1:0];
        cfg.coef[a][s].b2 = coef[((a*NUM_SECTIONS+s)<<COEF_PER_SECT_W)+2][COEF_W-1:0];
        cfg.coef[a][s].a1 = coef[((a*NUM_SECTIONS+s)<<COEF_PER_SECT_W)+3][COEF_W-1:0];
        cfg.coef[a][s].a2 = coef[((a*NUM_SECTIONS+s)<<COEF_PER_SECT_W)+4][COEF_W-1:0];
      end
    end
    return cfg;
  endfunction

  // Reset words, as the register map lists them
  function automatic logic [LOOP_WORDS-1:0][FPC_DATA_W-1:0] loop_reset_image();
    logic [LOOP_WORDS-1:0][FPC_DATA_W-1:0] image;
    image              = '0;
    image[L_TICK_TO]   = 32'h0001_0000;
    image[L_SIG_MIN]   = 32'h0000_0010;
    image[L_ACQ_THR]   = 32'h0000_0100;
    image[L_LIMIT_X]   = 32'h7FFF_8000;
    image[L_LIMIT_X+1] = 32'h7FFF_8000;
    image[L_SLEW]      = 32'h0000_FFFF;
    image[L_DWELL_ACQ] = 32'h0001_0001;
    image[L_LOS_HOLD]  = 32'h0000_0001;
    image[L_SECT_X]    = 32'h0808_0808;
    image[L_SECT_X+1]  = 32'h0808_0808;
    return image;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam fpc_cfg_t CFG_RESET = image_cfg(loop_reset_image(), '0);

  function automatic logic [FPC_DATA_W-1:0] merge(input logic [FPC_DATA_W-1:0] old_value,
                                                  input logic [FPC_DATA_W-1:0] new_value,
                                                  input logic [FPC_DATA_W/8-1:0] strb);
    logic [FPC_DATA_W-1:0] result;
    for (int b = 0; b < FPC_DATA_W / 8; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  fpc_cfg_t                                     shadow_r;
  fpc_cfg_t                                     shadow_nxt;
  fpc_cfg_t                                     pending_r;
  fpc_cfg_t                                     active_r;
  logic                                         pend_valid_r;
  logic                                         req_valid_r;
  fpc_mode_e                                    req_mode_r;
  logic      [    NUM_AXES-1:0][   DRIVE_W-1:0] open_r;
  logic      [STATUS_W1C_W-1:0]                 status_r;
  logic      [STATUS_W1C_W-1:0]                 irq_mask_r;
  logic                                         irq_r;
  logic                                         srst_hold_r;
  logic      [    NUM_AXES-1:0][   RATIO_W-1:0] last_err_r;
  logic      [     SIGMA_W-1:0]                 last_sigma_r;
  logic      [    NUM_AXES-1:0][   DRIVE_W-1:0] last_drive_r;

  logic      [NUM_COUNTERS-1:0][     CNT_W-1:0] count;
  logic      [    NUM_AXES-1:0][FPC_DATA_W-1:0] mean_square;
  logic      [  FPC_DATA_W-1:0]                 stat_seq;

  logic      [  LOOP_WORDS-1:0][FPC_DATA_W-1:0] shadow_loop;
  logic      [  COEF_WORDS-1:0][FPC_DATA_W-1:0] shadow_coef;
  logic      [  LOOP_WORDS-1:0][FPC_DATA_W-1:0] written_loop;
  logic      [  COEF_WORDS-1:0][FPC_DATA_W-1:0] written_coef;

  assign shadow_loop = loop_image(shadow_r);
  assign shadow_coef = coef_image(shadow_r);

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  logic [    WORD_W-1:0] wr_word;
  logic                  wr_ctl;
  logic                  wr_loop;
  logic                  wr_coef;
  logic [ CTL_IDX_W-1:0] wr_ctl_idx;
  logic [LOOP_IDX_W-1:0] wr_loop_idx;
  logic [COEF_IDX_W-1:0] wr_coef_idx;
  logic                  wr_mapped;
  logic                  wr_byte0;
  logic                  commit_write;
  logic                  commit_accept;
  logic                  commit_refuse;
  logic                  srst_write;
  logic                  cnt_clear;
  logic                  mode_write;
  logic                  mode_legal;
  logic                  take;

  assign wr_word = i_wr_addr[FPC_ADDR_W-1:2];
  assign wr_ctl_idx = wr_word[CTL_IDX_W-1:0];
  assign wr_loop_idx = wr_word[LOOP_IDX_W-1:0];
  assign wr_coef_idx = wr_word[COEF_IDX_W-1:0];
  assign wr_ctl = (wr_word >> CTL_IDX_W) == (CTL_REGION >> CTL_IDX_W);
  assign wr_loop = (wr_word >> LOOP_IDX_W) == (LOOP_REGION >> LOOP_IDX_W);
  assign wr_coef = (wr_word >> COEF_IDX_W) == (COEF_REGION >> COEF_IDX_W);
  assign wr_mapped   = (wr_ctl && CTL_MAPPED[wr_ctl_idx])
                     || (wr_loop && LOOP_MAPPED[wr_loop_idx])
                     || (wr_coef && COEF_MAPPED[wr_coef_idx]);
  assign wr_byte0 = i_wr_en && wr_ctl && i_wr_strb[0];

  // Action bits
  assign commit_write = wr_byte0 && (wr_ctl_idx == C_CTRL) && i_wr_data[FCTRL_COMMIT];
  assign srst_write = wr_byte0 && (wr_ctl_idx == C_CTRL) && i_wr_data[FCTRL_SRST];
  assign cnt_clear = wr_byte0 && (wr_ctl_idx == C_CTRL) && i_wr_data[FCTRL_CNT_CLR];
  assign commit_accept = commit_write && !pend_valid_r;
  assign commit_refuse = commit_write && pend_valid_r;
  assign take = i_take_set && pend_valid_r;

  // Mode request, with the code checked only when its byte is written
  assign mode_write = wr_byte0 && (wr_ctl_idx == C_MODE);
  assign mode_legal = i_wr_data[2:0] <= MODE_HOLD;

  assign o_wr_err = !wr_mapped || (mode_write && !mode_legal);

  // ---------------------------------------------------------------------------
  // Shadow set
  // ---------------------------------------------------------------------------
  // Every word has its own merge, so the old value needs no mux on the write
  // address. The floors of TICK_TO and SIG_MIN apply to the merged word.
  always_comb begin
    written_loop = shadow_loop;
    for (int k = 0; k < LOOP_WORDS; k++) begin
      if (i_wr_en && wr_loop && (wr_loop_idx == LOOP_IDX_W'(k))) begin
        written_loop[k] = merge(shadow_loop[k], i_wr_data, i_wr_strb);
      end
    end
    if (written_loop[L_TICK_TO][TICK_TO_W-1:0] < TICK_TO_W'(TICK_TO_MIN)) begin
      written_loop[L_TICK_TO] = FPC_DATA_W'(TICK_TO_MIN);
    end
    if (written_loop[L_SIG_MIN][SIGMA_W-1:0] < SIGMA_W'(SIG_MIN_MIN)) begin
      written_loop[L_SIG_MIN] = FPC_DATA_W'(SIG_MIN_MIN);
    end

    written_coef = shadow_coef;
    for (int k = 0; k < COEF_WORDS; k++) begin
      if (i_wr_en && wr_coef && (wr_coef_idx == COEF_IDX_W'(k))) begin
        written_coef[k] = merge(shadow_coef[k], i_wr_data, i_wr_strb);
      end
    end

    shadow_nxt = image_cfg(written_loop, written_coef);
  end

  // ---------------------------------------------------------------------------
  // Pending and active sets
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r     <= CFG_RESET;
      pending_r    <= CFG_RESET;
      active_r     <= CFG_RESET;
      pend_valid_r <= 1'b0;
    end else begin
      shadow_r <= shadow_nxt;
      if (commit_accept) begin
        pending_r    <= shadow_r;
        pend_valid_r <= 1'b1;
      end else if (take) begin
        pend_valid_r <= 1'b0;
      end
      if (take) begin
        active_r <= pending_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  logic [STATUS_W1C_W-1:0] status_set;
  logic [STATUS_W1C_W-1:0] status_clear;
  logic [     DRIVE_W-1:0] open_x_merged;
  logic [     DRIVE_W-1:0] open_y_merged;

  always_comb begin
    status_set                     = '0;
    status_set[FST_ACQ]            = i_events.acq;
    status_set[FST_LOS]            = i_events.los;
    status_set[FST_SCAN_FAIL]      = i_events.scan_fail;
    status_set[FST_OVERRUN]        = i_events.overrun;
    status_set[FST_TLM_DROP]       = i_events.tlm_drop;
    status_set[FST_LIMIT]          = i_events.limit;
    status_set[FST_COMMIT_DONE]    = take;
    status_set[FST_COMMIT_REFUSED] = commit_refuse;
  end

  assign status_clear  = (wr_byte0 && (wr_ctl_idx == C_STATUS)) ? i_wr_data[STATUS_W1C_W-1:0] : '0;
  assign open_x_merged = DRIVE_W'(merge(FPC_DATA_W'(open_r[0]), i_wr_data, i_wr_strb));
  assign open_y_merged = DRIVE_W'(merge(FPC_DATA_W'(open_r[1]), i_wr_data, i_wr_strb));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_mode_r  <= MODE_IDLE;
      open_r      <= '0;
      status_r    <= '0;
      irq_mask_r  <= '0;
      irq_r       <= 1'b0;
      srst_hold_r <= 1'b0;
    end else begin
      // Mode request
      // A request written in the cycle it is taken, or in the last cycle of a
      // soft reset, stays pending for the next tick.
      if (mode_write && mode_legal) begin
        req_valid_r <= 1'b1;
        req_mode_r  <= fpc_mode_e'(i_wr_data[2:0]);
      end else if (i_req_taken || o_srst_clear) begin
        req_valid_r <= 1'b0;
      end

      // Open-loop drive and mask
      if (i_wr_en && wr_ctl && (wr_ctl_idx == C_OPEN_X)) begin
        open_r[0] <= open_x_merged;
      end
      if (i_wr_en && wr_ctl && (wr_ctl_idx == C_OPEN_Y)) begin
        open_r[1] <= open_y_merged;
      end
      if (wr_byte0 && (wr_ctl_idx == C_IRQ_MASK)) begin
        irq_mask_r <= i_wr_data[STATUS_W1C_W-1:0];
      end

      // Status and interrupt
      status_r <= (status_r & ~status_clear) | status_set;
      irq_r    <= |(status_r & irq_mask_r);

      // Soft reset
      if (srst_write && !srst_hold_r) begin
        srst_hold_r <= 1'b1;
      end else if (o_srst_clear) begin
        srst_hold_r <= 1'b0;
      end
    end
  end

  assign o_srst_clear = srst_hold_r && !i_busy;

  // ---------------------------------------------------------------------------
  // Last tick
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_err_r   <= '0;
      last_sigma_r <= '0;
      last_drive_r <= '0;
    end else if (i_drive_valid) begin
      last_err_r   <= {i_cent.ey, i_cent.ex};
      last_sigma_r <= i_cent.sigma;
      last_drive_r <= i_drive.word;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and statistics
  // ---------------------------------------------------------------------------
  cpd_fpc_counters u_counters (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (cnt_clear),
      .i_events(i_events),
      .o_count (count)
  );

  cpd_fpc_stats u_stats (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (take || o_srst_clear),
      .i_stat_w     (active_r.stat_w),
      .i_valid      (i_drive_valid && i_drive.ran),
      .i_err        (i_drive.err),
      .o_mean_square(mean_square),
      .o_seq        (stat_seq)
  );

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  // The address comes straight from the AXI4-Lite port and the data are
  // sampled in the same cycle. Each region is a mux tree on its own index
  // bits, and a final 3-way select on the region decode follows it.
  logic [ CTL_WORDS-1:0][FPC_DATA_W-1:0] ctl_read;
  logic [    WORD_W-1:0]                 rd_word;
  logic [ CTL_IDX_W-1:0]                 rd_ctl_idx;
  logic [LOOP_IDX_W-1:0]                 rd_loop_idx;
  logic [COEF_IDX_W-1:0]                 rd_coef_idx;
  logic                                  rd_ctl;
  logic                                  rd_loop;
  logic                                  rd_coef;

  always_comb begin
    ctl_read                               = '0;
    ctl_read[C_ID]                         = FPC_ID_VALUE;
    ctl_read[C_VERSION]                    = FPC_VERSION_VALUE;
    ctl_read[C_CTRL][FCTRL_SRST]           = srst_hold_r;
    ctl_read[C_MODE][2:0]                  = i_mode;
    ctl_read[C_MODE][MODE_PENDING]         = req_valid_r;
    ctl_read[C_MODE][MODE_HOLD_LOS]        = i_hold_los;
    ctl_read[C_STATUS][STATUS_W1C_W-1:0]   = status_r;
    ctl_read[C_STATUS][FST_COMMIT_PENDING] = pend_valid_r;
    ctl_read[C_STATUS][FST_SRST_BUSY]      = srst_hold_r;
    ctl_read[C_IRQ_MASK][STATUS_W1C_W-1:0] = irq_mask_r;
    ctl_read[C_OPEN_X][DRIVE_W-1:0]        = open_r[0];
    ctl_read[C_OPEN_Y][DRIVE_W-1:0]        = open_r[1];
    ctl_read[C_LAST_ERR]                   = last_err_r;
    ctl_read[C_LAST_SIGMA][SIGMA_W-1:0]    = last_sigma_r;
    ctl_read[C_LAST_DRIVE]                 = last_drive_r;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      ctl_read[int'(C_CNT)+c] = count[c];
    end
    ctl_read[C_STAT_MSX] = mean_square[0];
    ctl_read[C_STAT_MSY] = mean_square[1];
    ctl_read[C_STAT_SEQ] = stat_seq;
  end

  assign rd_word     = i_rd_addr[FPC_ADDR_W-1:2];
  assign rd_ctl_idx  = rd_word[CTL_IDX_W-1:0];
  assign rd_loop_idx = rd_word[LOOP_IDX_W-1:0];
  assign rd_coef_idx = rd_word[COEF_IDX_W-1:0];
  assign rd_ctl      = (rd_word >> CTL_IDX_W) == (CTL_REGION >> CTL_IDX_W);
  assign rd_loop     = (rd_word >> LOOP_IDX_W) == (LOOP_REGION >> LOOP_IDX_W);
  assign rd_coef     = (rd_word >> COEF_IDX_W) == (COEF_REGION >> COEF_IDX_W);

  always_comb begin
    o_rd_data = '0;
    o_rd_err  = 1'b1;
    if (rd_ctl) begin
      o_rd_data = ctl_read[rd_ctl_idx];
      o_rd_err  = !CTL_MAPPED[rd_ctl_idx];
    end else if (rd_loop) begin
      o_rd_data = shadow_loop[rd_loop_idx];
      o_rd_err  = !LOOP_MAPPED[rd_loop_idx];
    end else if (rd_coef) begin
      o_rd_data = shadow_coef[rd_coef_idx];
      o_rd_err  = !COEF_MAPPED[rd_coef_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_cfg          = active_r;
  assign o_pend_valid   = pend_valid_r;
  assign o_pend_spu     = pending_r.spu;
  assign o_pend_tick_to = pending_r.tick_to;
  assign o_req_valid    = req_valid_r;
  assign o_req_mode     = req_mode_r;
  assign o_open         = open_r;
  assign o_srst_hold    = srst_hold_r;
  assign o_irq          = i_rst_n && irq_r;

  // Reads have no side effect, and the rest of the tick results reach the
  // counters through the events.
  logic unused_inputs;
  assign unused_inputs = ^{
    i_rd_en,
    i_wr_addr[1:0],
    i_rd_addr[1:0],
    i_cent.timeout,
    i_cent.dark,
    i_drive.over_hi,
    i_drive.under_lo
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Single-expression properties, so that SymbiYosys can prove them as written
  a_pending_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && pend_valid_r
  ) || (pending_r == $past(
      pending_r
  )));
  a_active_by_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && !take
  ) || (active_r == $past(
      active_r
  )));
  a_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_take_set || pend_valid_r);
  a_srst_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_srst_clear || (o_srst_hold && !i_busy));
  a_srst_clear_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && o_srst_clear
  ) || !o_srst_hold);
  a_srst_hold_until_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && o_srst_hold && !o_srst_clear
  ) || o_srst_hold);
  a_irq_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n
  ) || (o_irq == $past(
      |(status_r & irq_mask_r)
  )));
  a_tick_to_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_r.tick_to >= TICK_TO_W'(TICK_TO_MIN));
  a_sig_min_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_r.sig_min >= SIGMA_W'(SIG_MIN_MIN));
  a_no_irq_in_reset :
  assert property (@(posedge i_clk) i_rst_n || !o_irq);
`endif

endmodule
