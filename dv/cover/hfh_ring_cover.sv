module hfh_ring_cover #(
    parameter int unsigned Rings = 17
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       write_error_i,
    input logic       quiesce_busy_i,
    input logic [1:0] ring_state_i  [Rings]
);

  // a state counts when any ring is in it
  logic [2:0] state_present;
  always_comb begin
    state_present = '0;
    for (int unsigned r = 0; r < Rings; r++) begin
      state_present = state_present | 3'(4'b0001 << ring_state_i[r]);
    end
  end

  covergroup ring_stop_cg @(posedge clk_i);
    option.per_instance = 0;
    write_error: coverpoint write_error_i iff (rst_ni) {bins hit = {1'b1};}
    quiesce_with_writes_outstanding: coverpoint quiesce_busy_i iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  ring_stop_cg       ring_stop = new();

  // state cut by a reset, one bit per state
  logic              reset_sample;
  logic        [2:0] reset_state;

  hfh_reset_capture #(
      .Width(3)
  ) u_reset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .state_i (state_present),
      .sample_o(reset_sample),
      .state_o (reset_state)
  );

  covergroup ring_reset_cg with function sample (logic [2:0] state);
    option.per_instance = 0;
    off: coverpoint state[0] {bins hit = {1'b1};}
    on: coverpoint state[1] {bins hit = {1'b1};}
    drain: coverpoint state[2] {bins hit = {1'b1};}
  endgroup

  ring_reset_cg ring_reset = new();

  always @(posedge clk_i) begin
    if (reset_sample) begin
      ring_reset.sample(reset_state);
    end
  end

endmodule

bind hfh_ring hfh_ring_cover #(
    .Rings(Rings)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .write_error_i (error_valid),
    .quiesce_busy_i(quiesce && track_busy != '0),
    .ring_state_i  (ring_state_q)
);
