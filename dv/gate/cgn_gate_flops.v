// =============================================================================
// cgn_gate_flops.v
// ASAP7 flip-flop models for Verilator gate runs
// =============================================================================

// The UDP tables and timing-check delayed nets of the PDK sequential models
// are not evaluated by Verilator, so the flops the flow maps to are restated
// here. Icarus runs take the PDK models unchanged.

/* verilator lint_off DECLFILENAME */
/* verilator lint_off MULTITOP */

`timescale 1ns / 10ps

// -----------------------------------------------------------------------------
// Rising edge
// -----------------------------------------------------------------------------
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

// -----------------------------------------------------------------------------
// Rising edge, asynchronous set and reset
// -----------------------------------------------------------------------------
// RESETN low drives Q low (QN high), SETN low drives Q high
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule
