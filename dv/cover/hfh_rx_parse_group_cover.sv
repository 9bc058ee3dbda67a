module hfh_rx_parse_group_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic stash_insert_i,
    input logic full_i,
    input logic [1:0] state_i
);

  logic [3:0] state_present;
  assign state_present = 4'b0001 << state_i;

  covergroup rx_parse_group_cg @(posedge clk_i);
    option.per_instance = 0;
    stash_insert: coverpoint stash_insert_i iff (rst_ni) {bins hit = {1'b1};}
    group_full: coverpoint full_i iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  rx_parse_group_cg       rx_parse_group = new();

  // state cut by a reset, one bit per state
  logic                   reset_sample;
  logic             [3:0] reset_state;

  hfh_reset_capture #(
      .Width(4)
  ) u_reset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .state_i (state_present),
      .sample_o(reset_sample),
      .state_o (reset_state)
  );

  covergroup rx_parse_group_reset_cg with function sample (logic [3:0] state);
    option.per_instance = 0;
    table_clear: coverpoint state[0] {bins hit = {1'b1};}
    idle: coverpoint state[1] {bins hit = {1'b1};}
    read: coverpoint state[2] {bins hit = {1'b1};}
    evaluate: coverpoint state[3] {bins hit = {1'b1};}
  endgroup

  rx_parse_group_reset_cg rx_parse_group_reset = new();

  always @(posedge clk_i) begin
    if (reset_sample) begin
      rx_parse_group_reset.sample(reset_state);
    end
  end

endmodule

bind hfh_rx_parse_group hfh_rx_parse_group_cover u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .stash_insert_i(eval && insert_stash),
    .full_i        (eval && rsp.status == hfh_pkg::GROUP_FULL),
    .state_i       (2'(state_q))
);
