(* blackbox *)
module hfh_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter AddrW = 6,
    parameter Tiled = 0
) (
    input              clk_i,
    input              write_i,
    input  [AddrW-1:0] write_addr_i,
    input  [WIDTH-1:0] write_data_i,
    input              read_i,
    input  [AddrW-1:0] read_addr_i,
    output [WIDTH-1:0] read_data_o
);
endmodule
