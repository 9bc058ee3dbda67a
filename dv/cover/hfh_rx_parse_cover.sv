module hfh_rx_parse_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       drop_valid_i,
    input logic [3:0] drop_reason_i,
    input logic       accepted_i
);

  covergroup rx_parse_frame_check_cg @(posedge clk_i);
    option.per_instance = 0;
    dropped: coverpoint drop_reason_i iff (rst_ni && drop_valid_i) {
      bins not_ipv4 = {4'd0};
      bins not_udp = {4'd1};
      bins fragment = {4'd2};
      bins checksum = {4'd3};
      bins length = {4'd4};
      bins runt = {4'd5};
      bins no_group = {4'd6};
      bins mac_error = {4'd7};
      bins disabled = {4'd8};
    }
    accepted: coverpoint accepted_i iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  rx_parse_frame_check_cg rx_parse_frame_check = new();

endmodule

bind hfh_rx_parse hfh_rx_parse_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .drop_valid_i (drop_valid_o),
    .drop_reason_i(4'(drop_reason_o)),
    .accepted_i   (accepted_o)
);
