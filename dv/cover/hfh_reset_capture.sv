module hfh_reset_capture #(
    parameter int unsigned Width = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] state_i,
    output logic             sample_o,
    output logic [Width-1:0] state_o
);

  logic armed = 1'b0;
  logic in_reset_q = 1'b1;

  // The state is taken at the falling clock edge while out of reset, so an asynchronous reset
  // between two rising edges still finds the state that it cut.
  always @(negedge clk_i) begin
    if (rst_ni) begin
      state_o <= state_i;
      armed   <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    in_reset_q <= !rst_ni;
  end

  assign sample_o = armed && !rst_ni && !in_reset_q;

endmodule
