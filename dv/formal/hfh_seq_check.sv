module hfh_seq_check #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      lane_valid_o,
    input hfh_pkg::hfh_flit_t        lane_flit_o,
    input hfh_pkg::hfh_profile_t     profile_i    [CFG.num_profiles],
    input hfh_pkg::hfh_channel_cfg_t channel_cfg_i[CFG.num_channels]
);

  import hfh_pkg::*;

  localparam int unsigned NumChannels = CFG.num_channels;

  // last message delivered per channel, by position and index within the epoch
  logic                 valid_q      [NumChannels];
  logic [   EpochW-1:0] epoch_q      [NumChannels];
  logic [PositionW-1:0] position_q   [NumChannels];
  logic [   IndexW-1:0] index_q      [NumChannels];

  logic                 message_seen;
  logic                 session_seen;
  logic                 known;
  logic                 ahead;
  logic                 same;
  logic                 repeated_q;
  logic                 backwards_q;

  // Positions are w-bit values compared modulo 2^w with w from the channel's profile, so a
  // 32-bit sequence passes from 0xFFFFFFFF to 0 within one epoch.
  function automatic logic [PositionW-1:0] width_mask(input logic [3:0] bytes);
    logic [PositionW-1:0] mask;
    mask = '1;
    for (int unsigned b = 1; b < PositionW / 8; b++) begin
      if (32'(bytes) == b) mask = PositionW'((64'd1 << (8 * b)) - 64'd1);
    end
    return mask;
  endfunction

  always_comb begin
    logic [ ChannelW-1:0] channel;
    logic [PositionW-1:0] mask;
    logic [PositionW-1:0] half;
    logic [PositionW-1:0] step;
    channel = lane_flit_o.item.channel;
    message_seen = lane_valid_o && lane_flit_o.sop && lane_flit_o.item.kind == KIND_MESSAGE &&
        32'(channel) < NumChannels;
    session_seen = lane_valid_o && lane_flit_o.sop && lane_flit_o.item.kind == KIND_SESSION &&
        32'(channel) < NumChannels;
    known = valid_q[channel] && epoch_q[channel] == lane_flit_o.item.epoch;
    mask = width_mask(profile_i[channel_cfg_i[channel].profile].sequence_bytes);
    half = (mask >> 1) + PositionW'(1);
    step = (lane_flit_o.item.position - position_q[channel]) & mask;
    same = step == '0 && lane_flit_o.item.index == index_q[channel];
    ahead = step != '0 && step < half || step == '0 && lane_flit_o.item.index > index_q[channel];
  end

  // A SESSION item starts the channel's expectation afresh, because a channel enabled again
  // restarts at epoch 0 and may reuse an epoch of its previous life.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repeated_q  <= 1'b0;
      backwards_q <= 1'b0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        valid_q[c]    <= 1'b0;
        epoch_q[c]    <= '0;
        position_q[c] <= '0;
        index_q[c]    <= '0;
      end
    end else begin
      repeated_q  <= message_seen && known && same;
      backwards_q <= message_seen && known && !same && !ahead;
      if (session_seen) begin
        valid_q[lane_flit_o.item.channel] <= 1'b0;
      end
      if (message_seen) begin
        valid_q[lane_flit_o.item.channel] <= 1'b1;
        epoch_q[lane_flit_o.item.channel] <= lane_flit_o.item.epoch;
        if (!known || ahead) begin
          position_q[lane_flit_o.item.channel] <= lane_flit_o.item.position;
          index_q[lane_flit_o.item.channel]    <= lane_flit_o.item.index;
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
