// =============================================================================
// cpd_dbuf.sv : decision buffers, CRC pass and output port
// =============================================================================

module cpd_dbuf
  import cpd_pkg::*;
#(
    localparam int DEC_WORD_W      = 2 * WIN_LEN,
    localparam int DEC_SEG_WORDS   = (DEC_BITS_MAX / ENGINES + DEC_WORD_W - 1) / DEC_WORD_W,
    localparam int DEC_WORD_ADDR_W = $clog2(DEC_SEG_WORDS)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_srst,
    input  logic                                        i_dec_wr_en,
    input  logic                                        i_dec_wr_buf,
    input  logic  [DEC_WORD_ADDR_W-1:0]                 i_dec_wr_word,
    input  logic  [        ENGINES-1:0][DEC_WORD_W-1:0] i_dec_wr_data,
    input  logic                                        i_take,
    input  logic                                        i_take_idx,
    output logic  [          DBUFS-1:0]                 o_free,
    input  logic                                        i_dbuf_release,
    input  logic                                        i_dbuf_release_idx,
    input  logic  [          DBUFS-1:0]                 i_dbuf_hold,
    input  logic                                        i_crc_start,
    input  logic                                        i_crc_buf,
    input  rate_e                                       i_crc_rate,
    output logic                                        o_crc_busy,
    output logic                                        o_crc_done,
    output logic                                        o_crc_ok,
    input  logic                                        i_out_rd_en,
    input  logic                                        i_out_rd_buf,
    input  logic  [      DB_ADDR_W-1:0]                 i_out_rd_addr,
    output logic  [    AXIS_DATA_W-1:0]                 o_out_rd_data
);

  localparam int RAW_DEPTH = DBUFS * DEC_SEG_WORDS;
  localparam int RAW_ADDR_W = $clog2(RAW_DEPTH);
  localparam int ENG_W = $clog2(ENGINES);
  localparam int FILL_W = $clog2(2 * DEC_WORD_W);
  localparam int BIT_CNT_W = 15;
  localparam int WORD_W = AXIS_DATA_W;

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  logic [DBUFS-1:0] owned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else if (i_srst) begin
      owned_r <= owned_r & i_dbuf_hold;
    end else begin
      if (i_take) begin
        owned_r[i_take_idx] <= 1'b1;
      end
      if (i_dbuf_release) begin
        owned_r[i_dbuf_release_idx] <= 1'b0;
      end
    end
  end

  assign o_free = ~owned_r;

  // ---------------------------------------------------------------------------
  // Raw decisions, one RAM per engine segment
  // ---------------------------------------------------------------------------
  logic [RAW_ADDR_W-1:0]                 raw_wr_addr;
  logic [   ENGINES-1:0]                 raw_rd_en;
  logic [RAW_ADDR_W-1:0]                 raw_rd_addr;
  logic [   ENGINES-1:0][DEC_WORD_W-1:0] raw_rd_data;

  assign raw_wr_addr = i_dec_wr_buf ? RAW_ADDR_W'(i_dec_wr_word) + RAW_ADDR_W'(DEC_SEG_WORDS)
                                    : RAW_ADDR_W'(i_dec_wr_word);

  for (genvar e = 0; e < ENGINES; e++) begin : g_raw
    cpd_ram_1r1w #(
        .DEPTH (RAW_DEPTH),
        .WIDTH (DEC_WORD_W),
        .ADDR_W(RAW_ADDR_W)
    ) u_raw (
        .i_clk    (i_clk),
        .i_rd_en  (raw_rd_en[e]),
        .i_rd_addr(raw_rd_addr),
        .o_rd_data(raw_rd_data[e]),
        .i_wr_en  (i_dec_wr_en),
        .i_wr_addr(raw_wr_addr),
        .i_wr_data(i_dec_wr_data[e])
    );
  end

  // ---------------------------------------------------------------------------
  // CRC pass: segment reads
  // ---------------------------------------------------------------------------
  logic                        rd_run_r;
  logic                        crc_buf_r;
  rate_e                       crc_rate_r;
  logic  [          ENG_W-1:0] rd_eng_r;
  logic  [DEC_WORD_ADDR_W-1:0] rd_word_r;
  logic  [DEC_WORD_ADDR_W-1:0] seg_words;
  logic  [         FILL_W-1:0] last_bits;
  logic                        rd_last_word;
  logic                        rd_last;

  always_comb begin
    unique case (crc_rate_r)
      RATE_1_2: begin
        seg_words = DEC_WORD_ADDR_W'(9);
        last_bits = FILL_W'(525 - 8 * DEC_WORD_W);
      end
      RATE_2_3: begin
        seg_words = DEC_WORD_ADDR_W'(11);
        last_bits = FILL_W'(700 - 10 * DEC_WORD_W);
      end
      default: begin
        seg_words = DEC_WORD_ADDR_W'(6);
        last_bits = FILL_W'(350 - 5 * DEC_WORD_W);
      end
    endcase
  end

  assign rd_last_word = (rd_word_r == seg_words - DEC_WORD_ADDR_W'(1));
  assign rd_last      = rd_last_word && (rd_eng_r == ENG_W'(ENGINES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      rd_run_r   <= 1'b0;
      crc_buf_r  <= 1'b0;
      crc_rate_r <= RATE_1_3;
      rd_eng_r   <= '0;
      rd_word_r  <= '0;
    end else if (i_crc_start && !o_crc_busy) begin
      rd_run_r   <= 1'b1;
      crc_buf_r  <= i_crc_buf;
      crc_rate_r <= i_crc_rate;
      rd_eng_r   <= '0;
      rd_word_r  <= '0;
    end else if (rd_run_r) begin
      if (rd_last) begin
        rd_run_r <= 1'b0;
      end else if (rd_last_word) begin
        rd_eng_r  <= rd_eng_r + ENG_W'(1);
        rd_word_r <= '0;
      end else begin
        rd_word_r <= rd_word_r + DEC_WORD_ADDR_W'(1);
      end
    end
  end

  always_comb begin
    raw_rd_en = '0;
    raw_rd_en[rd_eng_r] = rd_run_r;
  end

  assign raw_rd_addr = crc_buf_r ? RAW_ADDR_W'(rd_word_r) + RAW_ADDR_W'(DEC_SEG_WORDS)
                                 : RAW_ADDR_W'(rd_word_r);

  // ---------------------------------------------------------------------------
  // CRC pass: packing segments into data words
  // ---------------------------------------------------------------------------
  logic                  ld_valid_r;
  logic                  ld_last_r;
  logic [     ENG_W-1:0] ld_eng_r;
  logic [    FILL_W-1:0] ld_bits_r;
  logic                  ck_valid_r;
  logic                  ck_last_r;
  logic [DEC_WORD_W-1:0] ck_data_r;
  logic [    FILL_W-1:0] ck_bits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      ld_valid_r <= 1'b0;
      ld_last_r  <= 1'b0;
      ck_valid_r <= 1'b0;
      ck_last_r  <= 1'b0;
    end else begin
      ld_valid_r <= rd_run_r;
      ld_last_r  <= rd_run_r && rd_last;
      ck_valid_r <= ld_valid_r;
      ck_last_r  <= ld_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ld_eng_r  <= rd_eng_r;
    ld_bits_r <= rd_last_word ? last_bits : FILL_W'(DEC_WORD_W);
    ck_data_r <= raw_rd_data[ld_eng_r];
    ck_bits_r <= ld_bits_r;
  end

  logic [2*WORD_W-1:0] pack_r;
  logic [2*WORD_W-1:0] pack_sum;
  logic [  FILL_W-1:0] fill_r;
  logic [    FILL_W:0] fill_sum;
  logic                emit;
  logic                flush;
  logic                wd_valid_r;
  logic                wd_last_r;
  logic [  WORD_W-1:0] wd_data_r;

  assign pack_sum = pack_r | ((2 * WORD_W)'(ck_data_r) << fill_r);
  assign fill_sum = {1'b0, fill_r} + {1'b0, ck_bits_r};
  assign emit     = ck_valid_r && (fill_sum >= (FILL_W + 1)'(WORD_W));
  assign flush    = ck_last_r && (fill_sum != (FILL_W + 1)'(WORD_W)) && (fill_sum != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst || (i_crc_start && !o_crc_busy)) begin
      pack_r <= '0;
      fill_r <= '0;
    end else if (ck_valid_r) begin
      if (emit) begin
        pack_r <= pack_sum >> WORD_W;
        fill_r <= FILL_W'(fill_sum - (FILL_W + 1)'(WORD_W));
      end else begin
        pack_r <= pack_sum;
        fill_r <= FILL_W'(fill_sum);
      end
    end
  end

  // A partial last word is emitted one cycle after the full one, if any
  logic              tail_r;
  logic [WORD_W-1:0] tail_data;

  assign tail_data = pack_r[WORD_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      tail_r     <= 1'b0;
      wd_valid_r <= 1'b0;
      wd_last_r  <= 1'b0;
    end else begin
      tail_r     <= flush && emit;
      wd_valid_r <= emit || (flush && !emit) || tail_r;
      wd_last_r  <= (ck_last_r && !(flush && emit)) || tail_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wd_data_r <= tail_r ? tail_data : pack_sum[WORD_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // CRC pass: descrambling and CRC-32
  // ---------------------------------------------------------------------------
  function automatic logic [PN_W+WORD_W-1:0] prbs_step(input logic [PN_W-1:0] state);
    logic [  PN_W-1:0] q;
    logic [WORD_W-1:0] seq;
    q = state;
    for (int k = 0; k < WORD_W; k++) begin
      seq[k] = q[14] ^ q[13];
      q      = {q[PN_W-2:0], seq[k]};
    end
    return {q, seq};
  endfunction

  function automatic logic [CRC_W-1:0] crc_step(input logic [CRC_W-1:0] state,
                                                input logic [WORD_W-1:0] data);
    logic [CRC_W-1:0] r;
    logic             f;
    r = state;
    for (int k = 0; k < WORD_W; k++) begin
      f = r[CRC_W-1] ^ data[k];
      r = {r[CRC_W-2:0], 1'b0} ^ (f ? CRC_POLY : '0);
    end
    return r;
  endfunction

  function automatic logic [WORD_W-1:0] mask_below(input logic signed [BIT_CNT_W:0] count);
    logic [WORD_W-1:0] mask;
    for (int k = 0; k < WORD_W; k++) begin
      mask[k] = (count > (BIT_CNT_W + 1)'(k));
    end
    return mask;
  endfunction

  logic        [       PN_W-1:0] pn_r;
  logic        [      CRC_W-1:0] crc_r;
  logic        [  DB_ADDR_W-1:0] out_addr_r;
  logic signed [    BIT_CNT_W:0] left_crc_r;
  logic signed [    BIT_CNT_W:0] left_out_r;
  logic        [PN_W+WORD_W-1:0] pn_next;
  logic        [     WORD_W-1:0] user_bits;
  logic        [     WORD_W-1:0] crc_bits;

  assign pn_next   = prbs_step(pn_r);
  assign crc_bits  = (wd_data_r ^ pn_next[WORD_W-1:0]) & mask_below(left_crc_r);
  assign user_bits = crc_bits & mask_below(left_out_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_crc_busy <= 1'b0;
      o_crc_done <= 1'b0;
      o_crc_ok   <= 1'b0;
    end else begin
      o_crc_done <= 1'b0;
      if (i_crc_start && !o_crc_busy) begin
        o_crc_busy <= 1'b1;
      end else if (wd_valid_r && wd_last_r) begin
        o_crc_busy <= 1'b0;
        o_crc_done <= 1'b1;
        o_crc_ok   <= (crc_step(crc_r, crc_bits) == '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_crc_start && !o_crc_busy) begin
      pn_r       <= PN_INIT;
      crc_r      <= CRC_INIT;
      out_addr_r <= '0;
      left_crc_r <= (BIT_CNT_W + 1)'(k_bits_of(i_crc_rate)) + (BIT_CNT_W + 1)'(CRC_W);
      left_out_r <= (BIT_CNT_W + 1)'(k_bits_of(i_crc_rate));
    end else if (wd_valid_r) begin
      pn_r       <= pn_next[PN_W+WORD_W-1:WORD_W];
      crc_r      <= crc_step(crc_r, crc_bits);
      out_addr_r <= out_addr_r + DB_ADDR_W'(1);
      left_crc_r <= left_crc_r - (BIT_CNT_W + 1)'(WORD_W);
      left_out_r <= left_out_r - (BIT_CNT_W + 1)'(WORD_W);
    end
  end

  function automatic logic [BIT_CNT_W-1:0] k_bits_of(input rate_e rate);
    unique case (rate)
      RATE_1_2: return BIT_CNT_W'(8366);
      RATE_2_3: return BIT_CNT_W'(11166);
      default:  return BIT_CNT_W'(5566);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // User data words and the output port
  // ---------------------------------------------------------------------------
  logic  [DBUFS-1:0][WORD_W-1:0] out_ram_data;
  rate_e [DBUFS-1:0]             out_rate_r;

  for (genvar d = 0; d < DBUFS; d++) begin : g_out
    cpd_ram_1r1w #(
        .DEPTH (DB_WORDS),
        .WIDTH (WORD_W),
        .ADDR_W(DB_ADDR_W)
    ) u_out (
        .i_clk    (i_clk),
        .i_rd_en  (i_out_rd_en && (i_out_rd_buf == d[0])),
        .i_rd_addr(i_out_rd_addr),
        .o_rd_data(out_ram_data[d]),
        .i_wr_en  (wd_valid_r && (crc_buf_r == d[0])),
        .i_wr_addr(out_addr_r),
        .i_wr_data(user_bits)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_rate_r <= '{default: RATE_1_3};
    end else if (i_crc_start && !o_crc_busy) begin
      out_rate_r[i_crc_buf] <= i_crc_rate;
    end
  end

  // Beats past the user data are forced to zero on the way out
  logic                      out_buf_r;
  logic signed [BIT_CNT_W:0] out_left_r;

  always_ff @(posedge i_clk) begin
    out_buf_r <= i_out_rd_buf;
    out_left_r <= (BIT_CNT_W + 1)'(k_bits_of(
        out_rate_r[i_out_rd_buf]
    )) - (BIT_CNT_W + 1)'({i_out_rd_addr, 6'd0});
    o_out_rd_data <= out_ram_data[out_buf_r] & mask_below(out_left_r);
  end

`ifndef SYNTHESIS
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    i_take |-> !owned_r[i_take_idx]);
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    i_dbuf_release |-> owned_r[i_dbuf_release_idx]);
  a_crc_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) i_crc_start |-> !o_crc_busy);
  a_crc_buf_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    i_crc_start |-> owned_r[i_crc_buf]);
  a_dec_buf_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    i_dec_wr_en |-> owned_r[i_dec_wr_buf]);
  a_pack_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    ck_valid_r |-> (fill_sum < (FILL_W + 1)'(2 * WORD_W)));
`endif

endmodule
