module hfh_buf_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic conflict_i,
    input logic read_turn_i
);

  covergroup buf_read_conflict_cg @(posedge clk_i);
    option.per_instance = 0;
    both_lanes_one_bank: coverpoint read_turn_i iff (rst_ni && conflict_i) {
      bins lane_0_waits = {1'b0}; bins lane_1_waits = {1'b1};
    }
  endgroup

  buf_read_conflict_cg buf_read_conflict = new();

endmodule

bind hfh_buf hfh_buf_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .conflict_i(cell_read_valid_i[0] && cell_read_valid_i[NumLanes-1] && bank_of(
        cell_read_cell_i[0]
    ) == bank_of(
        cell_read_cell_i[NumLanes-1]
    )),
    .read_turn_i(read_turn_q)
);
