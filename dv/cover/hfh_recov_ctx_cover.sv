module hfh_recov_ctx_cover #(
    parameter int unsigned NumContexts = 64
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] state_i[NumContexts]
);

  // a state counts when any context is in it
  logic [6:0] state_present;
  always_comb begin
    state_present = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      state_present = state_present | 7'(8'b0000_0001 << state_i[c]);
    end
  end

  // state cut by a reset, one bit per state
  logic       reset_sample;
  logic [6:0] reset_state;

  hfh_reset_capture #(
      .Width(7)
  ) u_reset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .state_i (state_present),
      .sample_o(reset_sample),
      .state_o (reset_state)
  );

  covergroup recov_ctx_reset_cg with function sample (logic [6:0] state);
    option.per_instance = 0;
    free: coverpoint state[0] {bins hit = {1'b1};}
    query: coverpoint state[1] {bins hit = {1'b1};}
    range_wait: coverpoint state[2] {bins hit = {1'b1};}
    issue: coverpoint state[3] {bins hit = {1'b1};}
    issuing: coverpoint state[4] {bins hit = {1'b1};}
    outstanding: coverpoint state[5] {bins hit = {1'b1};}
    lost_wait: coverpoint state[6] {bins hit = {1'b1};}
  endgroup

  recov_ctx_reset_cg recov_ctx_reset = new();

  always @(posedge clk_i) begin
    if (reset_sample) begin
      recov_ctx_reset.sample(reset_state);
    end
  end

endmodule

bind hfh_recov_ctx hfh_recov_ctx_cover #(
    .NumContexts(NumContexts)
) u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .state_i(state_q)
);
