module hfh_ram_1r1w #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] write_addr_i,
    input  logic [WIDTH-1:0] write_data_i,
    input  logic             read_i,
    input  logic [AddrW-1:0] read_addr_i,
    output logic [WIDTH-1:0] read_data_o
);

  // behavioral model, one-cycle read latency, read during write of the same address returns old data
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      mem[write_addr_i] <= write_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_data_o <= mem[read_addr_i];
    end
  end

`ifndef SYNTHESIS
  // only a depth below the address range can be overrun
  if (DEPTH < (1 << AddrW)) begin : gen_range_check
    write_addr_in_range_a :
    assert property (@(posedge clk_i) write_i |-> 32'(write_addr_i) < DEPTH);

    read_addr_in_range_a :
    assert property (@(posedge clk_i) read_i |-> 32'(read_addr_i) < DEPTH);
  end
`endif

endmodule
