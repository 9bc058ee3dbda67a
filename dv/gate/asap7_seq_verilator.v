// The flops and latches of the ASAP7 SEQ library that the netlists use, restated from the
// library's tables for the Verilator build, which reads no UDP. Icarus reads the library itself.
`timescale 1ns / 10ps

// Set wins over reset when both are low, as in the library's table. The output follows the reset
// levels as well as the edges, so a reset that is low from time zero holds the flop at once, as in
// the library, although no edge has been seen.
module DFFASRHQNx1_ASAP7_75t_R (
    output QN,
    input  D,
    input  RESETN,
    input  SETN,
    input  CLK
);

  reg q;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) q <= 1'b1;
    else if (!RESETN) q <= 1'b0;
    else q <= D;
  end

  assign QN = !SETN ? 1'b0 : !RESETN ? 1'b1 : ~q;

endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) Q <= D;

endmodule

module DHLx1_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @* if (CLK) Q = D;

endmodule

module DLLx1_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @* if (!CLK) Q = D;

endmodule
