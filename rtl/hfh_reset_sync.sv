module hfh_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // Simulation starts the stages released, so the first fall of rst_ni is also a falling edge of
  // rst_no and every flop behind it takes its reset at once. A random start at 0 would give them
  // no edge, and they would keep random values until the first clock edge.
`ifdef SYNTHESIS
  logic [STAGES-1:0] sync_q;
`else
  /* verilator lint_off PROCASSINIT */
  logic [STAGES-1:0] sync_q = '1;
  /* verilator lint_on PROCASSINIT */
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

`ifndef SYNTHESIS
  stages_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) STAGES >= 2);
`endif

endmodule
