// =============================================================================
// cpd_take_formal.sv : decode sequencer take bound harness
// =============================================================================

module cpd_take_formal
  import cpd_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_srst_nxt,
    input logic                  i_desc_valid,
    input cw_desc_t              i_desc,
    input logic                  i_es_en,
    input logic     [ITER_W-1:0] i_iter_max,
    input logic                  i_res_ready,
    input logic                  i_inner_done,
    input logic                  i_outer_done,
    input logic     [ DBUFS-1:0] i_dbuf_free,
    input logic                  i_crc_done,
    input logic                  i_crc_ok
);

  // Soft reset as the units see it, their copy of the free next state
  logic srst;

  assign srst = u_seq.srst_r;

  logic desc_ready;
  logic res_valid;
  logic dec_busy;

  cpd_seq u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_srst_nxt        (i_srst_nxt),
      .i_desc_valid      (i_desc_valid),
      .i_desc            (i_desc),
      .o_desc_ready      (desc_ready),
      .o_hb_free         (),
      .i_es_en           (i_es_en),
      .i_iter_max        (i_iter_max),
      .o_res_valid       (res_valid),
      .o_res             (),
      .i_res_ready       (i_res_ready),
      .o_dec_busy        (dec_busy),
      .o_inner_start     (),
      .o_inner_m_code    (),
      .o_inner_first_iter(),
      .o_inner_metric    (),
      .i_inner_done      (i_inner_done),
      .o_outer_start     (),
      .o_outer_rate      (),
      .o_outer_first_iter(),
      .o_outer_dbuf      (),
      .i_outer_done      (i_outer_done),
      .o_sel_outer       (),
      .i_dbuf_free       (i_dbuf_free),
      .o_dbuf_take       (),
      .o_dbuf_take_idx   (),
      .o_crc_start       (),
      .o_crc_buf         (),
      .o_crc_rate        (),
      .i_crc_done        (i_crc_done),
      .i_crc_ok          (i_crc_ok)
  );

  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // An offered codeword is taken in its first cycle by an idle decoder with a
  // free decision buffer and no result waiting. With a_full_offered of the
  // count buffer proof this bounds the take of a full half-buffer to 0 cycles.
  a_take_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_desc_valid && !srst && !dec_busy && (|i_dbuf_free) && !res_valid) || desc_ready);

endmodule
