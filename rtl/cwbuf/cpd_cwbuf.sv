// =============================================================================
// cpd_cwbuf.sv : codeword count buffers, header and descriptors
// =============================================================================

module cpd_cwbuf
  import cpd_pkg::*;
#(
    parameter int MAX_M = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst_nxt,

    input beat_t i_beat,
    input logic  i_fm_en,
    input mode_t i_fm_mode,
    input logic  i_abort,

    output logic  o_hdr_done,
    output logic  o_hdr_ok,
    output logic  o_hdr_corrected,
    output mode_t o_hdr_mode,
    output logic  o_mode_valid,
    output mode_t o_mode,

    output logic                         o_cw_accept,
    output logic      [ BURST_NUM_W-1:0] o_cw_burst_num,
    output logic      [  CW_COUNT_W-1:0] o_cw_num,
    output logic                         o_drop,
    output logic      [  CW_COUNT_W-1:0] o_drop_cw_num,
    output logic                         o_burst_done,
    output logic      [  CW_COUNT_W-1:0] o_cw_index,
    output hb_state_e [HALF_BUFFERS-1:0] o_hb_state,
    output logic      [ BURST_NUM_W-1:0] o_burst_num,

    output logic     o_desc_valid,
    output cw_desc_t o_desc,
    input  logic     i_desc_ready,
    input  logic     i_hb_free,

    input  logic [ENGINES-1:0]                i_cb_rd_en,
    input  logic [ENGINES-1:0][CB_ADDR_W-1:0] i_cb_rd_addr,
    output logic [ENGINES-1:0][CB_WORD_W-1:0] o_cb_rd_data,

    output beat_t                     o_est_beat,
    output logic                      o_est_first,
    output logic                      o_est_last,
    output m_code_e                   o_est_m_code,
    input  logic                      i_est_valid,
    input  metric_table_t             i_est_metric,
    input  logic          [EST_W-1:0] i_est_ns,
    input  logic          [EST_W-1:0] i_est_nb
);

  localparam int HALF_DEPTH = cb_half_depth(MAX_M);
  localparam int RAM_ADDR_W = $clog2(HALF_DEPTH);
  localparam int RAM_SEL_W = $clog2(ENGINES);

  // ---------------------------------------------------------------------------
  // Soft reset copy
  // ---------------------------------------------------------------------------
  logic srst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srst_r <= 1'b0;
    end else begin
      srst_r <= i_srst_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Header
  // ---------------------------------------------------------------------------
  cpd_cwbuf_hdr #(
      .MAX_M(MAX_M)
  ) u_hdr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_srst         (srst_r),
      .i_beat         (i_beat),
      .i_abort        (i_abort),
      .i_fm_en        (i_fm_en),
      .i_fm_mode      (i_fm_mode),
      .o_hdr_done     (o_hdr_done),
      .o_hdr_ok       (o_hdr_ok),
      .o_hdr_corrected(o_hdr_corrected),
      .o_hdr_mode     (o_hdr_mode),
      .o_burst_num    (o_burst_num)
  );

  assign o_mode_valid = o_hdr_done && o_hdr_ok;
  assign o_mode       = o_hdr_mode;

  // ---------------------------------------------------------------------------
  // Fill path
  // ---------------------------------------------------------------------------
  logic                      claim;
  logic                      claim_two;
  logic                      claim_ok;
  logic    [       HB_W-1:0] claim_hb;
  logic                      release_cw;
  logic    [       HB_W-1:0] release_hb;
  logic                      release_two;
  logic                      done;
  logic    [       HB_W-1:0] done_hb;
  logic                      done_two;
  m_code_e                   done_m_code;
  rate_e                     done_rate;
  logic    [BURST_NUM_W-1:0] done_burst_num;
  logic    [ CW_COUNT_W-1:0] done_cw_num;
  logic                      wr_en;
  logic    [       HB_W-1:0] wr_hb;
  logic    [  RAM_SEL_W-1:0] wr_ram;
  logic    [ RAM_ADDR_W-1:0] wr_addr;
  logic    [  CB_WORD_W-1:0] wr_data;

  cpd_cwbuf_fill #(
      .MAX_M(MAX_M)
  ) u_fill (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_srst          (srst_r),
      .i_beat          (i_beat),
      .i_abort         (i_abort),
      .i_start         (o_mode_valid),
      .i_mode          (o_hdr_mode),
      .i_burst_num     (o_burst_num),
      .o_claim         (claim),
      .o_claim_two     (claim_two),
      .i_claim_ok      (claim_ok),
      .i_claim_hb      (claim_hb),
      .o_release       (release_cw),
      .o_release_hb    (release_hb),
      .o_release_two   (release_two),
      .o_done          (done),
      .o_done_hb       (done_hb),
      .o_done_two      (done_two),
      .o_done_m_code   (done_m_code),
      .o_done_rate     (done_rate),
      .o_done_burst_num(done_burst_num),
      .o_done_cw_num   (done_cw_num),
      .o_wr_en         (wr_en),
      .o_wr_hb         (wr_hb),
      .o_wr_ram        (wr_ram),
      .o_wr_addr       (wr_addr),
      .o_wr_data       (wr_data),
      .o_cw_accept     (o_cw_accept),
      .o_cw_burst_num  (o_cw_burst_num),
      .o_cw_num        (o_cw_num),
      .o_drop          (o_drop),
      .o_drop_cw_num   (o_drop_cw_num),
      .o_burst_done    (o_burst_done),
      .o_cw_index      (o_cw_index),
      .o_est_beat      (o_est_beat),
      .o_est_first     (o_est_first),
      .o_est_last      (o_est_last),
      .o_est_m_code    (o_est_m_code)
  );

  // ---------------------------------------------------------------------------
  // Half-buffer allocation
  // ---------------------------------------------------------------------------
  logic [HB_W-1:0] rd_hb;
  logic            rd_two;

  cpd_cwbuf_alloc u_alloc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_srst          (srst_r),
      .i_claim         (claim),
      .i_claim_two     (claim_two),
      .o_claim_ok      (claim_ok),
      .o_claim_hb      (claim_hb),
      .i_release       (release_cw),
      .i_release_hb    (release_hb),
      .i_release_two   (release_two),
      .i_done          (done),
      .i_done_hb       (done_hb),
      .i_done_two      (done_two),
      .i_done_m_code   (done_m_code),
      .i_done_rate     (done_rate),
      .i_done_burst_num(done_burst_num),
      .i_done_cw_num   (done_cw_num),
      .i_est_valid     (i_est_valid),
      .i_est_metric    (i_est_metric),
      .i_est_ns        (i_est_ns),
      .i_est_nb        (i_est_nb),
      .o_desc_valid    (o_desc_valid),
      .o_desc          (o_desc),
      .i_desc_ready    (i_desc_ready),
      .i_hb_free       (i_hb_free),
      .o_rd_hb         (rd_hb),
      .o_rd_two        (rd_two),
      .o_hb_state      (o_hb_state)
  );

  // ---------------------------------------------------------------------------
  // Count reads
  // ---------------------------------------------------------------------------
  logic [HALF_BUFFERS-1:0][ENGINES-1:0]                 ram_rd_en;
  logic [HALF_BUFFERS-1:0][ENGINES-1:0][RAM_ADDR_W-1:0] ram_rd_addr;
  logic [HALF_BUFFERS-1:0][ENGINES-1:0][ CB_WORD_W-1:0] ram_rd_data;

  cpd_cwbuf_rd #(
      .MAX_M(MAX_M)
  ) u_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_srst       (srst_r),
      .i_rd_hb      (rd_hb),
      .i_rd_two     (rd_two),
      .i_cb_rd_en   (i_cb_rd_en),
      .i_cb_rd_addr (i_cb_rd_addr),
      .o_cb_rd_data (o_cb_rd_data),
      .o_ram_rd_en  (ram_rd_en),
      .o_ram_rd_addr(ram_rd_addr),
      .i_ram_rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Count RAMs
  // ---------------------------------------------------------------------------
  logic [HALF_BUFFERS-1:0][ENGINES-1:0] ram_wr_sel;

  for (genvar hb = 0; hb < HALF_BUFFERS; hb++) begin : g_half
    for (genvar ram = 0; ram < ENGINES; ram++) begin : g_ram
      assign ram_wr_sel[hb][ram] = wr_en && (wr_hb == HB_W'(hb)) && (wr_ram == RAM_SEL_W'(ram));

      cpd_ram_sp #(
          .DEPTH (HALF_DEPTH),
          .ADDR_W(RAM_ADDR_W),
          .WIDTH (CB_WORD_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_wr_sel[hb][ram] || ram_rd_en[hb][ram]),
          .i_we   (ram_wr_sel[hb][ram]),
          .i_addr (ram_wr_sel[hb][ram] ? wr_addr : ram_rd_addr[hb][ram]),
          .i_wdata(wr_data),
          .o_rdata(ram_rd_data[hb][ram])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Single-expression properties, also proved by make formal. A write
  // decided in the cycle before a release still lands, so a write may also
  // hit a half that was FILLING one cycle earlier.
  for (genvar hb = 0; hb < HALF_BUFFERS; hb++) begin : g_own
    a_write_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
      !(|ram_wr_sel[hb]) || (o_hb_state[hb] == HB_FILLING) || ($past(
        o_hb_state[hb]
    ) == HB_FILLING));
    a_read_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
      !(|ram_rd_en[hb]) || (o_hb_state[hb] == HB_DECODING));
    a_one_user :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (ram_wr_sel[hb] & ram_rd_en[hb]) == '0);
    a_fill_decode_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
      !((|ram_wr_sel[hb]) && (rd_hb == HB_W'(hb) || (rd_two && rd_hb + 1'b1 == HB_W'(hb)))
        && (o_hb_state[hb] == HB_DECODING)));
  end
  a_no_desc_in_reset :
  assert property (@(posedge i_clk) !srst_r || !o_desc_valid);
`endif

endmodule
