// The flops and latches of the ASAP7 SEQ library that the netlists use, restated from the
// library's tables for the Verilator build, which reads no UDP. Icarus reads the library itself.
`timescale 1ns / 10ps

// set wins over reset when both are low, as in the library's table
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input RESETN,
    input SETN,
    input CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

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
