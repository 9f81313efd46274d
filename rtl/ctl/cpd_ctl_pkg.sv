// =============================================================================
// cpd_ctl_pkg.sv : control unit types, register map and counters
// =============================================================================

package cpd_ctl_pkg;

  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERROR = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_FT_RATE = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_FT_PHASE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_FT_START = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_FT_ARM = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_FM_MODE = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOOP_GAIN = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOCK_THR = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOS = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACQ_DETECT = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACQ_SYNC = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIMEBASE = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_BURST_NUM = 12'h088;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_CLEAR = 12'h0F0;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_BASE = 12'h100;

  // reserved blocks read zero with OKAY
  localparam logic [AXIL_ADDR_W-1:0] RSV_TRACK = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] RSV_ACQ_FIRST = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] RSV_ACQ_LAST = 12'h07C;

  localparam logic [31:0] ID_VALUE = 32'h4350_4430;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // CTRL fields
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_SOFT_RESET = 1;
  localparam int CTRL_FT_EN = 2;
  localparam int CTRL_FM_EN = 3;
  localparam int CTRL_ES_EN = 4;
  localparam int CTRL_ITER_LSB = 8;

  // ERROR fields
  localparam int ERR_FM_REFUSED = 0;
  localparam int ERR_REC_OVERFLOW = 1;
  localparam int ERR_W = 2;

  // STATUS fields
  localparam int STAT_LOCK = 3;
  localparam int STAT_ARM_PENDING = 4;
  localparam int STAT_SRST_ACTIVE = 5;
  localparam int STAT_OUT_BUSY = 6;
  localparam int STAT_HB_LSB = 8;
  localparam int STAT_QUEUE_LSB = 16;

  // FM_MODE fields
  localparam int FM_M_LSB = 0;
  localparam int FM_RATE_LSB = 2;
  localparam int FM_COUNT_LSB = 4;
  localparam mode_t FM_MODE_RESET = '{m_code: M_16, rate: RATE_2_3, count_minus1: '0};

  // ---------------------------------------------------------------------------
  // Tracking loop settings
  // ---------------------------------------------------------------------------
  localparam int LOOP_SHIFT_W = 4;
  localparam int LOCK_THR_W = 16;
  localparam int LOS_SYMS_W = 8;
  localparam int LOS_LEVEL_W = 4;
  localparam int LOS_LEVEL_LSB = 8;
  localparam logic [TIMEBASE_W-1:0] FT_RATE_RESET = 32'h0800_0000;
  localparam int LOOP_KI_LSB = 8;

  localparam logic [LOOP_SHIFT_W-1:0] LOOP_KP_RESET = 4'd9;
  localparam logic [LOOP_SHIFT_W-1:0] LOOP_KI_RESET = 4'd11;
  localparam logic [LOCK_THR_W-1:0] LOCK_THR_RESET = 16'h0200;
  localparam logic [LOS_SYMS_W-1:0] LOS_SYMS_RESET = 8'd24;
  localparam logic [LOS_LEVEL_W-1:0] LOS_LEVEL_RESET = 4'd2;

  // ---------------------------------------------------------------------------
  // Acquisition settings
  // ---------------------------------------------------------------------------
  localparam int ACQ_DET_BG_MUL_LSB = 16;
  localparam int ACQ_SYNC_BG_MUL_LSB = 8;
  localparam int ACQ_SYNC_WIN_LSB = 16;

  // ---------------------------------------------------------------------------
  // Soft reset
  // ---------------------------------------------------------------------------
  localparam int SRST_CYCLES = 16;
  localparam int SRST_CNT_W = $clog2(SRST_CYCLES + 1);

  // ---------------------------------------------------------------------------
  // Burst state
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    BST_IDLE    = 3'd0,
    BST_SEARCH  = 3'd1,
    BST_HEADER  = 3'd2,
    BST_PAD     = 3'd3,
    BST_PAYLOAD = 3'd4,
    BST_SYNC    = 3'd5
  } burst_state_e;

  // Cycles from a frame pulse to the last header decision of the burst it ends
  localparam int HDR_STALE_CYCLES = 2;

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_LEVEL_W = QUEUE_PTR_W + 1;
  localparam int EVENT_LIMIT = 8;

  typedef struct packed {
    rec_type_e              rec_type;
    m_code_e                m_code;
    rate_e                  rate;
    logic [CW_COUNT_W-1:0]  cw_num;
    logic [BURST_NUM_W-1:0] burst_num;
  } event_rec_t;

  typedef struct packed {
    logic       is_cw;
    logic       overflow;
    event_rec_t rec;
  } queue_entry_t;

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  localparam int OUT_FIFO_DEPTH = 4;
  localparam int OUT_FIFO_PTR_W = $clog2(OUT_FIFO_DEPTH);
  localparam int OUT_LEVEL_W = OUT_FIFO_PTR_W + 1;

  localparam logic [DB_ADDR_W-1:0] DATA_BEATS_1_3 = 8'd87;
  localparam logic [DB_ADDR_W-1:0] DATA_BEATS_1_2 = 8'd131;
  localparam logic [DB_ADDR_W-1:0] DATA_BEATS_2_3 = 8'd175;

  typedef struct packed {
    logic [AXIS_DATA_W-1:0] data;
    logic                   user;
    logic                   last;
    logic                   release_buf;
    logic                   buf_idx;
  } out_beat_t;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  localparam int CNT_W = 32;
  localparam int CNT_INC_W = 8;

  typedef enum int {
    CNT_EVENTS         = 0,
    CNT_WIN_ERRORS     = 1,
    CNT_BURSTS         = 2,
    CNT_SYNCS          = 3,
    CNT_SYNC_MISSES    = 4,
    CNT_HDR_CORRECTED  = 5,
    CNT_HDR_FAILED     = 6,
    CNT_CW_ACCEPTED    = 7,
    CNT_CW_DECODED     = 8,
    CNT_CRC_PASSED     = 9,
    CNT_CRC_FAILED     = 10,
    CNT_ITERATIONS     = 11,
    CNT_CW_DROPPED     = 12,
    CNT_BURSTS_DROPPED = 13,
    CNT_TRUNCATED      = 14,
    CNT_REC_OVERFLOW   = 15,
    CNT_CW_DISCARDED   = 16,
    CNT_DEC_BUSY       = 17
  } counter_e;

  localparam int COUNTERS = 18;

  typedef logic [COUNTERS-1:0][CNT_INC_W-1:0] cnt_inc_t;
  typedef logic [COUNTERS-1:0][CNT_W-1:0] cnt_value_t;

endpackage
