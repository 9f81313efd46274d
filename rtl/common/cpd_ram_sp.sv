// =============================================================================
// cpd_ram_sp.sv : single-port RAM wrapper
// =============================================================================

// Synthesis maps arrays above FLOP_BITS_MAX onto the PDK macros. Simulation
// can select the same mapping with +define+CPD_RAM_MACROS and macro models.
`ifdef SYNTHESIS
`ifndef CPD_RAM_MACROS
`define CPD_RAM_MACROS
`endif
`endif

module cpd_ram_sp #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  localparam int FLOP_BITS_MAX = 4096;
  localparam int MACROS = 15;

  // More tiles than this cost more in placement than the bits they save, so a
  // shape is only taken past it when no shape fits within it.
  localparam int TILES_MAX = 8;

  // verilog_format: off
  localparam int MACRO_DEPTH[MACROS] = '{
    64,   64,   64,   64,   128,  256,  256,  256,
    2048, 32,   64,   64,   256,  256,  512
  };
  localparam int MACRO_WIDTH[MACROS] = '{
    21,   25,   28,   256,  64,   32,   34,   256,
    39,   46,   20,   22,   64,   128,  8
  };
  // verilog_format: on

  // Least wasted bits, then fewest tiles
  function automatic int pick_macro();
    int best;
    int best_waste;
    int best_tiles;
    int tiles;
    int waste;
    best       = -1;
    best_waste = 0;
    best_tiles = 0;
    for (int pass = 0; pass < 2 && best < 0; pass++) begin
      for (int index = 0; index < MACROS; index++) begin
        tiles = ((DEPTH + MACRO_DEPTH[index] - 1) / MACRO_DEPTH[index]) *
                ((WIDTH + MACRO_WIDTH[index] - 1) / MACRO_WIDTH[index]);
        waste = tiles * MACRO_DEPTH[index] * MACRO_WIDTH[index] - DEPTH * WIDTH;
        if ((pass == 1 || tiles <= TILES_MAX) &&
            (best < 0 || waste < best_waste || (waste == best_waste && tiles < best_tiles))) begin
          best       = index;
          best_waste = waste;
          best_tiles = tiles;
        end
      end
    end
    return best;
  endfunction

`ifdef CPD_RAM_MACROS
  localparam bit MAP_ENABLED = 1'b1;
`else
  localparam bit MAP_ENABLED = 1'b0;
`endif
  localparam bit USE_MACROS = MAP_ENABLED && (DEPTH * WIDTH > FLOP_BITS_MAX);

  // ---------------------------------------------------------------------------
  // Flop array
  // ---------------------------------------------------------------------------
  if (!USE_MACROS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[i_addr];
        end
      end
    end

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    localparam int MACRO = pick_macro();
    localparam int TILE_D = MACRO_DEPTH[MACRO];
    localparam int TILE_W = MACRO_WIDTH[MACRO];
    localparam int TILE_A = $clog2(TILE_D);
    localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * TILE_W;

    logic [TILE_A-1:0]            tile_addr;
    logic [ ROW_W-1:0]            row;
    logic [ ROW_W-1:0]            rd_row_r;
    logic [ PAD_W-1:0]            wdata_pad;
    logic [  ROWS-1:0][PAD_W-1:0] rd_rows;

    // Tile address and row select
    if (ADDR_W > TILE_A) begin : g_row_sel
      assign tile_addr = i_addr[TILE_A-1:0];
      assign row       = ROW_W'(i_addr[ADDR_W-1:TILE_A]);
    end else begin : g_one_row
      assign tile_addr = TILE_A'(i_addr);
      assign row       = '0;
    end

    assign wdata_pad = PAD_W'(i_wdata);

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rd_row_r <= row;
      end
    end

    assign o_rdata = rd_rows[rd_row_r][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ce;

      assign tile_ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_W-1:0] tile_wd;
        logic [TILE_W-1:0] tile_rd;

        assign tile_wd                      = wdata_pad[c*TILE_W+:TILE_W];
        assign rd_rows[r][c*TILE_W+:TILE_W] = tile_rd;

        case (MACRO)
          0: begin : g_m
            fakeram7_64x21 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          1: begin : g_m
            fakeram7_64x25 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          2: begin : g_m
            fakeram7_64x28 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          3: begin : g_m
            fakeram7_64x256 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          4: begin : g_m
            fakeram7_128x64 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          5: begin : g_m
            fakeram7_256x32 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          6: begin : g_m
            fakeram7_256x34 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          7: begin : g_m
            fakeram7_256x256 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          8: begin : g_m
            fakeram7_2048x39 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          9: begin : g_m
            fakeram_32x46 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          10: begin : g_m
            fakeram_64x20 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          11: begin : g_m
            fakeram_64x22 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          12: begin : g_m
            fakeram_256x64 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          13: begin : g_m
            fakeram_256x128 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          default:
          begin : g_m
            fakeram_512x8 u_ram (
                .clk(i_clk),
                .ce_in(tile_ce),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
        endcase
      end
    end

  end

`ifndef SYNTHESIS
  // The enable comes from a flop that takes its reset at the first clock
  // edge, so the check starts one edge later. An access at that edge is
  // harmless, because no reader relies on RAM contents across a reset.
  a_addr_range :
  assert property (@(posedge i_clk) 1'b1 ##1 i_en |-> (int'(i_addr) < DEPTH));
`endif

endmodule
