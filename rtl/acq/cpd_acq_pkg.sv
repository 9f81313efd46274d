// =============================================================================
// cpd_acq_pkg.sv : acquisition widths, rate table and states
// =============================================================================

package cpd_acq_pkg;

  import cpd_pkg::*;
  import cpd_ingest_pkg::*;

  // ---------------------------------------------------------------------------
  // Fold
  // ---------------------------------------------------------------------------
  localparam int HYPS = 9;
  localparam int HYP_W = 4;
  localparam int BINS = 80;
  localparam int BIN_IDX_W = 7;
  localparam int BIN_W = 10;
  localparam int BIN_MAX = (1 << BIN_W) - 1;
  localparam int FOLD_WINDOWS = 320;
  localparam int EPOCH_WINDOWS = 416;
  localparam int EPOCH_W = 9;
  localparam int INC_W = $clog2(FE_LANES + 1);
  localparam logic [NCO_W-1:0] SYM_NCO = NCO_W'(FRAME_SYM_SLOTS) << NCO_FRAC_W;

  // Rate word offsets from nominal, 12.5 ppm apart
  localparam int RATE_NOMINAL = 32'h0800_0000;
  localparam int HYP_DELTA[HYPS] = '{-6711, -5033, -3355, -1678, 0, 1678, 3355, 5033, 6711};

  // ---------------------------------------------------------------------------
  // Peak search
  // ---------------------------------------------------------------------------
  localparam int STREAM_EXTRA = 7;
  localparam int SUM4_W = BIN_W + 2;
  localparam int SUM8_W = BIN_W + 3;
  localparam int TOTAL_W = BIN_W + 7;
  localparam int BG_SHARE = 57;
  localparam int BG_SHIFT = 10;

  // Background of the 31 marker slots against B, in 1/1024 (31 / 4608)
  localparam int MARKER_BG = 7;

  // Added to the background term of the sync threshold, in photons
  localparam int SYNC_THR_MIN = 8;

  // ---------------------------------------------------------------------------
  // New-preamble watch
  // ---------------------------------------------------------------------------
  // S at least T / 16, and G / 4 in the first epoch, G / 2 in the second
  localparam int WATCH_TOTAL_SHIFT = 4;
  localparam int WATCH_FIRST_SHIFT = 2;
  localparam int WATCH_SECOND_SHIFT = 1;

  // ---------------------------------------------------------------------------
  // Sync correlator
  // ---------------------------------------------------------------------------
  localparam int CORR_SYMS = SYNC_SYMS - 1;
  localparam int MATCH_W = 9;
  localparam int SYNC_THR_W = 10;
  localparam int EVAL_SLOT = 10;
  localparam int FRAME_SLOT = 14;

  typedef enum logic [1:0] {
    ACQ_IDLE   = 2'd0,
    ACQ_FOLD   = 2'd1,
    ACQ_SYNC   = 2'd2,
    ACQ_FRAMED = 2'd3
  } acq_state_e;

endpackage
