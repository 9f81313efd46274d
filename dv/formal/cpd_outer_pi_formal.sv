// =============================================================================
// cpd_outer_pi_formal.sv : free selections for the permutation proof
// =============================================================================

module cpd_outer_pi_formal #(
    parameter  int N      = 60,
    parameter  int F2     = 30,
    parameter  int BANKS  = 2,
    localparam int BANK_W = $clog2(BANKS),
    localparam int SEG    = N / BANKS
) (
    input logic i_clk
);

  logic              rst_n_r;
  logic              init_r;
  logic              stride3;
  logic [BANK_W-1:0] eng_a;
  logic [       4:0] step_a;
  logic [       1:0] pos_a;
  logic [BANK_W-1:0] eng_b;
  logic [       4:0] step_b;
  logic [       1:0] pos_b;
  logic              done;

  // Unreset registers that hold their value act as free constants
  always_ff @(posedge i_clk) begin
    stride3 <= stride3;
    eng_a   <= eng_a;
    step_a  <= step_a;
    pos_a   <= pos_a;
    eng_b   <= eng_b;
    step_b  <= step_b;
    pos_b   <= pos_b;
  end

  // Reset in the first cycle only
  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r  <= 1'b0;
    rst_n_r <= !init_r;
  end

  always_comb begin
    assume (int'(step_a) < (stride3 ? SEG / 3 : SEG / 2));
    assume (int'(step_b) < (stride3 ? SEG / 3 : SEG / 2));
    assume (int'(pos_a) < (stride3 ? 3 : 2));
    assume (int'(pos_b) < (stride3 ? 3 : 2));
  end

  cpd_outer_pi_perm #(
      .N    (N),
      .F1   (11),
      .F2   (F2),
      .BANKS(BANKS)
  ) u_perm (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n_r && !init_r),
      .i_stride3(stride3),
      .i_eng_a  (eng_a),
      .i_step_a (step_a),
      .i_pos_a  (pos_a),
      .i_eng_b  (eng_b),
      .i_step_b (step_b),
      .i_pos_b  (pos_b),
      .o_done   (done)
  );

  always_ff @(posedge i_clk) begin
    cover (done);
  end

endmodule
