module hfh_fanout_props #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    lane_valid_i    [CFG.num_lanes],
    input hfh_pkg::hfh_flit_t                      lane_flit_i     [CFG.num_lanes],
    input logic                                    ring_enable_i   [CFG.num_rings],
    input logic                                    pop_valid_i,
    input logic               [hfh_pkg::RingW-1:0] pop_ring_i,
    input logic                                    pop_flit_valid_o,
    input hfh_pkg::hfh_flit_t                      pop_flit_o
);

  hfh_fanout_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_valid_i    (lane_valid_i),
      .lane_flit_i     (lane_flit_i),
      .ring_enable_i   (ring_enable_i),
      .pop_valid_i     (pop_valid_i),
      .pop_ring_i      (pop_ring_i),
      .pop_flit_valid_o(pop_flit_valid_o),
      .pop_flit_o      (pop_flit_o)
  );

  // a pop returns its flit two cycles later
  fanout_pop_returns_flit_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_i |-> ##2 pop_flit_valid_o);

  // positions and gaps
  fanout_no_silent_skip_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_check.item_seen |=> !u_check.skipped_q);

  fanout_gap_range_exact_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.item_seen |=> !u_check.gap_start_wrong_q && !u_check.gap_end_wrong_q);

  // whole packets
  fanout_packet_whole_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.item_seen |=> !u_check.packet_hole_q && !u_check.packet_tail_lost_q)
  else
    $error(
        "ring %0d channel %0d: packet %0d broken (hole %0d, tail lost %0d)",
        u_check.last_ring_q,
        u_check.last_channel_q,
        u_check.last_packet_q,
        u_check.packet_hole_q,
        u_check.packet_tail_lost_q
    );

endmodule

bind hfh_fanout hfh_fanout_props #(
    .CFG(CFG)
) u_fanout_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .lane_valid_i    (lane_valid_i),
    .lane_flit_i     (lane_flit_i),
    .ring_enable_i   (ring_enable_i),
    .pop_valid_i     (pop_valid_i),
    .pop_ring_i      (pop_ring_i),
    .pop_flit_valid_o(pop_flit_valid_o),
    .pop_flit_o      (pop_flit_o)
);
