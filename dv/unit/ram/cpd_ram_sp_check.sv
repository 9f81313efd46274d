// =============================================================================
// cpd_ram_sp_check.sv : random check of one single-port RAM size
// =============================================================================

module cpd_ram_sp_check #(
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] ref_mem      [DEPTH];
  logic [ WIDTH-1:0] expect_data;
  logic              expect_valid;
  int                reads;

  cpd_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // Mapping
  // ---------------------------------------------------------------------------
  if (EXP_TILE_D > 0) begin : g_mapped
    initial begin
      if (u_dut.g_macros.TILE_D != EXP_TILE_D || u_dut.g_macros.TILE_W != EXP_TILE_W) begin
        $error("sp %0dx%0d: macro %0dx%0d, expected %0dx%0d", DEPTH, WIDTH, u_dut.g_macros.TILE_D,
               u_dut.g_macros.TILE_W, EXP_TILE_D, EXP_TILE_W);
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
      if (rdata !== expect_data) begin
        o_errors++;
        if (o_errors <= 5) begin
          $error("sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expect_data);
        end
      end
    end
  endtask

  initial begin
    void'($urandom(SEED));
    o_done       = 1'b0;
    o_errors     = 0;
    reads        = 0;
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    expect_valid = 1'b0;

    // Fill every word
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge i_clk);
      en             = 1'b1;
      we             = 1'b1;
      addr           = ADDR_W'(index);
      wdata          = random_word();
      ref_mem[index] = wdata;
    end

    // Random traffic, half of it on a few addresses
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      check_read();
      en = ($urandom_range(0, 7) != 0);
      we = $urandom_range(0, 1) == 1;
      addr = ($urandom_range(0, 1) == 1) ? ADDR_W'($urandom_range(0, 3)) :
          ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      expect_valid = en && !we;
      expect_data = ref_mem[addr];
      if (en && we) begin
        ref_mem[addr] = wdata;
      end
    end

    @(negedge i_clk);
    check_read();
    en = 1'b0;
    @(negedge i_clk);
    if (reads < CYCLES / 4) begin
      $error("sp %0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads);
      o_errors++;
    end
    $display("sp   %4dx%-4d %6d reads checked, %0d errors", DEPTH, WIDTH, reads, o_errors);
    o_done = 1'b1;
  end

endmodule
