// =============================================================================
// cpd_dbuf.sv : decision buffers, CRC pass and output port
// =============================================================================

module cpd_dbuf
  import cpd_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_srst_nxt,
    input  logic                                        i_dec_wr_en,
    input  logic                                        i_dec_wr_buf,
    input  rate_e                                       i_dec_rate,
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

  localparam int WORD_W = AXIS_DATA_W;
  localparam int SHIFT_W = $clog2(WORD_W);
  localparam int POS_W = $clog2(DEC_BITS_MAX);
  localparam int ENG_W = $clog2(ENGINES);
  localparam int DRAIN_W = ENG_W + 1;
  localparam int FILL_W = SHIFT_W + 1;
  localparam int BIT_CNT_W = 15;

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
  // Ownership
  // ---------------------------------------------------------------------------
  logic [DBUFS-1:0] owned_r;
  logic [DBUFS-1:0] release_bits;

  assign release_bits = i_dbuf_release ? DBUFS'(1) << i_dbuf_release_idx : '0;

  // A soft reset lasts several cycles and the record that outlives it can
  // end within them, so its release is taken here as well.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else if (srst_r) begin
      owned_r <= owned_r & i_dbuf_hold & ~release_bits;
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
  // Scrambler, CRC and bit masks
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

  function automatic logic [BIT_CNT_W-1:0] k_bits_of(input rate_e rate);
    unique case (rate)
      RATE_1_2: return BIT_CNT_W'(8366);
      RATE_2_3: return BIT_CNT_W'(11166);
      default:  return BIT_CNT_W'(5566);
    endcase
  endfunction

  function automatic logic [POS_W-1:0] seg_bits_of(input rate_e rate);
    unique case (rate)
      RATE_1_2: return POS_W'(525);
      RATE_2_3: return POS_W'(700);
      default:  return POS_W'(350);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Buffer RAMs
  // ---------------------------------------------------------------------------
  // Each buffer holds the decisions in codeword order, one RAM a buffer, so
  // the CRC pass on one buffer and the output on the other never meet on a
  // read port.
  logic [    DBUFS-1:0]                ram_rd_en;
  logic [    DBUFS-1:0][DB_ADDR_W-1:0] ram_rd_addr;
  logic [    DBUFS-1:0][   WORD_W-1:0] ram_rd_data;
  logic [    DBUFS-1:0]                ram_wr_en;
  logic [DB_ADDR_W-1:0]                ram_wr_addr;
  logic [   WORD_W-1:0]                ram_wr_data;

  for (genvar d = 0; d < DBUFS; d++) begin : g_buf
    cpd_ram_1r1w #(
        .DEPTH (DB_WORDS),
        .WIDTH (WORD_W),
        .ADDR_W(DB_ADDR_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (ram_rd_en[d]),
        .i_rd_addr(ram_rd_addr[d]),
        .o_rd_data(ram_rd_data[d]),
        .i_wr_en  (ram_wr_en[d]),
        .i_wr_addr(ram_wr_addr),
        .i_wr_data(ram_wr_data)
    );
  end

  // ---------------------------------------------------------------------------
  // Drain: two read-modify-writes an engine word
  // ---------------------------------------------------------------------------
  // Engine e's word k starts at bit e*S + 64k of the codeword and lands in two
  // neighbouring RAM words. Each half is merged under a mask with what the
  // RAM holds, so the bits of the neighbouring word, or of the next engine's
  // segment, survive.
  //
  // The engine words are read from the outer decoder's output registers,
  // which hold them until the next hand-over. A copy here would put 1,024
  // flops straight behind input ports, and each would need its own hold delay
  // chain. The first merge is taken in the hand-over cycle, so the drain ends
  // within the 32 cycles that the words are held.
  logic                 drain_run_r;
  logic [  DRAIN_W-1:0] drain_cnt_r;
  logic [    POS_W-1:0] drain_pos_r;
  logic                 drain_buf_r;
  logic [   FILL_W-1:0] drain_fill_r;
  logic [    POS_W-1:0] drain_seg_r;
  logic [    POS_W-1:0] seg_bits;
  logic [    POS_W-1:0] word_left;
  logic [   FILL_W-1:0] word_fill;
  logic                 drain_active;
  logic [  DRAIN_W-1:0] drain_idx;
  logic [    POS_W-1:0] drain_pos;
  logic                 drain_buf;
  logic [   FILL_W-1:0] drain_fill;
  logic [    ENG_W-1:0] drain_eng;
  logic                 drain_high;
  logic [   WORD_W-1:0] drain_bits;
  logic [   WORD_W-1:0] drain_mask;
  logic [ 2*WORD_W-1:0] drain_data_sh;
  logic [ 2*WORD_W-1:0] drain_mask_sh;
  logic [   WORD_W-1:0] op_data;
  logic [   WORD_W-1:0] op_mask;
  logic                 op_en;
  logic [DB_ADDR_W-1:0] op_addr;
  logic                 drain_last;

  // Hand-over fields
  assign seg_bits  = seg_bits_of(i_dec_rate);
  assign word_left = seg_bits - POS_W'({i_dec_wr_word, SHIFT_W'(0)});
  assign word_fill = (word_left >= POS_W'(WORD_W)) ? FILL_W'(WORD_W) : FILL_W'(word_left);

  // Current merge
  assign drain_active = i_dec_wr_en || drain_run_r;
  assign drain_idx    = i_dec_wr_en ? '0 : drain_cnt_r;
  assign drain_pos    = i_dec_wr_en ? POS_W'({i_dec_wr_word, SHIFT_W'(0)}) : drain_pos_r;
  assign drain_buf    = i_dec_wr_en ? i_dec_wr_buf : drain_buf_r;
  assign drain_fill   = i_dec_wr_en ? word_fill : drain_fill_r;

  assign drain_eng  = drain_idx[DRAIN_W-1:1];
  assign drain_high = drain_idx[0];
  assign drain_last = drain_cnt_r == DRAIN_W'(2 * ENGINES - 1);
  assign drain_mask = mask_below((BIT_CNT_W + 1)'(drain_fill));
  assign drain_bits = i_dec_wr_data[drain_eng] & drain_mask;

  assign drain_data_sh = (2 * WORD_W)'(drain_bits) << drain_pos[SHIFT_W-1:0];
  assign drain_mask_sh = (2 * WORD_W)'(drain_mask) << drain_pos[SHIFT_W-1:0];
  assign op_data = drain_high ? drain_data_sh[2*WORD_W-1:WORD_W] : drain_data_sh[WORD_W-1:0];
  assign op_mask = drain_high ? drain_mask_sh[2*WORD_W-1:WORD_W] : drain_mask_sh[WORD_W-1:0];
  assign op_addr = drain_pos[POS_W-1:SHIFT_W] + DB_ADDR_W'(drain_high);
  assign op_en = drain_active && (op_mask != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      drain_run_r <= 1'b0;
      drain_cnt_r <= '0;
    end else if (i_dec_wr_en) begin
      drain_run_r <= 1'b1;
      drain_cnt_r <= DRAIN_W'(1);
    end else if (drain_run_r) begin
      drain_cnt_r <= drain_cnt_r + DRAIN_W'(1);
      if (drain_last) begin
        drain_run_r <= 1'b0;
      end
    end
  end

  // Merge 0 is a low half, so the position is loaded unchanged
  always_ff @(posedge i_clk) begin
    if (i_dec_wr_en) begin
      drain_pos_r  <= drain_pos;
      drain_buf_r  <= i_dec_wr_buf;
      drain_fill_r <= word_fill;
      drain_seg_r  <= seg_bits;
    end else if (drain_run_r && drain_high) begin
      drain_pos_r <= drain_pos_r + drain_seg_r;
    end
  end

  // Read, merge, write
  logic                 merge_valid_r;
  logic                 merge_buf_r;
  logic [DB_ADDR_W-1:0] merge_addr_r;
  logic [   WORD_W-1:0] merge_data_r;
  logic [   WORD_W-1:0] merge_mask_r;
  logic                 wr_valid_r;
  logic                 wr_buf_r;
  logic [DB_ADDR_W-1:0] wr_addr_r;
  logic [   WORD_W-1:0] wr_data_r;
  logic [    DBUFS-1:0] drain_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      merge_valid_r <= 1'b0;
      wr_valid_r    <= 1'b0;
    end else begin
      merge_valid_r <= op_en;
      wr_valid_r    <= merge_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    merge_buf_r  <= drain_buf;
    merge_addr_r <= op_addr;
    merge_data_r <= op_data;
    merge_mask_r <= op_mask;
    wr_buf_r     <= merge_buf_r;
    wr_addr_r    <= merge_addr_r;
    wr_data_r    <= (ram_rd_data[merge_buf_r] & ~merge_mask_r) | merge_data_r;
  end

  always_comb begin
    for (int b = 0; b < DBUFS; b++) begin
      drain_busy[b] = (drain_active && (drain_buf == 1'(b)))
                   || (merge_valid_r && (merge_buf_r == 1'(b)))
                   || (wr_valid_r && (wr_buf_r == 1'(b)));
      ram_wr_en[b] = wr_valid_r && (wr_buf_r == 1'(b));
    end
  end

  assign ram_wr_addr = wr_addr_r;
  assign ram_wr_data = wr_data_r;

  // ---------------------------------------------------------------------------
  // CRC pass: reads
  // ---------------------------------------------------------------------------
  // The pass waits for the drain of its buffer, because the last engine words
  // of an outer phase are still being merged when the next phase starts.
  logic                  pass_wait_r;
  logic                  rd_run_r;
  logic                  crc_buf_r;
  rate_e                 crc_rate_r;
  logic  [DB_ADDR_W-1:0] rd_addr_r;
  logic  [DB_ADDR_W-1:0] pass_words;
  logic                  rd_last;
  logic                  pass_go;
  logic                  crc_take;

  always_comb begin
    unique case (crc_rate_r)
      RATE_1_2: pass_words = DB_ADDR_W'(132);
      RATE_2_3: pass_words = DB_ADDR_W'(175);
      default:  pass_words = DB_ADDR_W'(88);
    endcase
  end

  assign crc_take = i_crc_start && !o_crc_busy;
  assign pass_go  = pass_wait_r && !drain_busy[crc_buf_r];
  assign rd_last  = rd_addr_r == pass_words - DB_ADDR_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      pass_wait_r <= 1'b0;
      rd_run_r    <= 1'b0;
      crc_buf_r   <= 1'b0;
      crc_rate_r  <= RATE_1_3;
      rd_addr_r   <= '0;
    end else if (crc_take) begin
      pass_wait_r <= 1'b1;
      crc_buf_r   <= i_crc_buf;
      crc_rate_r  <= i_crc_rate;
      rd_addr_r   <= '0;
    end else if (pass_go) begin
      pass_wait_r <= 1'b0;
      rd_run_r    <= 1'b1;
    end else if (rd_run_r) begin
      rd_addr_r <= rd_addr_r + DB_ADDR_W'(1);
      if (rd_last) begin
        rd_run_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CRC pass: descrambling and CRC-32
  // ---------------------------------------------------------------------------
  logic                          wd_valid_r;
  logic                          wd_last_r;
  logic        [     WORD_W-1:0] wd_data_r;
  logic                          ld_valid_r;
  logic                          ld_last_r;
  logic        [       PN_W-1:0] pn_r;
  logic        [      CRC_W-1:0] crc_r;
  logic signed [    BIT_CNT_W:0] left_crc_r;
  logic        [PN_W+WORD_W-1:0] pn_next;
  logic        [     WORD_W-1:0] crc_bits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      ld_valid_r <= 1'b0;
      ld_last_r  <= 1'b0;
      wd_valid_r <= 1'b0;
      wd_last_r  <= 1'b0;
    end else begin
      ld_valid_r <= rd_run_r;
      ld_last_r  <= rd_run_r && rd_last;
      wd_valid_r <= ld_valid_r;
      wd_last_r  <= ld_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wd_data_r <= ram_rd_data[crc_buf_r];
  end

  assign pn_next  = prbs_step(pn_r);
  assign crc_bits = (wd_data_r ^ pn_next[WORD_W-1:0]) & mask_below(left_crc_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      o_crc_busy <= 1'b0;
      o_crc_done <= 1'b0;
      o_crc_ok   <= 1'b0;
    end else begin
      o_crc_done <= 1'b0;
      if (crc_take) begin
        o_crc_busy <= 1'b1;
      end else if (wd_valid_r && wd_last_r) begin
        o_crc_busy <= 1'b0;
        o_crc_done <= 1'b1;
        o_crc_ok   <= (crc_step(crc_r, crc_bits) == '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (crc_take) begin
      pn_r       <= PN_INIT;
      crc_r      <= CRC_INIT;
      left_crc_r <= (BIT_CNT_W + 1)'(k_bits_of(i_crc_rate)) + (BIT_CNT_W + 1)'(CRC_W);
    end else if (wd_valid_r) begin
      pn_r       <= pn_next[PN_W+WORD_W-1:WORD_W];
      crc_r      <= crc_step(crc_r, crc_bits);
      left_crc_r <= left_crc_r - (BIT_CNT_W + 1)'(WORD_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Output reads and descrambling
  // ---------------------------------------------------------------------------
  // Records are read from word 0 upwards, so the scrambler restarts at word 0
  // and steps once a read.
  rate_e       [      DBUFS-1:0] out_rate_r;
  logic        [       PN_W-1:0] out_pn_r;
  logic        [       PN_W-1:0] out_pn_state;
  logic        [PN_W+WORD_W-1:0] out_pn_next;
  logic        [     WORD_W-1:0] out_seq_r;
  logic                          out_buf_r;
  logic signed [    BIT_CNT_W:0] out_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_rate_r <= '{default: RATE_1_3};
    end else if (crc_take) begin
      out_rate_r[i_crc_buf] <= i_crc_rate;
    end
  end

  assign out_pn_state = (i_out_rd_addr == '0) ? PN_INIT : out_pn_r;
  assign out_pn_next  = prbs_step(out_pn_state);

  always_ff @(posedge i_clk) begin
    if (i_out_rd_en) begin
      out_pn_r <= out_pn_next[PN_W+WORD_W-1:WORD_W];
      out_seq_r <= out_pn_next[WORD_W-1:0];
      out_buf_r <= i_out_rd_buf;
      out_left_r <= (BIT_CNT_W + 1)'(k_bits_of(
          out_rate_r[i_out_rd_buf]
      )) - (BIT_CNT_W + 1)'({i_out_rd_addr, 6'd0});
    end
  end

  always_ff @(posedge i_clk) begin
    o_out_rd_data <= (ram_rd_data[out_buf_r] ^ out_seq_r) & mask_below(out_left_r);
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------
  logic [DBUFS-1:0] drain_rd;
  logic [DBUFS-1:0] crc_rd;
  logic [DBUFS-1:0] out_rd;

  always_comb begin
    for (int b = 0; b < DBUFS; b++) begin
      drain_rd[b] = op_en && (drain_buf == 1'(b));
      crc_rd[b] = rd_run_r && (crc_buf_r == 1'(b));
      out_rd[b] = i_out_rd_en && (i_out_rd_buf == 1'(b));
      ram_rd_en[b] = drain_rd[b] || crc_rd[b] || out_rd[b];
      if (drain_rd[b]) begin
        ram_rd_addr[b] = op_addr;
      end else if (crc_rd[b]) begin
        ram_rd_addr[b] = rd_addr_r;
      end else begin
        ram_rd_addr[b] = i_out_rd_addr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Buffers that the outer decoder writes, from the hand-over to the last merge
  logic [DBUFS-1:0] dec_writes;

  assign dec_writes = drain_busy;

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_own_imm : assert ((dec_writes & (crc_rd | out_rd)) == '0);
    end
  end
`endif

`ifndef SYNTHESIS
  logic [DB_ADDR_W-1:0] out_next_r;

  always_ff @(posedge i_clk) begin
    if (i_out_rd_en) begin
      out_next_r <= i_out_rd_addr + DB_ADDR_W'(1);
    end
  end

  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    i_take |-> !owned_r[i_take_idx]);
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    i_dbuf_release |-> owned_r[i_dbuf_release_idx]);
  a_crc_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r) i_crc_start |-> !o_crc_busy);
  a_crc_buf_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    i_crc_start |-> owned_r[i_crc_buf]);
  a_dec_buf_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    i_dec_wr_en |-> owned_r[i_dec_wr_buf]);
  a_flush_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r) i_dec_wr_en |-> !drain_run_r);
  a_words_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r) drain_run_r |-> $stable(
      i_dec_wr_data
  ));
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r) $onehot0(
      {drain_rd[0], crc_rd[0], out_rd[0]}
  ) && $onehot0(
      {drain_rd[1], crc_rd[1], out_rd[1]}
  ));
  a_merge_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst_r)
    op_en |-> !((merge_valid_r && (merge_addr_r == op_addr) && (merge_buf_r == drain_buf))
             || (wr_valid_r && (wr_addr_r == op_addr) && (wr_buf_r == drain_buf))));
  a_out_sequential :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_out_rd_en |-> ((i_out_rd_addr == '0) || (i_out_rd_addr == out_next_r)));

  // Ownership: the buffer the outer decoder writes is never read by the CRC
  // pass or the output
  a_own_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dec_writes & crc_rd) == '0);
  a_own_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dec_writes & out_rd) == '0);
`endif

endmodule
