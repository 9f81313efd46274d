// =============================================================================
// cpd_outer_pi.sv : interleaver address generator
// =============================================================================

module cpd_outer_pi
  import cpd_pkg::*;
#(
    parameter  int N       = CW_BITS,
    parameter  int F1      = PI_A,
    parameter  int F2      = PI_B,
    parameter  int BANKS   = LLR_BANKS,
    parameter  int LANES   = LLR_LANES,
    parameter  int POS     = 3,
    localparam int SEG     = N / BANKS,
    localparam int ROWS    = SEG / LANES,
    localparam int BANK_W  = $clog2(BANKS),
    localparam int ROW_W   = $clog2(ROWS),
    localparam int LANE_W  = $clog2(LANES),
    localparam int MR_W    = BANK_W + ROW_W + LANE_W,
    localparam int STATE_W = POS * (3 * MR_W + BANKS * BANK_W)
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_init,
    input  logic                                       i_stride3,
    input  logic                                       i_load,
    input  logic [STATE_W-1:0]                         i_load_state,
    input  logic                                       i_advance,
    input  logic                                       i_retreat,
    output logic [STATE_W-1:0]                         o_state,
    output logic [    POS-1:0][LANE_W-1:0]             o_lane,
    output logic [    POS-1:0][ ROW_W-1:0]             o_row,
    output logic [  BANKS-1:0][   POS-1:0][BANK_W-1:0] o_bank
);

  // ---------------------------------------------------------------------------
  // Mixed-radix numbers: value = bank * SEG + row * LANES + lane
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [LANE_W-1:0] lane;
  } mr_t;

  typedef struct packed {
    mr_t                          p;
    mr_t                          d;
    mr_t                          dm;
    logic [BANKS-1:0][BANK_W-1:0] acc;
  } pos_state_t;

  localparam longint NL = longint'(N);
  localparam longint F1L = longint'(F1);
  localparam longint F2L = longint'(F2);
  localparam longint SEGL = longint'(SEG);
  localparam longint LANESL = longint'(LANES);
  localparam longint BANKSL = longint'(BANKS);

  function automatic mr_t mr_of(input longint value);
    mr_t    r;
    longint v;
    v      = ((value % NL) + NL) % NL;
    r.bank = BANK_W'(v / SEGL);
    r.row  = ROW_W'((v % SEGL) / LANESL);
    r.lane = LANE_W'(v % LANESL);
    return r;
  endfunction

  function automatic longint pi_of(input longint y);
    longint ym;
    ym = ((y % NL) + NL) % NL;
    return (F1L * ym + F2L * ((ym * ym) % NL)) % NL;
  endfunction

  function automatic mr_t mr_add(input mr_t a, input mr_t b);
    mr_t             r;
    logic [LANE_W:0] lane_sum;
    logic [ ROW_W:0] row_sum;
    logic            lane_carry;
    logic            row_carry;
    lane_sum   = {1'b0, a.lane} + {1'b0, b.lane};
    lane_carry = (lane_sum >= (LANE_W + 1)'(LANES));
    r.lane     = lane_carry ? LANE_W'(lane_sum - (LANE_W + 1)'(LANES)) : LANE_W'(lane_sum);
    row_sum    = {1'b0, a.row} + {1'b0, b.row} + (ROW_W + 1)'(lane_carry);
    row_carry  = (row_sum >= (ROW_W + 1)'(ROWS));
    r.row      = row_carry ? ROW_W'(row_sum - (ROW_W + 1)'(ROWS)) : ROW_W'(row_sum);
    r.bank     = a.bank + b.bank + BANK_W'(row_carry);
    return r;
  endfunction

  function automatic mr_t mr_sub(input mr_t a, input mr_t b);
    mr_t             r;
    logic [LANE_W:0] lane_diff;
    logic [ ROW_W:0] row_diff;
    logic            lane_borrow;
    logic            row_borrow;
    lane_diff   = {1'b0, a.lane} - {1'b0, b.lane};
    lane_borrow = lane_diff[LANE_W];
    r.lane      = lane_borrow ? LANE_W'(lane_diff + (LANE_W + 1)'(LANES)) : LANE_W'(lane_diff);
    row_diff    = {1'b0, a.row} - {1'b0, b.row} - (ROW_W + 1)'(lane_borrow);
    row_borrow  = row_diff[ROW_W];
    r.row       = row_borrow ? ROW_W'(row_diff + (ROW_W + 1)'(ROWS)) : ROW_W'(row_diff);
    r.bank      = a.bank - b.bank - BANK_W'(row_borrow);
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Step-0 state and increments for strides 2 and 3
  // ---------------------------------------------------------------------------
  function automatic pos_state_t init_of(input longint g, input longint stride);
    pos_state_t s;
    s.p  = mr_of(pi_of(g));
    s.d  = mr_of(pi_of(g + stride) - pi_of(g));
    s.dm = mr_of(pi_of(g) - pi_of(g - stride));
    for (longint e = 0; e < BANKSL; e++) begin
      s.acc[e] = BANK_W'((F1L * e + 2 * F2L * e * g + F2L * SEGL * e * e) % BANKSL);
    end
    return s;
  endfunction

  function automatic mr_t dd_of(input longint stride);
    return mr_of(2 * F2L * stride * stride);
  endfunction

  function automatic logic [BANK_W-1:0] inc_of(input longint e, input longint stride);
    return BANK_W'((2 * F2L * e * stride) % BANKSL);
  endfunction

  typedef pos_state_t [POS-1:0] all_state_t;
  typedef logic [BANKS-1:0][BANK_W-1:0] bank_inc_t;

  function automatic all_state_t init_all(input longint stride);
    all_state_t s;
    for (int g = 0; g < POS; g++) begin
      s[g] = init_of(longint'(g), stride);
    end
    return s;
  endfunction

  function automatic bank_inc_t inc_all(input longint stride);
    bank_inc_t inc;
    for (int e = 0; e < BANKS; e++) begin
      inc[e] = inc_of(longint'(e), stride);
    end
    return inc;
  endfunction

  localparam mr_t DD2 = dd_of(2);
  localparam mr_t DD3 = dd_of(3);
  localparam all_state_t INIT2 = init_all(2);
  localparam all_state_t INIT3 = init_all(3);
  localparam bank_inc_t INC2 = inc_all(2);
  localparam bank_inc_t INC3 = inc_all(3);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  all_state_t state_r;
  all_state_t state_nxt;
  mr_t        dd;
  bank_inc_t  inc;

  assign dd      = i_stride3 ? DD3 : DD2;
  assign inc     = i_stride3 ? INC3 : INC2;
  assign o_state = state_r;

  always_comb begin
    state_nxt = state_r;
    if (i_init) begin
      state_nxt = i_stride3 ? INIT3 : INIT2;
    end else if (i_load) begin
      state_nxt = i_load_state;
    end else if (i_advance) begin
      for (int g = 0; g < POS; g++) begin
        state_nxt[g].p  = mr_add(state_r[g].p, state_r[g].d);
        state_nxt[g].d  = mr_add(state_r[g].d, dd);
        state_nxt[g].dm = state_r[g].d;
        for (int e = 0; e < BANKS; e++) begin
          state_nxt[g].acc[e] = state_r[g].acc[e] + inc[e];
        end
      end
    end else if (i_retreat) begin
      for (int g = 0; g < POS; g++) begin
        state_nxt[g].p  = mr_sub(state_r[g].p, state_r[g].dm);
        state_nxt[g].d  = state_r[g].dm;
        state_nxt[g].dm = mr_sub(state_r[g].dm, dd);
        for (int e = 0; e < BANKS; e++) begin
          state_nxt[g].acc[e] = state_r[g].acc[e] - inc[e];
        end
      end
    end
  end

  // Datapath only, the phase start always sends i_init first
  always_ff @(posedge i_clk) begin
    state_r <= state_nxt;
  end

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int g = 0; g < POS; g++) begin
      o_lane[g] = state_r[g].p.lane;
      o_row[g]  = state_r[g].p.row;
      for (int e = 0; e < BANKS; e++) begin
        o_bank[e][g] = state_r[g].p.bank + state_r[g].acc[e];
      end
    end
  end

`ifndef SYNTHESIS
  logic unused_rst_n;
  assign unused_rst_n = i_rst_n;

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_init, i_load, i_advance, i_retreat}
  ));
  // The address state is datapath only, so its ranges hold once a phase
  // start has loaded it
  logic loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= 1'b0;
    end else if (i_init) begin
      loaded_r <= 1'b1;
    end
  end

  for (genvar g = 0; g < POS; g++) begin : g_range
    a_lane_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (loaded_r && !i_init) |-> (int'(state_r[g].p.lane) < LANES));
    a_row_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (loaded_r && !i_init) |-> (int'(state_r[g].p.row) < ROWS));
  end
`endif

endmodule
