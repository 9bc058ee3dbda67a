module hfh_recov_alloc_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic every_context_busy_i
);

  covergroup recov_alloc_cg @(posedge clk_i);
    option.per_instance = 0;
    pending_slot_every_context_busy: coverpoint every_context_busy_i iff (rst_ni) {
      bins hit = {1'b1};
    }
  endgroup

  recov_alloc_cg recov_alloc = new();

endmodule

bind hfh_recov_alloc hfh_recov_alloc_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .every_context_busy_i(group_valid_q && !alloc_go_o
        && (pending_q[group_q*GroupSize+:GroupSize]
        & ~pending_clear[group_q*GroupSize+:GroupSize]) != '0)
);
