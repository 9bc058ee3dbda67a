module hfh_recov_route_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic session_i,
    input logic [1:0] step_i
);

  logic [2:0] state_present;
  assign state_present = 3'(4'b0001 << step_i);

  covergroup recov_session_drop_cg @(posedge clk_i);
    option.per_instance = 0;
    session: coverpoint session_i iff (rst_ni) {bins dropped = {1'b1};}
  endgroup

  recov_session_drop_cg       recov_session_drop = new();

  // state cut by a reset, one bit per state
  logic                       reset_sample;
  logic                 [2:0] reset_state;

  hfh_reset_capture #(
      .Width(3)
  ) u_reset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .state_i (state_present),
      .sample_o(reset_sample),
      .state_o (reset_state)
  );

  covergroup recov_route_reset_cg with function sample (logic [2:0] state);
    option.per_instance = 0;
    snapshot_begin: coverpoint state[0] {bins hit = {1'b1};}
    message: coverpoint state[1] {bins hit = {1'b1};}
    snapshot_end: coverpoint state[2] {bins hit = {1'b1};}
  endgroup

  recov_route_reset_cg recov_route_reset = new();

  always @(posedge clk_i) begin
    if (reset_sample) begin
      recov_route_reset.sample(reset_state);
    end
  end

endmodule

bind hfh_recov_route hfh_recov_route_cover u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .session_i(stat_session_o),
    .step_i   (2'(step_q))
);
