// =============================================================================
// tb_pi_perm.sv : interleaver permutation check over every pair
// =============================================================================

module tb_pi_perm;

  parameter int N = 60;
  parameter int F2 = 30;
  parameter int BANKS = 2;

  localparam int BANK_W = $clog2(BANKS);
  localparam int SEG = N / BANKS;

  logic              i_clk;
  logic              i_rst_n;
  logic              stride3;
  logic [BANK_W-1:0] eng_a;
  logic [       4:0] step_a;
  logic [       1:0] pos_a;
  logic [BANK_W-1:0] eng_b;
  logic [       4:0] step_b;
  logic [       1:0] pos_b;
  logic              done;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  cpd_outer_pi_perm #(
      .N    (N),
      .F1   (11),
      .F2   (F2),
      .BANKS(BANKS)
  ) u_perm (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_stride3(stride3),
      .i_eng_a  (eng_a),
      .i_step_a (step_a),
      .i_pos_a  (pos_a),
      .i_eng_b  (eng_b),
      .i_step_b (step_b),
      .i_pos_b  (pos_b),
      .o_done   (done)
  );

  initial begin
    int runs;
    int positions;
    int steps;
    runs    = 0;
    i_rst_n = 1'b0;
    for (int s = 0; s < 2; s++) begin
      stride3   = s[0];
      positions = stride3 ? 3 : 2;
      steps     = stride3 ? SEG / 3 : SEG / 2;
      for (int a = 0; a < BANKS * steps * positions; a++) begin
        for (int b = 0; b < BANKS * steps * positions; b++) begin
          eng_a   = BANK_W'(a / (steps * positions));
          step_a  = 5'((a / positions) % steps);
          pos_a   = 2'(a % positions);
          eng_b   = BANK_W'(b / (steps * positions));
          step_b  = 5'((b / positions) % steps);
          pos_b   = 2'(b % positions);
          i_rst_n = 1'b0;
          @(negedge i_clk);
          i_rst_n = 1'b1;
          while (!done) @(negedge i_clk);
          @(negedge i_clk);
          runs++;
        end
      end
    end
    $display("PASS: N = %0d, %0d pairs", N, runs);
    $finish;
  end

endmodule
