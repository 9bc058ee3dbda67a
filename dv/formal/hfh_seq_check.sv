module hfh_seq_check #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               lane_valid_o,
    input hfh_pkg::hfh_flit_t lane_flit_o
);

  import hfh_pkg::*;

  localparam int unsigned NumChannels = CFG.num_channels;
  localparam int unsigned KeyW = PositionW + IndexW;

  // last message delivered per channel, by position and index within the epoch
  logic              valid_q      [NumChannels];
  logic [EpochW-1:0] epoch_q      [NumChannels];
  logic [  KeyW-1:0] key_q        [NumChannels];

  logic              message_seen;
  logic [  KeyW-1:0] key;
  logic              known;
  logic              repeated_q;
  logic              backwards_q;

  always_comb begin
    message_seen = lane_valid_o && lane_flit_o.sop && lane_flit_o.item.kind == KIND_MESSAGE &&
        32'(lane_flit_o.item.channel) < NumChannels;
    key = {lane_flit_o.item.position, lane_flit_o.item.index};
    known = valid_q[lane_flit_o.item.channel] &&
        epoch_q[lane_flit_o.item.channel] == lane_flit_o.item.epoch;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repeated_q  <= 1'b0;
      backwards_q <= 1'b0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        valid_q[c] <= 1'b0;
        epoch_q[c] <= '0;
        key_q[c]   <= '0;
      end
    end else begin
      repeated_q  <= message_seen && known && key == key_q[lane_flit_o.item.channel];
      backwards_q <= message_seen && known && key < key_q[lane_flit_o.item.channel];
      if (message_seen) begin
        valid_q[lane_flit_o.item.channel] <= 1'b1;
        epoch_q[lane_flit_o.item.channel] <= lane_flit_o.item.epoch;
        if (!known || key > key_q[lane_flit_o.item.channel]) begin
          key_q[lane_flit_o.item.channel] <= key;
        end
      end
    end
  end

  // delivery
  seq_no_message_twice_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !repeated_q);

  seq_messages_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !backwards_q);

endmodule
