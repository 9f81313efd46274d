// =============================================================================
// cpd_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// Synthesis maps arrays above FLOP_BITS_MAX onto the PDK register files.
// Simulation can select the same mapping with +define+CPD_RAM_MACROS.
`ifdef SYNTHESIS
`ifndef CPD_RAM_MACROS
`define CPD_RAM_MACROS
`endif
`endif

module cpd_ram_1r1w #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  localparam int FLOP_BITS_MAX = 4096;
  localparam int MACROS = 3;

  // More tiles than this cost more in placement than the bits they save, so a
  // shape is only taken past it when no shape fits within it.
  localparam int TILES_MAX = 8;

  localparam int MACRO_DEPTH[MACROS] = '{32, 64, 128};
  localparam int MACRO_WIDTH[MACROS] = '{46, 64, 64};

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

    // Read before write on a shared address
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        o_rd_data <= mem_r[i_rd_addr];
      end
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // Register file tiles
    // -------------------------------------------------------------------------
    localparam int MACRO = pick_macro();
    localparam int TILE_D = MACRO_DEPTH[MACRO];
    localparam int TILE_W = MACRO_WIDTH[MACRO];
    localparam int TILE_A = $clog2(TILE_D);
    localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * TILE_W;

    logic [TILE_A-1:0]            rd_tile_addr;
    logic [TILE_A-1:0]            wr_tile_addr;
    logic [ ROW_W-1:0]            rd_row;
    logic [ ROW_W-1:0]            wr_row;
    logic [ ROW_W-1:0]            rd_row_r;
    logic [ PAD_W-1:0]            wr_data_pad;
    logic [  ROWS-1:0][PAD_W-1:0] rd_rows;

    // Tile addresses and row selects
    if (ADDR_W > TILE_A) begin : g_row_sel
      assign rd_tile_addr = i_rd_addr[TILE_A-1:0];
      assign wr_tile_addr = i_wr_addr[TILE_A-1:0];
      assign rd_row       = ROW_W'(i_rd_addr[ADDR_W-1:TILE_A]);
      assign wr_row       = ROW_W'(i_wr_addr[ADDR_W-1:TILE_A]);
    end else begin : g_one_row
      assign rd_tile_addr = TILE_A'(i_rd_addr);
      assign wr_tile_addr = TILE_A'(i_wr_addr);
      assign rd_row       = '0;
      assign wr_row       = '0;
    end

    assign wr_data_pad = PAD_W'(i_wr_data);

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    assign o_rd_data = rd_rows[rd_row_r][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ren;
      logic tile_wen;

      assign tile_ren = i_rd_en && (rd_row == ROW_W'(r));
      assign tile_wen = i_wr_en && (wr_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_W-1:0] tile_wdata;
        logic [TILE_W-1:0] tile_rdata;

        assign tile_wdata                   = wr_data_pad[c*TILE_W+:TILE_W];
        assign rd_rows[r][c*TILE_W+:TILE_W] = tile_rdata;

        case (MACRO)
          0: begin : g_m
            fakeregfile_32x46 u_ram (
                .rclk     (i_clk),
                .ren_in   (tile_ren),
                .raddr_in (rd_tile_addr),
                .rdata_out(tile_rdata),
                .wclk     (i_clk),
                .wen_in   (tile_wen),
                .waddr_in (wr_tile_addr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_W{1'b1}})
            );
          end
          1: begin : g_m
            fakeregfile_64x64 u_ram (
                .rclk     (i_clk),
                .ren_in   (tile_ren),
                .raddr_in (rd_tile_addr),
                .rdata_out(tile_rdata),
                .wclk     (i_clk),
                .wen_in   (tile_wen),
                .waddr_in (wr_tile_addr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_W{1'b1}})
            );
          end
          default:
          begin : g_m
            fakeregfile_128x64 u_ram (
                .rclk     (i_clk),
                .ren_in   (tile_ren),
                .raddr_in (rd_tile_addr),
                .rdata_out(tile_rdata),
                .wclk     (i_clk),
                .wen_in   (tile_wen),
                .waddr_in (wr_tile_addr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_W{1'b1}})
            );
          end
        endcase
      end
    end

  end

`ifndef SYNTHESIS
  // The enables come from flops that take their reset at the first clock
  // edge, so the checks start one edge later. An access at that edge is
  // harmless, because no reader relies on RAM contents across a reset.
  a_rd_range :
  assert property (@(posedge i_clk) 1'b1 ##1 i_rd_en |-> (int'(i_rd_addr) < DEPTH));
  a_wr_range :
  assert property (@(posedge i_clk) 1'b1 ##1 i_wr_en |-> (int'(i_wr_addr) < DEPTH));
`endif

endmodule
