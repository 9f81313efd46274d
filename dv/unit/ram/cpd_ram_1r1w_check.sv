// =============================================================================
// cpd_ram_1r1w_check.sv : random check of one 1R1W RAM size
// =============================================================================

module cpd_ram_1r1w_check #(
    parameter int DEPTH      = 64,
    parameter int WIDTH      = 32,
    parameter int CYCLES     = 4000,
    parameter int SEED       = 1,
    parameter int EXP_TILE_D = 0,
    parameter int EXP_TILE_W = 0
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  logic [ WIDTH-1:0] ref_mem      [DEPTH];
  logic [ WIDTH-1:0] expect_data;
  logic              expect_valid;
  int                reads;
  int                collisions;

  cpd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  // ---------------------------------------------------------------------------
  // Mapping
  // ---------------------------------------------------------------------------
  if (EXP_TILE_D > 0) begin : g_mapped
    initial begin
      if (u_dut.g_macros.TILE_D != EXP_TILE_D || u_dut.g_macros.TILE_W != EXP_TILE_W) begin
        $error("1r1w %0dx%0d: macro %0dx%0d, expected %0dx%0d", DEPTH, WIDTH,
               u_dut.g_macros.TILE_D, u_dut.g_macros.TILE_W, EXP_TILE_D, EXP_TILE_W);
        o_errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus and reference
  // ---------------------------------------------------------------------------
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic check_read();
    if (expect_valid) begin
      reads++;
      if (rd_data !== expect_data) begin
        o_errors++;
        if (o_errors <= 5) begin
          $error("1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expect_data);
        end
      end
    end
  endtask

  initial begin
    void'($urandom(SEED));
    o_done       = 1'b0;
    o_errors     = 0;
    reads        = 0;
    collisions   = 0;
    rd_en        = 1'b0;
    rd_addr      = '0;
    wr_en        = 1'b0;
    wr_addr      = '0;
    wr_data      = '0;
    expect_valid = 1'b0;

    // Fill every word
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge i_clk);
      wr_en          = 1'b1;
      wr_addr        = ADDR_W'(index);
      wr_data        = random_word();
      ref_mem[index] = wr_data;
    end

    // Random traffic, a quarter of it reading the address being written
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      check_read();
      rd_en = ($urandom_range(0, 3) != 0);
      wr_en = ($urandom_range(0, 3) != 0);
      wr_addr = ($urandom_range(0, 1) == 1) ? ADDR_W'($urandom_range(0, 3)) :
          ADDR_W'($urandom_range(0, DEPTH - 1));
      rd_addr = ($urandom_range(0, 3) == 0) ? wr_addr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_data = random_word();
      if (rd_en && wr_en && rd_addr == wr_addr) begin
        collisions++;
      end
      expect_valid = rd_en;
      expect_data  = ref_mem[rd_addr];
      if (wr_en) begin
        ref_mem[wr_addr] = wr_data;
      end
    end

    @(negedge i_clk);
    check_read();
    rd_en = 1'b0;
    wr_en = 1'b0;
    @(negedge i_clk);
    if (reads < CYCLES / 2 || collisions < CYCLES / 32) begin
      $error("1r1w %0dx%0d: only %0d reads and %0d collisions checked", DEPTH, WIDTH, reads,
             collisions);
      o_errors++;
    end
    $display("1r1w %4dx%-4d %6d reads checked, %0d on the write address, %0d errors", DEPTH, WIDTH,
             reads, collisions, o_errors);
    o_done = 1'b1;
  end

endmodule
