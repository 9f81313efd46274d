// =============================================================================
// cpd_pnr_cw_bank.sv : one count-buffer RAM bank, for layout
// =============================================================================

// One of the 64 count RAMs of cpd_cwbuf at MAX_M=128 with its port select,
// and the read data register of cpd_cwbuf_rd.
module cpd_pnr_cw_bank
  import cpd_pkg::*;
#(
    localparam int HALF_DEPTH = cb_half_depth(128),
    localparam int RAM_ADDR_W = $clog2(HALF_DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_wr_sel,
    input  logic [RAM_ADDR_W-1:0] i_wr_addr,
    input  logic [ CB_WORD_W-1:0] i_wr_data,
    input  logic                  i_rd_en,
    input  logic [RAM_ADDR_W-1:0] i_rd_addr,
    output logic [ CB_WORD_W-1:0] o_rd_data
);

  logic [CB_WORD_W-1:0] ram_data;

  cpd_ram_sp #(
      .DEPTH (HALF_DEPTH),
      .ADDR_W(RAM_ADDR_W),
      .WIDTH (CB_WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_wr_sel || i_rd_en),
      .i_we   (i_wr_sel),
      .i_addr (i_wr_sel ? i_wr_addr : i_rd_addr),
      .i_wdata(i_wr_data),
      .o_rdata(ram_data)
  );

  always_ff @(posedge i_clk) begin
    o_rd_data <= ram_data;
  end

endmodule
