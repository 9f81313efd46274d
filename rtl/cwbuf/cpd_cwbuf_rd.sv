// =============================================================================
// cpd_cwbuf_rd.sv : count read routing from engines to RAMs
// =============================================================================

module cpd_cwbuf_rd
  import cpd_pkg::*;
#(
    parameter int MAX_M      = 128,
    parameter int RAM_ADDR_W = $clog2(cb_half_depth(MAX_M))
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic                                                   i_srst,
    input  logic [        HB_W-1:0]                                i_rd_hb,
    input  logic                                                   i_rd_two,
    input  logic [     ENGINES-1:0]                                i_cb_rd_en,
    input  logic [     ENGINES-1:0][CB_ADDR_W-1:0]                 i_cb_rd_addr,
    output logic [     ENGINES-1:0][CB_WORD_W-1:0]                 o_cb_rd_data,
    output logic [HALF_BUFFERS-1:0][  ENGINES-1:0]                 o_ram_rd_en,
    output logic [HALF_BUFFERS-1:0][  ENGINES-1:0][RAM_ADDR_W-1:0] o_ram_rd_addr,
    input  logic [HALF_BUFFERS-1:0][  ENGINES-1:0][ CB_WORD_W-1:0] i_ram_rd_data
);

  localparam int HALF_DEPTH = cb_half_depth(MAX_M);
  localparam int PAIRS = ENGINES / 2;

  // ---------------------------------------------------------------------------
  // Engine targets
  // ---------------------------------------------------------------------------
  logic [ENGINES-1:0][      HB_W-1:0] target_hb;
  logic [ENGINES-1:0]                 target_high;
  logic [ENGINES-1:0][RAM_ADDR_W-1:0] target_addr;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      target_high[engine] = i_rd_two && (i_cb_rd_addr[engine] >= CB_ADDR_W'(HALF_DEPTH));
      target_addr[engine] = target_high[engine]
                          ? RAM_ADDR_W'(i_cb_rd_addr[engine] - CB_ADDR_W'(HALF_DEPTH))
                          : RAM_ADDR_W'(i_cb_rd_addr[engine]);
      target_hb[engine] = (i_rd_two && engine >= PAIRS) ? i_rd_hb + 1'b1 : i_rd_hb;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM ports
  // ---------------------------------------------------------------------------
  // RAM r of a half serves engine r of a one-half codeword, or engine r/2 of
  // the first half or engine 8 + r/2 of the second half of a two-half one.
  always_comb begin
    for (int hb = 0; hb < HALF_BUFFERS; hb++) begin
      for (int ram = 0; ram < ENGINES; ram++) begin
        int low_engine;
        int high_engine;
        low_engine = ram / 2;
        high_engine = PAIRS + ram / 2;
        o_ram_rd_en[hb][ram] = 1'b0;
        o_ram_rd_addr[hb][ram] = target_addr[ram];
        if (!i_rd_two) begin
          o_ram_rd_en[hb][ram] = i_cb_rd_en[ram] && (target_hb[ram] == HB_W'(hb));
        end else if (target_hb[low_engine] == HB_W'(hb) && target_high[low_engine] == ram[0]) begin
          o_ram_rd_en[hb][ram]   = i_cb_rd_en[low_engine];
          o_ram_rd_addr[hb][ram] = target_addr[low_engine];
        end else if (target_hb[high_engine] == HB_W'(hb)
                     && target_high[high_engine] == ram[0]) begin
          o_ram_rd_en[hb][ram]   = i_cb_rd_en[high_engine];
          o_ram_rd_addr[hb][ram] = target_addr[high_engine];
        end
        if (i_srst) o_ram_rd_en[hb][ram] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [ENGINES-1:0][HB_W-1:0] select_hb_r;
  logic [ENGINES-1:0]           select_high_r;
  logic                         select_two_r;

  always_ff @(posedge i_clk) begin
    select_hb_r   <= target_hb;
    select_high_r <= target_high;
    select_two_r  <= i_rd_two;
  end

  always_ff @(posedge i_clk) begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (!select_two_r) begin
        o_cb_rd_data[engine] <= i_ram_rd_data[select_hb_r[engine]][engine];
      end else begin
        o_cb_rd_data[engine] <=
          i_ram_rd_data[select_hb_r[engine]][2*(engine%PAIRS)+int'(select_high_r[engine])];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef FORMAL
  // Input contract of cpd_inner, not checked by the formal harness
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_check
    a_addr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
      i_cb_rd_en[engine] |-> (int'(i_cb_rd_addr[engine]) < (i_rd_two ? 2 : 1) * HALF_DEPTH));
  end
`endif
`endif

endmodule
