module hfh_buf_props #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          cell_write_valid_i[CFG.num_lanes],
    input hfh_pkg::hfh_cell_write_t                      cell_write_i      [CFG.num_lanes],
    input logic                     [hfh_pkg::CellW-1:0] cell_write_cell_o [CFG.num_lanes],
    input logic                                          link_write_valid_i[CFG.num_lanes],
    input hfh_pkg::hfh_link_write_t                      link_write_i      [CFG.num_lanes],
    input logic                                          cell_read_valid_i [CFG.num_lanes],
    input logic                     [hfh_pkg::CellW-1:0] cell_read_cell_i  [CFG.num_lanes],
    input logic                                          cell_read_ready_o [CFG.num_lanes],
    input logic                     [hfh_pkg::CellW-1:0] cell_link_o       [CFG.num_lanes]
);

  hfh_buf_link_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_write_valid_i(cell_write_valid_i),
      .cell_write_i      (cell_write_i),
      .cell_write_cell_o (cell_write_cell_o),
      .link_write_valid_i(link_write_valid_i),
      .link_write_i      (link_write_i),
      .cell_read_valid_i (cell_read_valid_i),
      .cell_read_cell_i  (cell_read_cell_i),
      .cell_read_ready_o (cell_read_ready_o),
      .cell_link_o       (cell_link_o)
  );

  // a link set in one cycle is read back from the next
  for (genvar l = 0; l < CFG.num_lanes; l++) begin : gen_lane
    buf_link_reads_back_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_check.read_known[l] |=> cell_link_o[l] == $past(
        u_check.read_expected[l]
    ));
  end

endmodule

bind hfh_buf hfh_buf_props #(
    .CFG(CFG)
) u_buf_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cell_write_valid_i(cell_write_valid_i),
    .cell_write_i      (cell_write_i),
    .cell_write_cell_o (cell_write_cell_o),
    .link_write_valid_i(link_write_valid_i),
    .link_write_i      (link_write_i),
    .cell_read_valid_i (cell_read_valid_i),
    .cell_read_cell_i  (cell_read_cell_i),
    .cell_read_ready_o (cell_read_ready_o),
    .cell_link_o       (cell_link_o)
);
