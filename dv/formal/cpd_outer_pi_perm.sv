// =============================================================================
// cpd_outer_pi_perm.sv : interleaver permutation check harness
// =============================================================================

module cpd_outer_pi_perm #(
    parameter  int N      = 60,
    parameter  int F1     = 11,
    parameter  int F2     = 30,
    parameter  int BANKS  = 2,
    localparam int LANES  = 6,
    localparam int SEG    = N / BANKS,
    localparam int BANK_W = $clog2(BANKS),
    localparam int ROW_W  = $clog2(SEG / LANES),
    localparam int LANE_W = $clog2(LANES),
    localparam int ADDR_W = $clog2(N) + 1,
    localparam int STEP_W = 5
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_stride3,
    input  logic [BANK_W-1:0] i_eng_a,
    input  logic [STEP_W-1:0] i_step_a,
    input  logic [       1:0] i_pos_a,
    input  logic [BANK_W-1:0] i_eng_b,
    input  logic [STEP_W-1:0] i_step_b,
    input  logic [       1:0] i_pos_b,
    output logic              o_done
);

  localparam int POS = 3;

  typedef enum logic [1:0] {
    PH_INIT    = 2'd0,
    PH_FORWARD = 2'd1,
    PH_BACK    = 2'd2,
    PH_DONE    = 2'd3
  } phase_e;

  phase_e                                      phase_r;
  logic   [STEP_W-1:0]                         step_r;
  logic   [STEP_W-1:0]                         last_step;
  logic   [   POS-1:0][LANE_W-1:0]             lane;
  logic   [   POS-1:0][ ROW_W-1:0]             row;
  logic   [ BANKS-1:0][   POS-1:0][BANK_W-1:0] bank;
  logic   [ADDR_W-1:0]                         addr_a;
  logic   [ADDR_W-1:0]                         addr_b;
  logic   [ADDR_W-1:0]                         fwd_a_r;
  logic   [ADDR_W-1:0]                         fwd_b_r;
  logic   [ADDR_W-1:0]                         back_a_r;
  logic                                        same_sel;
  logic                                        run;

  assign last_step = i_stride3 ? STEP_W'(SEG / 3 - 1) : STEP_W'(SEG / 2 - 1);
  assign same_sel  = (i_eng_a == i_eng_b) && (i_step_a == i_step_b) && (i_pos_a == i_pos_b);
  assign run       = (phase_r == PH_FORWARD) || (phase_r == PH_BACK);

  cpd_outer_pi #(
      .N    (N),
      .F1   (F1),
      .F2   (F2),
      .BANKS(BANKS),
      .LANES(LANES),
      .POS  (POS)
  ) u_pi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init      (phase_r == PH_INIT),
      .i_stride3   (i_stride3),
      .i_load      (1'b0),
      .i_load_state('0),
      .i_advance   ((phase_r == PH_FORWARD) && (step_r != last_step)),
      .i_retreat   ((phase_r == PH_BACK) && (step_r != '0)),
      .o_state     (),
      .o_lane      (lane),
      .o_row       (row),
      .o_bank      (bank)
  );

  function automatic logic [ADDR_W-1:0] full_addr(
      input logic [BANK_W-1:0] b, input logic [ROW_W-1:0] r, input logic [LANE_W-1:0] l);
    return ADDR_W'(b) * ADDR_W'(SEG) + ADDR_W'(r) * ADDR_W'(LANES) + ADDR_W'(l);
  endfunction

  assign addr_a = full_addr(bank[i_eng_a][i_pos_a], row[i_pos_a], lane[i_pos_a]);
  assign addr_b = full_addr(bank[i_eng_b][i_pos_b], row[i_pos_b], lane[i_pos_b]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_INIT;
      step_r  <= '0;
    end else begin
      unique case (phase_r)
        PH_INIT: begin
          phase_r <= PH_FORWARD;
          step_r  <= '0;
        end
        PH_FORWARD: begin
          if (step_r == last_step) begin
            phase_r <= PH_BACK;
          end else begin
            step_r <= step_r + STEP_W'(1);
          end
        end
        PH_BACK: begin
          if (step_r == '0) begin
            phase_r <= PH_DONE;
          end else begin
            step_r <= step_r - STEP_W'(1);
          end
        end
        default: begin
          phase_r <= PH_DONE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((phase_r == PH_FORWARD) && (step_r == i_step_a)) begin
      fwd_a_r <= addr_a;
    end
    if ((phase_r == PH_FORWARD) && (step_r == i_step_b)) begin
      fwd_b_r <= addr_b;
    end
    if ((phase_r == PH_BACK) && (step_r == i_step_a)) begin
      back_a_r <= addr_a;
    end
  end

  assign o_done = (phase_r == PH_DONE);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic distinct_ok;
  logic retreat_ok;
  logic range_ok;

  assign distinct_ok = !o_done || same_sel || (fwd_a_r != fwd_b_r);
  assign retreat_ok  = !o_done || (back_a_r == fwd_a_r);
  assign range_ok    = !run || (addr_a < ADDR_W'(N));

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_distinct_imm : assert (distinct_ok);
      a_retreat_imm : assert (retreat_ok);
      a_range_imm : assert (range_ok);
    end
  end
`else
  a_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_done && !same_sel) |-> (fwd_a_r != fwd_b_r));
  a_retreat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> (back_a_r == fwd_a_r));
  a_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run |-> (addr_a < ADDR_W'(N)));
`endif

endmodule
