// =============================================================================
// cpd_fpc_spiral.sv : square-spiral scan point generator
// =============================================================================

module cpd_fpc_spiral
  import cpd_fpc_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // scan settings of the active set
    input  logic [  STEP_W-1:0]              i_step,
    input  logic [ RINGS_W-1:0]              i_rings,
    input  logic [NUM_AXES-1:0][DRIVE_W-1:0] i_center,
    // point control
    input  logic                             i_restart,
    input  logic                             i_advance,
    input  logic                             i_rescale,
    // targets
    output logic                             o_last,
    output logic [NUM_AXES-1:0][DRIVE_W-1:0] o_here,
    output logic [NUM_AXES-1:0][DRIVE_W-1:0] o_next
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int POS_W = RINGS_W + 1;
  localparam int LEG_W = RINGS_W + 1;
  localparam int OFFSET_W = STEP_W + RINGS_W + 1;
  localparam int TOTAL_W = OFFSET_W + 1;
  localparam int BIT_W = $clog2(RINGS_W);

  typedef enum logic [1:0] {
    DIR_RIGHT = 2'd0,
    DIR_UP    = 2'd1,
    DIR_LEFT  = 2'd2,
    DIR_DOWN  = 2'd3
  } dir_e;

  function automatic logic [DRIVE_W-1:0] sat_drive(input logic signed [TOTAL_W-1:0] value);
    if (value > TOTAL_W'(DRIVE_MAX)) begin
      return DRIVE_MAX;
    end else if (value < TOTAL_W'(DRIVE_MIN)) begin
      return DRIVE_MIN;
    end
    return value[DRIVE_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Point state
  // ---------------------------------------------------------------------------
  dir_e                                    dir_r;
  logic        [   LEG_W-1:0]              leg_len_r;
  logic        [   LEG_W-1:0]              leg_pos_r;
  logic signed [   POS_W-1:0]              pos_r         [NUM_AXES];
  logic signed [OFFSET_W-1:0]              offset_r      [NUM_AXES];
  logic                                    rescale_r;
  logic        [   BIT_W-1:0]              rescale_bit_r;

  // Precomputed
  logic                                    last_r;
  logic signed [OFFSET_W-1:0]              next_offset_r [NUM_AXES];
  logic        [NUM_AXES-1:0][DRIVE_W-1:0] here_r;
  logic        [NUM_AXES-1:0][DRIVE_W-1:0] next_r;

  logic signed [   POS_W-1:0]              next_pos      [NUM_AXES];
  logic signed [OFFSET_W-1:0]              next_offset   [NUM_AXES];
  logic signed [OFFSET_W-1:0]              rescale_offset[NUM_AXES];
  logic        [   LEG_W-1:0]              ring;
  logic                                    ring_end;
  logic                                    leg_done;

  // ---------------------------------------------------------------------------
  // Next point
  // ---------------------------------------------------------------------------
  always_comb begin
    next_pos    = pos_r;
    next_offset = offset_r;
    unique case (dir_r)
      DIR_RIGHT: begin
        next_pos[0]    = pos_r[0] + POS_W'(1);
        next_offset[0] = offset_r[0] + OFFSET_W'(i_step);
      end
      DIR_UP: begin
        next_pos[1]    = pos_r[1] + POS_W'(1);
        next_offset[1] = offset_r[1] + OFFSET_W'(i_step);
      end
      DIR_LEFT: begin
        next_pos[0]    = pos_r[0] - POS_W'(1);
        next_offset[0] = offset_r[0] - OFFSET_W'(i_step);
      end
      default: begin
        next_pos[1]    = pos_r[1] - POS_W'(1);
        next_offset[1] = offset_r[1] - OFFSET_W'(i_step);
      end
    endcase
  end

  // A right leg of length 2k + 1 starts on ring k and leaves it with its last
  // step. Every other leg lies on ring (length + 1) / 2.
  assign ring = (dir_r == DIR_RIGHT) ? (leg_len_r >> 1) : LEG_W'(({1'b0, leg_len_r} + 1'b1) >> 1);
  assign ring_end = (dir_r == DIR_RIGHT) && (leg_pos_r == leg_len_r - 1'b1);
  assign leg_done = (leg_pos_r + 1'b1 == leg_len_r);

  // ---------------------------------------------------------------------------
  // Offsets for a new step size
  // ---------------------------------------------------------------------------
  // A commit can change the step while a spiral runs, so the offsets are then
  // rebuilt as |p| * step by shift and add, one bit of |p| a cycle.
  always_comb begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      logic [   POS_W-1:0] magnitude;
      logic [OFFSET_W-1:0] term;
      magnitude            = pos_r[axis][POS_W-1] ? -pos_r[axis] : pos_r[axis];
      term                 = magnitude[rescale_bit_r] ? (OFFSET_W'(i_step) << rescale_bit_r) : '0;
      rescale_offset[axis] = pos_r[axis][POS_W-1] ? offset_r[axis] - term : offset_r[axis] + term;
    end
  end

  // ---------------------------------------------------------------------------
  // Point registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      dir_r         <= DIR_RIGHT;
      leg_len_r     <= LEG_W'(1);
      leg_pos_r     <= '0;
      pos_r         <= '{default: '0};
      offset_r      <= '{default: '0};
      rescale_r     <= 1'b0;
      rescale_bit_r <= '0;
    end else if (i_advance) begin
      pos_r    <= next_pos;
      offset_r <= next_offset_r;
      if (leg_done) begin
        dir_r     <= dir_e'(dir_r + 1'b1);
        leg_pos_r <= '0;
        leg_len_r <= leg_len_r + LEG_W'(dir_r[0]);
      end else begin
        leg_pos_r <= leg_pos_r + 1'b1;
      end
    end else if (i_rescale) begin
      offset_r      <= '{default: '0};
      rescale_r     <= 1'b1;
      rescale_bit_r <= '0;
    end else if (rescale_r) begin
      offset_r      <= rescale_offset;
      rescale_bit_r <= rescale_bit_r + 1'b1;
      rescale_r     <= (rescale_bit_r != BIT_W'(RINGS_W - 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Targets
  // ---------------------------------------------------------------------------
  // Recomputed every cycle in two stages without an enable. The point and the
  // settings are still for many cycles before the mode unit reads them.
  always_ff @(posedge i_clk) begin
    last_r        <= (ring > LEG_W'(i_rings)) || ((ring == LEG_W'(i_rings)) && ring_end);
    next_offset_r <= next_offset;
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      here_r[axis] <= sat_drive(TOTAL_W'($signed(i_center[axis])) + TOTAL_W'(offset_r[axis]));
      next_r[axis] <= sat_drive(TOTAL_W'($signed(i_center[axis])) + TOTAL_W'(next_offset_r[axis]));
    end
  end

  assign o_last = last_r;
  assign o_here = here_r;
  assign o_next = next_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_leg_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leg_pos_r < leg_len_r);
  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring <= LEG_W'(2 ** RINGS_W - 1));
  a_no_move_in_rescale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_advance && rescale_r));
`endif

endmodule
