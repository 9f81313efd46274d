// =============================================================================
// cpd_fakeram_sp_model.sv : behaviour of a single-port PDK RAM macro
// =============================================================================

module cpd_fakeram_sp_model #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_r[DEPTH];

`ifdef CPD_RAM_RDW_NEW

  // Write through: the output shows the word just written
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
        rd_out         <= wd_in;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

`elsif CPD_RAM_RDW_X

  // Unknown output on a write, drawn afresh each write under two-state
  // simulation
  function automatic logic [WIDTH-1:0] unknown_word();
`ifdef VERILATOR
    logic [WIDTH-1:0] word;
    word = '0;
    for (int k = 0; k < WIDTH; k += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
`else
    return 'x;
`endif
  endfunction

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
        rd_out         <= unknown_word();
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

`else

  // The output is left unknown on a write, because the macro's library does
  // not define it, and it holds while the macro is not enabled.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
        rd_out         <= 'x;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

`endif

`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));
`endif

endmodule
