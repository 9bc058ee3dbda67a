module hfh_ram_sp #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             enable_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] write_data_i,
    output logic [WIDTH-1:0] read_data_o
);

  // behavioral model, one-cycle read latency, a write leaves the read data unchanged
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_i) begin
        mem[addr_i] <= write_data_i;
      end else begin
        read_data_o <= mem[addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  // only a depth below the address range can be overrun
  if (DEPTH < (1 << AddrW)) begin : gen_range_check
    addr_in_range_a :
    assert property (@(posedge clk_i) enable_i |-> 32'(addr_i) < DEPTH);
  end
`endif

endmodule
