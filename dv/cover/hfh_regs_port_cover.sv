module hfh_regs_port_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] state_i
);

  logic [4:0] state_present;
  assign state_present = 5'(8'b0000_0001 << state_i);

  // state cut by a reset, one bit per state
  logic       reset_sample;
  logic [4:0] reset_state;

  hfh_reset_capture #(
      .Width(5)
  ) u_reset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .state_i (state_present),
      .sample_o(reset_sample),
      .state_o (reset_state)
  );

  covergroup regs_port_reset_cg with function sample (logic [4:0] state);
    option.per_instance = 0;
    idle: coverpoint state[0] {bins hit = {1'b1};}
    check: coverpoint state[1] {bins hit = {1'b1};}
    issue: coverpoint state[2] {bins hit = {1'b1};}
    wait_ack: coverpoint state[3] {bins hit = {1'b1};}
    done: coverpoint state[4] {bins hit = {1'b1};}
  endgroup

  regs_port_reset_cg regs_port_reset = new();

  always @(posedge clk_i) begin
    if (reset_sample) begin
      regs_port_reset.sample(reset_state);
    end
  end

endmodule

bind hfh_regs_port hfh_regs_port_cover u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .state_i(3'(state_q))
);
