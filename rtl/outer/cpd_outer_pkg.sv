// =============================================================================
// cpd_outer_pkg.sv : outer decoder widths and stage offsets
// =============================================================================

package cpd_outer_pkg;

  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Steps and windows
  // ---------------------------------------------------------------------------
  localparam int POS = 3;
  localparam int STEP_W = 10;
  localparam int SLOT_W = 5;
  localparam int WIN_ADDR_W = $clog2(2 * WIN_LEN);
  localparam int BF_DEPTH = 22;
  localparam int BF_ADDR_W = $clog2(BF_DEPTH);
  localparam int DEC_IDX_W = $clog2(DEC_WORD_W);

  // Read data reaches cpd_outer, and then the engines, this many cycles after
  // its address
  localparam int ST_ROUTE = 1 + LLR_RD_LAT;
  localparam int ST_ENGINE = ST_ROUTE + 1;

endpackage
