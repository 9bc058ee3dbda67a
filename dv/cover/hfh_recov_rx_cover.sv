module hfh_recov_rx_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic format_i,
    input logic context_i,
    input logic generation_i,
    input logic credit_i,
    input logic [1:0] state_i
);

  logic [3:0] state_present;
  assign state_present = 4'b0001 << state_i;

  covergroup recov_header_drop_cg @(posedge clk_i);
    option.per_instance = 0;
    format: coverpoint format_i iff (rst_ni) {bins dropped = {1'b1};}
    request_context: coverpoint context_i iff (rst_ni) {bins dropped = {1'b1};}
    generation: coverpoint generation_i iff (rst_ni) {bins dropped = {1'b1};}
    credit: coverpoint credit_i iff (rst_ni) {bins dropped = {1'b1};}
  endgroup

  recov_header_drop_cg       recov_header_drop = new();

  // state cut by a reset, one bit per state
  logic                      reset_sample;
  logic                [3:0] reset_state;

  hfh_reset_capture #(
      .Width(4)
  ) u_reset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .state_i (state_present),
      .sample_o(reset_sample),
      .state_o (reset_state)
  );

  covergroup recov_rx_reset_cg with function sample (logic [3:0] state);
    option.per_instance = 0;
    resync: coverpoint state[0] {bins hit = {1'b1};}
    header: coverpoint state[1] {bins hit = {1'b1};}
    forward: coverpoint state[2] {bins hit = {1'b1};}
    skip: coverpoint state[3] {bins hit = {1'b1};}
  endgroup

  recov_rx_reset_cg recov_rx_reset = new();

  always @(posedge clk_i) begin
    if (reset_sample) begin
      recov_rx_reset.sample(reset_state);
    end
  end

endmodule

bind hfh_recov_rx hfh_recov_rx_cover u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .format_i    (stat_format_o),
    .context_i   (stat_context_o),
    .generation_i(stat_generation_o),
    .credit_i    (stat_credit_o),
    .state_i     (2'(state_q))
);
