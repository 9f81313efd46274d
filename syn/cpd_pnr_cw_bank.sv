// =============================================================================
// cpd_pnr_cw_bank.sv : one count-buffer RAM bank, for layout
// =============================================================================

// One of the 64 count RAMs of cpd_cwbuf at MAX_M=128 with its port select.
// Requests leave registers, as they do from cpd_cwbuf_fill and the engines,
// and read data lands in the register of cpd_cwbuf_rd.
module cpd_pnr_cw_bank
  import cpd_pkg::*;
#(
    localparam int HALF_DEPTH = cb_half_depth(128),
    localparam int RAM_ADDR_W = $clog2(HALF_DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_wr_sel,
    input  logic [RAM_ADDR_W-1:0] i_wr_addr,
    input  logic [ CB_WORD_W-1:0] i_wr_data,
    input  logic                  i_rd_en,
    input  logic [RAM_ADDR_W-1:0] i_rd_addr,
    output logic [ CB_WORD_W-1:0] o_rd_data
);

  logic                  wr_sel_r;
  logic [RAM_ADDR_W-1:0] wr_addr_r;
  logic [ CB_WORD_W-1:0] wr_data_r;
  logic                  rd_en_r;
  logic [RAM_ADDR_W-1:0] rd_addr_r;
  logic [ CB_WORD_W-1:0] ram_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_sel_r <= 1'b0;
      rd_en_r  <= 1'b0;
    end else begin
      wr_sel_r <= i_wr_sel;
      rd_en_r  <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r <= i_wr_addr;
    wr_data_r <= i_wr_data;
    rd_addr_r <= i_rd_addr;
  end

  cpd_ram_sp #(
      .DEPTH (HALF_DEPTH),
      .ADDR_W(RAM_ADDR_W),
      .WIDTH (CB_WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (wr_sel_r || rd_en_r),
      .i_we   (wr_sel_r),
      .i_addr (wr_sel_r ? wr_addr_r : rd_addr_r),
      .i_wdata(wr_data_r),
      .o_rdata(ram_data)
  );

  always_ff @(posedge i_clk) begin
    o_rd_data <= ram_data;
  end

endmodule
