// =============================================================================
// cpd_inner_alpha_formal.sv : alpha buffer write enable equivalence harness
// =============================================================================

module cpd_inner_alpha_formal
  import cpd_pkg::*;
  import cpd_inner_pkg::*;
(
    input logic                                                    i_clk,
    input logic                                                    i_rst_n,
    input logic                                                    i_srst_nxt,
    input logic                                                    i_start,
    input m_code_e                                                 i_m_code,
    input logic                                                    i_first_iter,
    input metric_table_t                                           i_metric,
    input logic          [  ENGINES-1:0][CB_WORD_W-1:0]            i_cb_rd_data,
    input logic          [LLR_BANKS-1:0][LLR_LANES-1:0][LLR_W-1:0] i_llr_rd_data
);

  // Soft reset as the units see it, their copy of the free next state
  logic srst;

  assign srst = u_inner.srst_r;

  cpd_inner u_inner (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_srst_nxt   (i_srst_nxt),
      .i_start      (i_start),
      .i_m_code     (i_m_code),
      .i_first_iter (i_first_iter),
      .i_metric     (i_metric),
      .o_busy       (),
      .o_done       (),
      .o_cb_rd_en   (),
      .o_cb_rd_addr (),
      .i_cb_rd_data (i_cb_rd_data),
      .o_llr_rd_en  (),
      .o_llr_rd_row (),
      .i_llr_rd_data(i_llr_rd_data),
      .o_llr_wr_en  (),
      .o_llr_wr_row (),
      .o_llr_wr_data()
  );

  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    // The engine stand-ins end a phase only after the window schedule has
    // stopped, which a_done_after_run of cpd_inner checks in simulation. The
    // end reaches the schedule through a register, so it must not reach it
    // in the clear cycle either.
    assume (!u_inner.wr_last_r || !(u_inner.u_schedule.run_r || u_inner.u_schedule.clear_r));
  end

  // ---------------------------------------------------------------------------
  // Entries waiting for their backward read
  // ---------------------------------------------------------------------------
  // An entry is needed from its write by the last chunk of a forward step to
  // its read by the backward pass. With the write enable held high, the
  // alpha buffer also takes the recursion output in every other cycle, at the
  // address of the forward token. The two buffers return the same data on
  // every read if those extra writes never land on a needed entry and every
  // read finds a needed one.
  logic [WB_ADDR_W-1:0] wr_addr;
  logic [WB_ADDR_W-1:0] rd_addr;
  logic [ WB_DEPTH-1:0] needed_r;
  logic                 wr_en;
  logic                 rd_en;

  assign wr_en   = u_inner.u_alpha.i_wr_en;
  assign rd_en   = u_inner.u_alpha.i_rd_en;
  assign wr_addr = u_inner.u_alpha.i_wr_addr;
  assign rd_addr = u_inner.u_alpha.i_rd_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst) begin
      needed_r <= '0;
    end else begin
      if (rd_en) needed_r[rd_addr] <= 1'b0;
      if (wr_en) needed_r[wr_addr] <= 1'b1;
    end
  end

  a_extra_write_unneeded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst) wr_en || !needed_r[wr_addr]);
  a_read_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || srst) !rd_en || needed_r[rd_addr]);

  // ---------------------------------------------------------------------------
  // Helper invariants
  // ---------------------------------------------------------------------------
  // Both token pipelines are FWD_REC stages long, so the write and the read
  // at the buffer come from one cycle of the schedule. Ahead of the forward
  // token (window s, step j) the entries of window s below j are needed, and
  // ahead of the backward token those of window s - 1 down to its own step.
  tok_t                fwd;
  tok_t                bwd;
  logic [WB_DEPTH-1:0] needed;

  assign fwd = u_inner.u_schedule.fwd_d[FWD_REC];
  assign bwd = u_inner.u_schedule.bwd_d[ALPHA_RD];

  always_comb begin
    needed = '0;
    for (int x = 0; x < WIN_LEN; x++) begin
      if (fwd.valid && (5'(x) < fwd.step[4:0])) needed[{fwd.step[5], 5'(x)}] = 1'b1;
      if (bwd.valid && ((5'(x) < bwd.step[4:0]) || ((5'(x) == bwd.step[4:0]) && bwd.first))) begin
        needed[{bwd.step[5], 5'(x)}] = 1'b1;
      end
    end
  end

  logic [CHUNK_W-1:0] chunk_max;

  assign chunk_max = CHUNK_W'((1 << int'(u_inner.u_schedule.m_code_r)) - 1);

  always_comb begin
    if (!init_r) begin
      a_needed : assert (needed_r == needed);
      a_run_busy : assert (!u_inner.u_schedule.run_r || u_inner.u_schedule.busy_r);
      a_clear_busy :
      assert (!u_inner.u_schedule.clear_r || (u_inner.u_schedule.busy_r && !u_inner.u_schedule.run_r));
      a_schedule_range :
      assert (!u_inner.u_schedule.run_r ||
              ((u_inner.u_schedule.slot_r <= u_inner.u_schedule.wins) &&
               (u_inner.u_schedule.chunk_r <= chunk_max)));
    end
  end

endmodule
