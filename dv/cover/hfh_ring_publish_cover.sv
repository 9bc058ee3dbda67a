module hfh_ring_publish_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic timer_i,
    input logic threshold_i,
    input logic urgent_i
);

  covergroup ring_publish_rule_cg @(posedge clk_i);
    option.per_instance = 0;
    timer: coverpoint timer_i iff (rst_ni) {bins hit = {1'b1};}
    threshold: coverpoint threshold_i iff (rst_ni) {bins hit = {1'b1};}
    urgent_record: coverpoint urgent_i iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  ring_publish_rule_cg ring_publish_rule = new();

endmodule

bind hfh_ring_publish hfh_ring_publish_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .timer_i    (expire != '0),
    .threshold_i(check_valid_q && check_low && !check_urgent_q),
    .urgent_i   (check_valid_q && check_urgent_q)
);
