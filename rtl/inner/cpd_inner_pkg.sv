// =============================================================================
// cpd_inner_pkg.sv : inner decoder types and helpers
// =============================================================================

package cpd_inner_pkg;

  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int SYM_BITS_MAX = 7;
  localparam int CHUNK_SLOTS = 16;
  localparam int CHUNK_W = 3;
  localparam int LOW_BITS = 4;
  localparam int PORTS = 4;
  localparam int STEP_W = 9;
  localparam int WINDOW_W = 4;
  localparam int LANE_W = 3;
  localparam int WB_DEPTH = 2 * WIN_LEN;
  localparam int WB_ADDR_W = 6;
  localparam int WINS_MAX = 9;

  // ---------------------------------------------------------------------------
  // Pipeline offsets from the schedule cycle
  // ---------------------------------------------------------------------------
  localparam int FWD_MET = 4;
  localparam int FWD_IN = 6;
  localparam int BWD_MET = 5;
  localparam int BWD_IN = 8;
  localparam int BRANCH = 7;
  localparam int FWD_REC = FWD_IN + BRANCH;
  localparam int BWD_REC = BWD_IN + BRANCH;
  localparam int EXT_IN = BWD_REC;
  localparam int EXT_LLR = EXT_IN + 7;
  localparam int EXT_OUT = EXT_IN + 8;

  // Registers between the units and shared RAMs
  localparam int ROUTE_LAT = 1;
  localparam int PRIOR_LAT = ROUTE_LAT + LLR_RD_LAT;
  localparam int WB_RD = BWD_IN - 2;
  localparam int ALPHA_RD = EXT_IN - 2;

  localparam int WB_W = SYM_BITS_MAX * LLR_W + LLR_ROW_W + LANE_W;

  // ---------------------------------------------------------------------------
  // Metric widths
  // ---------------------------------------------------------------------------
  localparam int X_W = 9;
  localparam int E_W = 8;
  localparam int GAMMA_W = 10;
  localparam int GAMMA_MIN = -217;
  localparam int GAMMA_MAX = 310;

  typedef logic signed [GAMMA_W-1:0] gamma_t;
  typedef logic signed [X_W-1:0] xsum_t;
  typedef logic signed [E_W-1:0] esum_t;

  typedef llr_t [SYM_BITS_MAX-1:0] sym_llr_t;
  typedef logic [CHUNK_SLOTS-1:0][MET_W-1:0] chunk_met_t;

  // ---------------------------------------------------------------------------
  // Schedule token, one per chunk
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               valid;
    logic [STEP_W-1:0]  step;
    logic [CHUNK_W-1:0] chunk;
    logic               first;
    logic               last;
    logic               tail;
  } tok_t;

  // ---------------------------------------------------------------------------
  // LLR position in a bank and port request
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LLR_ROW_W-1:0] row;
    logic [LANE_W-1:0]    lane;
  } llr_pos_t;

  typedef struct packed {
    logic                 en;
    logic                 next;
    logic [LANE_W-1:0]    lane;
    logic [LLR_ROW_W-1:0] row;
  } llr_req_t;

  // ---------------------------------------------------------------------------
  // Mode constants
  // ---------------------------------------------------------------------------
  function automatic int unsigned sym_bits(input m_code_e m_code);
    return 4 + int'(m_code);
  endfunction

  function automatic int unsigned win_count(input m_code_e m_code);
    case (m_code)
      M_16:    return 9;
      M_32:    return 7;
      M_64:    return 6;
      default: return 5;
    endcase
  endfunction

  function automatic int unsigned seg_steps(input m_code_e m_code, input logic odd_engine);
    case (m_code)
      M_16:    return odd_engine ? 262 : 263;
      M_32:    return 210;
      M_64:    return 175;
      default: return 150;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Position arithmetic
  // ---------------------------------------------------------------------------

  // Move a position on by up to 7 LLRs without a divide
  function automatic llr_pos_t pos_add(input llr_pos_t pos, input logic [2:0] delta);
    logic [3:0] lane_sum;
    llr_pos_t result;
    lane_sum = 4'(pos.lane) + 4'(delta);
    if (lane_sum >= 4'(2 * LLR_LANES)) begin
      result.lane = LANE_W'(lane_sum - 4'(2 * LLR_LANES));
      result.row  = pos.row + LLR_ROW_W'(2);
    end else if (lane_sum >= 4'(LLR_LANES)) begin
      result.lane = LANE_W'(lane_sum - 4'(LLR_LANES));
      result.row  = pos.row + 1'b1;
    end else begin
      result.lane = LANE_W'(lane_sum);
      result.row  = pos.row;
    end
    return result;
  endfunction

  // Request for one LLR, moved to the next bank past its last row
  function automatic llr_req_t pos_req(input logic en, input llr_pos_t pos);
    llr_req_t req;
    req.en   = en;
    req.lane = pos.lane;
    if (int'(pos.row) >= LLR_ROWS) begin
      req.next = 1'b1;
      req.row  = pos.row - LLR_ROW_W'(LLR_ROWS);
    end else begin
      req.next = 1'b0;
      req.row  = pos.row;
    end
    return req;
  endfunction

endpackage
