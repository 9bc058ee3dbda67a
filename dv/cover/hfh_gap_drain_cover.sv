module hfh_gap_drain_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic append_empty_i
);

  covergroup gap_drain_cg @(posedge clk_i);
    option.per_instance = 0;
    append_as_list_empties: coverpoint append_empty_i iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  gap_drain_cg gap_drain = new();

endmodule

bind hfh_gap_drain hfh_gap_drain_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .append_empty_i(engine_take && take_tail && append_valid_i && append_channel_i == channel_q
        && append_bank_i == bank_q[channel_q])
);
