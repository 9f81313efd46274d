// =============================================================================
// cpd_pkg.sv : shared types, widths and constants
// =============================================================================

package cpd_pkg;

  // ---------------------------------------------------------------------------
  // Front end and time base
  // ---------------------------------------------------------------------------
  localparam int FE_LANES        = 8;
  localparam int TS_W            = 20;
  localparam int TICK_W          = 7;
  localparam int WIN_W           = 13;
  localparam int TICKS_PER_SLOT  = 16;
  localparam int SLOTS_PER_CYCLE = 8;
  localparam int TIMEBASE_W      = 32;

  localparam int COUNT_W         = 4;
  localparam int COUNT_MAX       = 15;
  localparam int BEAT_SLOTS      = 8;
  localparam int GUARD_SUM_W     = 9;

  // ---------------------------------------------------------------------------
  // Burst format
  // ---------------------------------------------------------------------------
  localparam int PREAMBLE_SYMS   = 512;
  localparam int SYNC_SYMS       = 32;
  localparam int HEADER_BITS     = 16;
  localparam int HEADER_REPEAT   = 8;
  localparam int HEADER_SYMS     = HEADER_BITS * HEADER_REPEAT;
  localparam int PAD_SYMS        = 8;
  localparam int FRAME_M         = 16;
  localparam int FRAME_SYM_SLOTS = 20;
  localparam int HDR_ONE_SLOT    = 8;

  typedef logic [3:0] sync_entry_t;
  localparam sync_entry_t SYNC_TABLE[SYNC_SYMS] = '{
    4'd10, 4'd15, 4'd9,  4'd3,  4'd6,  4'd2,  4'd5,  4'd9,
    4'd14, 4'd15, 4'd15, 4'd12, 4'd5,  4'd4,  4'd7,  4'd13,
    4'd11, 4'd7,  4'd14, 4'd3,  4'd11, 4'd7,  4'd12, 4'd13,
    4'd4,  4'd10, 4'd5,  4'd14, 4'd15, 4'd3,  4'd9,  4'd3
  };

  // Burst field of the symbol a beat belongs to
  typedef enum logic [2:0] {
    FIELD_NONE     = 3'd0,
    FIELD_PREAMBLE = 3'd1,
    FIELD_SYNC     = 3'd2,
    FIELD_HEADER   = 3'd3,
    FIELD_PAD      = 3'd4,
    FIELD_PAYLOAD  = 3'd5
  } field_e;

  // ---------------------------------------------------------------------------
  // Modes
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    M_16  = 2'd0,
    M_32  = 2'd1,
    M_64  = 2'd2,
    M_128 = 2'd3
  } m_code_e;

  typedef enum logic [1:0] {
    RATE_1_3 = 2'd0,
    RATE_1_2 = 2'd1,
    RATE_2_3 = 2'd2,
    RATE_RSV = 2'd3
  } rate_e;

  localparam int CW_COUNT_W = 7;

  typedef struct packed {
    m_code_e               m_code;
    rate_e                 rate;
    logic [CW_COUNT_W-1:0] count_minus1;
  } mode_t;

  // ---------------------------------------------------------------------------
  // Code
  // ---------------------------------------------------------------------------
  localparam int CW_BITS      = 16800;
  localparam int ENGINES      = 16;
  localparam int SEG_BITS     = 1050;
  localparam int WIN_LEN      = 32;
  localparam int CRC_W        = 32;
  localparam logic [31:0] CRC_POLY = 32'h04C1_1DB7;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam int PN_W         = 15;
  localparam logic [14:0] PN_INIT  = 15'h7FFF;
  localparam int INFO_MAX     = 11166;
  localparam int DEC_BITS_MAX = 11200;
  localparam int PI_A         = 11;
  localparam int PI_B         = 210;

  // ---------------------------------------------------------------------------
  // Decoder arithmetic
  // ---------------------------------------------------------------------------
  localparam int LLR_W        = 6;
  localparam int LLR_MAX      = 31;
  localparam int MET_W        = 6;
  localparam int MET_ENTRIES  = 16;
  localparam int SM_W         = 10;
  localparam int SM_MAX       = 511;
  localparam int SM_MIN       = -512;
  localparam int SM_KNOWN_NEG = -128;
  localparam int CORR_IDX     = 8;
  localparam int MAX_ITER     = 8;
  localparam int ITER_W       = 4;
  localparam int MU_W         = 12;

  typedef logic [MET_ENTRIES-1:0][MET_W-1:0] metric_table_t;

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [SM_W-1:0] sm_t;
  typedef logic signed [MU_W-1:0] mu_t;

  // max* correction, indexed by |a - b|, zero from 8 on
  function automatic logic [1:0] maxstar_corr(input logic [15:0] diff);
    logic [1:0] corr;
    case (diff)
      16'd0:                             corr = 2'd3;
      16'd1, 16'd2, 16'd3:               corr = 2'd2;
      16'd4, 16'd5, 16'd6, 16'd7:        corr = 2'd1;
      default:                           corr = 2'd0;
    endcase
    return corr;
  endfunction

  // Saturation of recursion sums and extrinsic differences
  function automatic sm_t sat_sm(input logic signed [MU_W:0] value);
    if (value > (MU_W + 1)'(SM_MAX)) return sm_t'(SM_MAX);
    if (value < (MU_W + 1)'(SM_MIN)) return sm_t'(SM_MIN);
    return sm_t'(value);
  endfunction

  function automatic llr_t sat_llr(input logic signed [MU_W+1:0] value);
    if (value > (MU_W + 2)'(LLR_MAX)) return llr_t'(LLR_MAX);
    if (value < -(MU_W + 2)'(LLR_MAX)) return llr_t'(-LLR_MAX);
    return llr_t'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // LLR memory
  // ---------------------------------------------------------------------------
  localparam int LLR_BANKS    = 16;
  localparam int LLR_LANES    = 6;
  localparam int LLR_ROWS     = 175;
  localparam int LLR_ROW_W    = 8;
  localparam int LLR_RD_LAT   = 2;

  // ---------------------------------------------------------------------------
  // Count buffers
  // ---------------------------------------------------------------------------
  localparam int CB_WORD_W    = 128;
  localparam int CB_WORD_SLOTS = CB_WORD_W / COUNT_W;
  localparam int CB_ADDR_W    = 10;
  localparam int CB_RD_LAT    = 2;
  localparam int HALF_BUFFERS = 4;
  localparam int HB_W         = 2;

  function automatic int cb_half_depth(input int max_m);
    return (max_m == 128) ? 300 : 175;
  endfunction

  typedef enum logic [1:0] {
    HB_FREE     = 2'd0,
    HB_FILLING  = 2'd1,
    HB_FULL     = 2'd2,
    HB_DECODING = 2'd3
  } hb_state_e;

  // ---------------------------------------------------------------------------
  // Receive beats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                  valid;
    logic [BEAT_SLOTS-1:0][COUNT_W-1:0]    count;
    logic                                  sym_first;
    logic                                  sym_last;
    field_e                                field;
    logic [GUARD_SUM_W-1:0]                guard_sum;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Codeword descriptor and decoder result
  // ---------------------------------------------------------------------------
  localparam int BURST_NUM_W = 16;
  localparam int EST_W       = 16;

  typedef struct packed {
    logic [HB_W-1:0]        hb;
    logic                   two_half;
    m_code_e                m_code;
    rate_e                  rate;
    logic [BURST_NUM_W-1:0] burst_num;
    logic [CW_COUNT_W-1:0]  cw_num;
    metric_table_t          metric;
    logic [EST_W-1:0]       ns;
    logic [EST_W-1:0]       nb;
  } cw_desc_t;

  localparam int DBUFS      = 2;
  localparam int DB_WORDS   = 175;
  localparam int DB_ADDR_W  = 8;
  localparam int DB_RD_LAT  = 2;

  // Decision words, one per engine and window pair
  localparam int DEC_WORD_W      = 2 * WIN_LEN;
  localparam int DEC_SEG_WORDS   = (DEC_BITS_MAX / ENGINES + DEC_WORD_W - 1) / DEC_WORD_W;
  localparam int DEC_WORD_ADDR_W = $clog2(DEC_SEG_WORDS);

  typedef struct packed {
    logic                   dbuf;
    logic                   crc_ok;
    logic                   early_stop;
    logic [ITER_W-1:0]      iterations;
    m_code_e                m_code;
    rate_e                  rate;
    logic [BURST_NUM_W-1:0] burst_num;
    logic [CW_COUNT_W-1:0]  cw_num;
    logic [EST_W-1:0]       ns;
    logic [EST_W-1:0]       nb;
  } dec_result_t;

  // ---------------------------------------------------------------------------
  // Output records
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    REC_CODEWORD  = 4'd0,
    REC_DROPPED   = 4'd1,
    REC_TRUNCATED = 4'd2,
    REC_HDR_ERROR = 4'd3
  } rec_type_e;

  typedef struct packed {
    logic [EST_W-1:0]      ns;
    logic [EST_W-1:0]      nb;
    logic [7:0]            burst_num;
    logic                  reserved23;
    logic [CW_COUNT_W-1:0] cw_num;
    rate_e                 rate;
    m_code_e               m_code;
    logic [ITER_W-1:0]     iterations;
    logic                  reserved7;
    logic                  early_stop;
    logic                  overflow;
    logic                  crc_ok;
    rec_type_e             rec_type;
  } status_beat_t;

  // ---------------------------------------------------------------------------
  // Acquisition settings
  // ---------------------------------------------------------------------------
  localparam int ACQ_DET_MIN_W  = 12;
  localparam int ACQ_MUL_W      = 8;
  localparam int ACQ_SYNC_WIN_W = 10;

  localparam logic [ACQ_DET_MIN_W-1:0]  ACQ_DET_MIN_RESET     = 12'd32;
  localparam logic [ACQ_MUL_W-1:0]      ACQ_DET_BG_MUL_RESET  = 8'd16;
  localparam logic [ACQ_MUL_W-1:0]      ACQ_SYNC_FLOOR_RESET  = 8'd116;
  localparam logic [ACQ_MUL_W-1:0]      ACQ_SYNC_BG_MUL_RESET = 8'd14;
  localparam logic [ACQ_SYNC_WIN_W-1:0] ACQ_SYNC_WIN_RESET    = 10'd400;

  // ---------------------------------------------------------------------------
  // AXI widths
  // ---------------------------------------------------------------------------
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIS_DATA_W = 64;

endpackage
