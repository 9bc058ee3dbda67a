module hfh_ring_pop_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic marker_i,
    input logic exact_end_i
);

  covergroup ring_end_cg @(posedge clk_i);
    option.per_instance = 0;
    wrap_marker: coverpoint marker_i iff (rst_ni) {bins hit = {1'b1};}
    exact_end: coverpoint exact_end_i iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  ring_end_cg ring_end = new();

endmodule

bind hfh_ring_pop hfh_ring_pop_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .marker_i   (action && action_marker),
    .exact_end_i(action && head.sop && !wrap && {15'd0, head.bytes} == tail)
);
