module hfh_recov_issue_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] state_i
);

  logic [3:0] state_present;
  assign state_present = 4'b0001 << state_i;

  // state cut by a reset, one bit per state
  logic       reset_sample;
  logic [3:0] reset_state;

  hfh_reset_capture #(
      .Width(4)
  ) u_reset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .state_i (state_present),
      .sample_o(reset_sample),
      .state_o (reset_state)
  );

  covergroup recov_issue_reset_cg with function sample (logic [3:0] state);
    option.per_instance = 0;
    idle: coverpoint state[0] {bins hit = {1'b1};}
    read: coverpoint state[1] {bins hit = {1'b1};}
    send: coverpoint state[2] {bins hit = {1'b1};}
    wait_ack: coverpoint state[3] {bins hit = {1'b1};}
  endgroup

  recov_issue_reset_cg recov_issue_reset = new();

  always @(posedge clk_i) begin
    if (reset_sample) begin
      recov_issue_reset.sample(reset_state);
    end
  end

endmodule

bind hfh_recov_issue hfh_recov_issue_cover u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .state_i(2'(state_q))
);
