// =============================================================================
// cpd_fpc_pkg.sv : fine-pointing controller types and register map
// =============================================================================

package cpd_fpc_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int FPC_ADDR_W = 12;
  localparam int FPC_DATA_W = 32;
  localparam int TLM_DATA_W = 64;

  localparam int SAMPLE_W = 16;
  localparam int SUM_W = 28;
  localparam int SIGMA_W = 30;
  localparam int DIFF_W = 31;
  localparam int SPU_W = 12;
  localparam int TICK_TO_W = 24;
  localparam int RATIO_W = 16;
  localparam int ERR_W = 17;
  localparam int COEF_W = 24;
  localparam int DATA_W = 24;
  localparam int ACC_W = 56;
  localparam int SHIFT_W = 3;
  localparam int DRIVE_W = 16;
  localparam int DB_W = 16;
  localparam int SLEW_W = 16;
  localparam int STEP_W = 16;
  localparam int RINGS_W = 6;
  localparam int DWELL_W = 16;
  localparam int ACQ_N_W = 8;
  localparam int LOS_N_W = 16;
  localparam int HOLD_MAX_W = 16;
  localparam int OFF_K_W = 4;
  localparam int OFF_DEC_W = 4;
  localparam int TLM_DEC_W = 4;
  localparam int STAT_W_W = 5;
  localparam int CNT_W = 32;
  localparam int TICK_NUM_W = 32;

  // ---------------------------------------------------------------------------
  // Fixed formats
  // ---------------------------------------------------------------------------
  // Matrix products are shifted right by MAT_SHIFT, section accumulators by
  // SECT_SHIFT_BASE plus the section shift, and the cascade output by
  // DRIVE_SHIFT into drive LSBs.
  localparam int MAT_SHIFT = 15;
  localparam int SECT_SHIFT_BASE = 15;
  localparam int DRIVE_SHIFT = 8;
  localparam int OFF_FRAC = 16;
  localparam int OFF_STATE_W = DRIVE_W + OFF_FRAC;

  // Reciprocal: 128 seeds of 12 bits, 24-bit mantissa, 20 fraction bits out
  localparam int SEED_IDX_W = 7;
  localparam int SEED_W = 12;
  localparam int MANT_W = 24;
  localparam int RECIP_W = 21;
  localparam int RECIP_FRAC = 20;

  // Drive word range
  localparam logic signed [DRIVE_W-1:0] DRIVE_MIN = {1'b1, {(DRIVE_W - 1) {1'b0}}};
  localparam logic signed [DRIVE_W-1:0] DRIVE_MAX = {1'b0, {(DRIVE_W - 1) {1'b1}}};

  // Register floors
  localparam int TICK_TO_MIN = 128;
  localparam int SIG_MIN_MIN = 16;

  // Axis 0 is X and axis 1 is Y in every per-axis array, quadrant 0 is A
  // to 3 is D, and matrix[r][c] is the entry MATrc
  localparam int NUM_AXES = 2;
  localparam int NUM_SECTIONS = 4;
  localparam int NUM_COEFS = 5;
  localparam int TLM_RECORDS = 8;

  // ---------------------------------------------------------------------------
  // Engine schedule, in cycles after the tick's cycle t
  // ---------------------------------------------------------------------------
  // The front presents a tick at t+1, which is step 0 of the engine. The
  // centroid results are held from step CENT_DONE, the mode unit decides at
  // STEP_MODE, the law starts at STEP_LAW and gives its final drive words at
  // STEP_DRIVE, and o_fsm_* change at t + FPC_LATENCY.
  localparam int STEP_CENT_DONE = 20;
  localparam int STEP_MODE = 21;
  localparam int STEP_LAW = 22;
  localparam int STEP_DRIVE = 58;
  localparam int FPC_LATENCY = 60;
  localparam int FPC_OFF_LAT = 62;
  localparam int FPC_BUSY = 62;
  localparam int ENGINE_STEP_W = 6;

  // ---------------------------------------------------------------------------
  // Modes
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MODE_IDLE  = 3'd0,
    MODE_OPEN  = 3'd1,
    MODE_SCAN  = 3'd2,
    MODE_TRACK = 3'd3,
    MODE_HOLD  = 3'd4
  } fpc_mode_e;

  // Drive stage target of a tick
  typedef enum logic [1:0] {
    TARGET_GIVEN = 2'd0,
    TARGET_LAW   = 2'd1,
    TARGET_LAST  = 2'd2
  } fpc_target_e;

  // ---------------------------------------------------------------------------
  // Loop parameter set (shadow, pending and active copies)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    logic               bypass;
    logic               integ;
  } fpc_sect_cfg_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] b0;
    logic signed [COEF_W-1:0] b1;
    logic signed [COEF_W-1:0] b2;
    logic signed [COEF_W-1:0] a1;
    logic signed [COEF_W-1:0] a2;
  } fpc_coef_t;

  typedef struct packed {
    logic signed [DRIVE_W-1:0] lo;
    logic signed [DRIVE_W-1:0] hi;
  } fpc_limit_t;

  typedef struct packed {
    // front
    logic [SPU_W-1:0]                               spu;
    logic [TICK_TO_W-1:0]                           tick_to;
    // centroid
    logic [3:0][SUM_W-1:0]                          dark;
    logic [SIGMA_W-1:0]                             sig_min;
    logic [SIGMA_W-1:0]                             acq_thr;
    // law
    logic [NUM_AXES-1:0][RATIO_W-1:0]               setpoint;
    logic [NUM_AXES-1:0][NUM_AXES-1:0][COEF_W-1:0]  matrix;
    logic [DB_W-1:0]                                int_db;
    fpc_sect_cfg_t [NUM_AXES-1:0][NUM_SECTIONS-1:0] sect;
    fpc_coef_t [NUM_AXES-1:0][NUM_SECTIONS-1:0]     coef;
    // drive stage
    fpc_limit_t [NUM_AXES-1:0]                      limit;
    logic [SLEW_W-1:0]                              slew;
    logic [NUM_AXES-1:0][DRIVE_W-1:0]               park;
    // scan, acquisition and hold
    logic [NUM_AXES-1:0][DRIVE_W-1:0]               scan_center;
    logic [STEP_W-1:0]                              scan_step;
    logic [RINGS_W-1:0]                             scan_rings;
    logic                                           scan_restart;
    logic                                           hold_to_scan;
    logic [DWELL_W-1:0]                             scan_dwell;
    logic [ACQ_N_W-1:0]                             acq_n;
    logic [LOS_N_W-1:0]                             los_n;
    logic [HOLD_MAX_W-1:0]                          hold_max;
    // outputs
    logic                                           dac_offset;
    logic [OFF_K_W-1:0]                             off_k;
    logic [OFF_DEC_W-1:0]                           off_dec;
    logic [TLM_DEC_W-1:0]                           tlm_dec;
    logic                                           tlm_en;
    logic [STAT_W_W-1:0]                            stat_w;
  } fpc_cfg_t;

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------
  // A tick from the front: the four sums of a completed update, or a timeout
  typedef struct packed {
    logic                  timeout;
    logic                  take_set;
    logic [3:0][SUM_W-1:0] sums;
  } fpc_tick_t;

  // Centroid of a tick, held until the next one
  typedef struct packed {
    logic                      timeout;
    logic                      dark;
    logic [SIGMA_W-1:0]        sigma;
    logic signed [RATIO_W-1:0] ex;
    logic signed [RATIO_W-1:0] ey;
  } fpc_cent_t;

  // Mode decision for the law and the drive stage
  typedef struct packed {
    logic                             run;
    logic                             load;
    fpc_target_e                      target;
    logic [NUM_AXES-1:0][DRIVE_W-1:0] given;
    fpc_mode_e                        mode;
    logic                             took_set;
  } fpc_plan_t;

  // Drive stage result of a tick
  typedef struct packed {
    logic [NUM_AXES-1:0][DRIVE_W-1:0]      word;
    logic [NUM_AXES-1:0]                   over_hi;
    logic [NUM_AXES-1:0]                   under_lo;
    logic                                  ran;
    logic signed [NUM_AXES-1:0][ERR_W-1:0] err;
  } fpc_drive_t;

  // Events counted and reported by the register unit
  typedef struct packed {
    logic tick;
    logic dark;
    logic timeout;
    logic overrun;
    logic tlm_drop;
    logic limit;
    logic acq;
    logic los;
    logic scan_fail;
  } fpc_event_t;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [FPC_ADDR_W-1:0] FREG_ID = 12'h000;
  localparam logic [FPC_ADDR_W-1:0] FREG_VERSION = 12'h004;
  localparam logic [FPC_ADDR_W-1:0] FREG_CTRL = 12'h008;
  localparam logic [FPC_ADDR_W-1:0] FREG_MODE = 12'h00C;
  localparam logic [FPC_ADDR_W-1:0] FREG_STATUS = 12'h010;
  localparam logic [FPC_ADDR_W-1:0] FREG_IRQ_MASK = 12'h014;
  localparam logic [FPC_ADDR_W-1:0] FREG_OPEN_X = 12'h018;
  localparam logic [FPC_ADDR_W-1:0] FREG_OPEN_Y = 12'h01C;
  localparam logic [FPC_ADDR_W-1:0] FREG_LAST_ERR = 12'h020;
  localparam logic [FPC_ADDR_W-1:0] FREG_LAST_SIGMA = 12'h024;
  localparam logic [FPC_ADDR_W-1:0] FREG_LAST_DRIVE = 12'h028;
  localparam logic [FPC_ADDR_W-1:0] FREG_CNT_BASE = 12'h040;
  localparam logic [FPC_ADDR_W-1:0] FREG_STAT_MSX = 12'h070;
  localparam logic [FPC_ADDR_W-1:0] FREG_STAT_MSY = 12'h074;
  localparam logic [FPC_ADDR_W-1:0] FREG_STAT_SEQ = 12'h078;

  localparam logic [FPC_ADDR_W-1:0] FREG_SPU = 12'h100;
  localparam logic [FPC_ADDR_W-1:0] FREG_TICK_TO = 12'h104;
  localparam logic [FPC_ADDR_W-1:0] FREG_DARK_A = 12'h108;
  localparam logic [FPC_ADDR_W-1:0] FREG_SIG_MIN = 12'h118;
  localparam logic [FPC_ADDR_W-1:0] FREG_ACQ_THR = 12'h11C;
  localparam logic [FPC_ADDR_W-1:0] FREG_SETPOINT = 12'h120;
  localparam logic [FPC_ADDR_W-1:0] FREG_MAT00 = 12'h124;
  localparam logic [FPC_ADDR_W-1:0] FREG_INT_DB = 12'h134;
  localparam logic [FPC_ADDR_W-1:0] FREG_OUT_CFG = 12'h138;
  localparam logic [FPC_ADDR_W-1:0] FREG_LIMIT_X = 12'h13C;
  localparam logic [FPC_ADDR_W-1:0] FREG_LIMIT_Y = 12'h140;
  localparam logic [FPC_ADDR_W-1:0] FREG_SLEW = 12'h144;
  localparam logic [FPC_ADDR_W-1:0] FREG_PARK = 12'h148;
  localparam logic [FPC_ADDR_W-1:0] FREG_SCAN_CTR = 12'h14C;
  localparam logic [FPC_ADDR_W-1:0] FREG_SCAN_CFG = 12'h150;
  localparam logic [FPC_ADDR_W-1:0] FREG_DWELL_ACQ = 12'h154;
  localparam logic [FPC_ADDR_W-1:0] FREG_LOS_HOLD = 12'h158;
  localparam logic [FPC_ADDR_W-1:0] FREG_SECT_X = 12'h15C;
  localparam logic [FPC_ADDR_W-1:0] FREG_SECT_Y = 12'h160;
  localparam logic [FPC_ADDR_W-1:0] FREG_COEF_BASE = 12'h200;

  localparam int NUM_COUNTERS = 9;

  localparam logic [31:0] FPC_ID_VALUE = 32'h4650_4331;
  localparam logic [31:0] FPC_VERSION_VALUE = 32'h0001_0000;

  // CTRL action bits
  localparam int FCTRL_COMMIT = 0;
  localparam int FCTRL_SRST = 1;
  localparam int FCTRL_CNT_CLR = 2;

  // STATUS bits, write one to clear below STATUS_W1C_W
  localparam int FST_ACQ = 0;
  localparam int FST_LOS = 1;
  localparam int FST_SCAN_FAIL = 2;
  localparam int FST_OVERRUN = 3;
  localparam int FST_TLM_DROP = 4;
  localparam int FST_LIMIT = 5;
  localparam int FST_COMMIT_DONE = 6;
  localparam int FST_COMMIT_REFUSED = 7;
  localparam int STATUS_W1C_W = 8;
  localparam int FST_COMMIT_PENDING = 16;
  localparam int FST_SRST_BUSY = 17;

  localparam logic [1:0] FRESP_OKAY = 2'b00;
  localparam logic [1:0] FRESP_SLVERR = 2'b10;

endpackage
