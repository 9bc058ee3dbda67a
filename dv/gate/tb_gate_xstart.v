`timescale 1ns / 10ps

module tb_gate_xstart;

  localparam integer ResetCycles = 16;
  localparam integer SettleCycles = 4;
  localparam integer CheckCycles = 64;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer unknown = 0;
  integer cycle;

  `include "xstart_ports.vh"

  always #2 clk = ~clk;

  // Every flop and RAM word starts at x, and the inputs hold x except where a port needs a value.
  // Outputs are sampled at the falling edge, away from the flops' clock edge.
  initial begin
    $display("x-start check of %m, ports:");
    show_ports;
    drive_in_reset;
    repeat (ResetCycles) @(negedge clk);
    check_outputs("in reset");
    if (unknown != 0) $fatal(1, "x-start: %0d control outputs unknown in reset", unknown);

    // release
    rst_n = 1'b1;
    drive_after_reset;
    repeat (SettleCycles) @(negedge clk);

    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      check_outputs("after reset");
      if (unknown != 0)
        $fatal(1, "x-start: %0d control outputs unknown %0d cycles after the release", unknown,
               SettleCycles + cycle);
      @(negedge clk);
    end
    $display("x-start: every checked output is 0 or 1 in reset and for %0d cycles from the %0dth",
             CheckCycles, SettleCycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
