// =============================================================================
// cpd_cover_hb.sv : half-buffer state change cover points
// =============================================================================

module cpd_cover_hb
  import cpd_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input hb_state_e [HALF_BUFFERS-1:0] i_hb_state
);

  hb_state_e [HALF_BUFFERS-1:0] hb_last;
  logic      [HALF_BUFFERS-1:0] hb_free_filling;
  logic      [HALF_BUFFERS-1:0] hb_filling_full;
  logic      [HALF_BUFFERS-1:0] hb_filling_free;
  logic      [HALF_BUFFERS-1:0] hb_full_decoding;
  logic      [HALF_BUFFERS-1:0] hb_decoding_free;
  logic      [HALF_BUFFERS-1:0] hb_decoding_filling;

  always @(posedge i_clk) hb_last <= i_hb_state;

  always_comb begin
    for (int i = 0; i < HALF_BUFFERS; i++) begin
      hb_free_filling[i]     = hb_last[i] == HB_FREE && i_hb_state[i] == HB_FILLING;
      hb_filling_full[i]     = hb_last[i] == HB_FILLING && i_hb_state[i] == HB_FULL;
      hb_filling_free[i]     = hb_last[i] == HB_FILLING && i_hb_state[i] == HB_FREE;
      hb_full_decoding[i]    = hb_last[i] == HB_FULL && i_hb_state[i] == HB_DECODING;
      hb_decoding_free[i]    = hb_last[i] == HB_DECODING && i_hb_state[i] == HB_FREE;
      hb_decoding_filling[i] = hb_last[i] == HB_DECODING && i_hb_state[i] == HB_FILLING;
    end
  end

  cp_hb_free_filling :
  cover property (@(posedge i_clk) i_rst_n && |hb_free_filling);
  cp_hb_filling_full :
  cover property (@(posedge i_clk) i_rst_n && |hb_filling_full);
  cp_hb_filling_free :
  cover property (@(posedge i_clk) i_rst_n && |hb_filling_free);
  cp_hb_full_decoding :
  cover property (@(posedge i_clk) i_rst_n && |hb_full_decoding);
  cp_hb_decoding_free :
  cover property (@(posedge i_clk) i_rst_n && |hb_decoding_free);
  cp_hb_decoding_filling :
  cover property (@(posedge i_clk) i_rst_n && |hb_decoding_filling);

endmodule
