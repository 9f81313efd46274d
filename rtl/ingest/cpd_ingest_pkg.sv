// =============================================================================
// cpd_ingest_pkg.sv : NCO window descriptor and slot formats
// =============================================================================

package cpd_ingest_pkg;

  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // NCO
  // ---------------------------------------------------------------------------
  localparam int NCO_W = 32;
  localparam int NCO_FRAC_W = 24;
  localparam int NCO_INT_W = NCO_W - NCO_FRAC_W;
  localparam int SLOT_IDX_W = NCO_INT_W;
  localparam int LEADIN_SLOTS = 20;
  localparam int SYM_TAG_W = 4;
  localparam int LOOP_DELAY = 4;

  // Up to 9 slots complete in one window
  localparam int WIN_SLOTS = 9;
  localparam int DONE_W = 4;

  // ---------------------------------------------------------------------------
  // Event timing
  // ---------------------------------------------------------------------------
  localparam int TVAL_W = 6;
  localparam int TSUM_W = 10;
  localparam int ERR_W = 13;
  localparam int BIN_COUNT_W = 4;

  // ---------------------------------------------------------------------------
  // Loop
  // ---------------------------------------------------------------------------
  localparam int GAIN_SHIFT_W = 4;
  localparam int LOCK_LEVEL_W = 16;
  localparam int DARK_RUN_W = 8;
  localparam int DARK_LEVEL_W = 4;
  localparam int CORR_W = 22;
  localparam int CORR_LIMIT = 1 << 20;
  localparam int FREQ_W = 16;
  localparam int FREQ_LIMIT = 1 << 14;
  localparam int LOCK_AVG_W = 13;
  localparam int LEN_SHIFT_W = 2;
  localparam int KI_SHIFT_W = 5;

  // ---------------------------------------------------------------------------
  // Gain schedule
  // ---------------------------------------------------------------------------
  localparam int GEAR_W = 16;
  localparam int GEAR_IDX_W = 4;
  localparam int GEAR_NUM_W = 7;
  localparam int GEAR_KI_BASE = 7;

  typedef enum logic [1:0] {
    GEAR_FORCED,
    GEAR_PRESET,
    GEAR_PAYLOAD
  } gear_stage_e;

  typedef struct packed {
    logic [2:0] offset;
    logic [3:0] kp_wide;
    logic [4:0] ki_wide;
  } gear_limits_t;

  function automatic gear_limits_t gear_limits_of(input gear_stage_e stage);
    case (stage)
      GEAR_PRESET:  return '{offset: 3'd2, kp_wide: 4'd6, ki_wide: 5'd5};
      GEAR_PAYLOAD: return '{offset: 3'd2, kp_wide: 4'd5, ki_wide: 5'd6};
      default:      return '{offset: 3'd2, kp_wide: 4'd5, ki_wide: 5'd5};
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------
  localparam int EBUF_SLOTS = 32;
  localparam int EBUF_PTR_W = $clog2(EBUF_SLOTS) + 1;

  // ---------------------------------------------------------------------------
  // Window descriptor, cpd_track to cpd_ingest
  // ---------------------------------------------------------------------------
  // pos is the NCO position at tick 0 of the window. The next_* fields
  // describe the symbol that starts inside the window, if one does.
  typedef struct packed {
    logic                  active;
    logic                  flush;
    logic                  stop;
    logic [NCO_W-1:0]      pos;
    logic [SLOT_IDX_W-1:0] sym_len;
    logic [SLOT_IDX_W-1:0] data_len;
    logic                  emit;
    field_e                field;
    logic [SLOT_IDX_W-1:0] next_data_len;
    logic                  next_emit;
    field_e                next_field;
  } nco_win_t;

endpackage
