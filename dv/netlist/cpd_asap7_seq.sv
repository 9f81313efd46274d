// =============================================================================
// cpd_asap7_seq.sv : two-state ASAP7 flop and latch models for Verilator
// =============================================================================

// These models replace the PDK's flops and latches in the two-state gate
// build, where X never occurs and the PDK's table primitives only cost time:
// each of them is evaluated on every change of its data input. Scan flops
// and clock gates are left out because the flow never maps to them.

// ---------------------------------------------------------------------------
// Flops
// ---------------------------------------------------------------------------
module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(negedge CLK) QN <= ~D;

endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(negedge CLK) QN <= ~D;

endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(negedge CLK) QN <= ~D;

endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(negedge CLK) Q <= D;

endmodule

// Both controls low give a low output, as in the PDK model. Releasing one
// control while the other stays low is not modelled, because the design has
// synchronous resets only.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule

// ---------------------------------------------------------------------------
// Latches
// ---------------------------------------------------------------------------
module DHLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always_latch if (CLK) Q = D;

endmodule

module DHLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always_latch if (CLK) Q = D;

endmodule

module DHLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always_latch if (CLK) Q = D;

endmodule

module DLLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always_latch if (!CLK) Q = D;

endmodule

module DLLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always_latch if (!CLK) Q = D;

endmodule

module DLLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always_latch if (!CLK) Q = D;

endmodule
