module hfh_seq_props #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      lane_valid_o,
    input hfh_pkg::hfh_flit_t        lane_flit_o,
    input hfh_pkg::hfh_profile_t     profile_i    [CFG.num_profiles],
    input hfh_pkg::hfh_channel_cfg_t channel_cfg_i[CFG.num_channels]
);

  hfh_seq_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lane_valid_o (lane_valid_o),
      .lane_flit_o  (lane_flit_o),
      .profile_i    (profile_i),
      .channel_cfg_i(channel_cfg_i)
  );

  // within an epoch a channel's messages leave once each and in order
  seq_message_delivered_once_in_order_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.message_seen && u_check.known |-> u_check.ahead);

endmodule

bind hfh_seq hfh_seq_props #(
    .CFG(CFG)
) u_seq_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lane_valid_o (lane_valid_o),
    .lane_flit_o  (lane_flit_o),
    .profile_i    (profile_i),
    .channel_cfg_i(channel_cfg_i)
);
