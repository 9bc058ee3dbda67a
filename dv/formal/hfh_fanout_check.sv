module hfh_fanout_check #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    // packets are remembered by the low bits of their number, beside the number itself
    parameter int unsigned PACKET_BITS = 8,
    parameter int unsigned NUMBER_BITS = hfh_pkg::PositionW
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

  import hfh_pkg::*;

  localparam int unsigned NumRings = CFG.num_rings;
  localparam int unsigned NumChannels = CFG.num_channels;
  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned Packets = 1 << PACKET_BITS;

  function automatic logic checked_kind(input hfh_kind_e kind);
    return kind == KIND_MESSAGE || kind == KIND_HEARTBEAT || kind == KIND_GAP ||
        kind == KIND_SNAP_BEGIN;
  endfunction

  // packets that the lanes sent whole, by channel and number
  logic [    Packets-1:0] complete_q  [NumChannels];
  logic [NUMBER_BITS-1:0] number_q    [NumChannels] [Packets];
  logic [     IndexW-1:0] next_index_q[NumChannels];
  logic                   in_packet_q [NumChannels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        complete_q[c]   <= '0;
        next_index_q[c] <= '0;
        in_packet_q[c]  <= 1'b0;
      end
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (lane_valid_i[l] && lane_flit_i[l].sop &&
            32'(lane_flit_i[l].item.channel) < NumChannels) begin
          hfh_item_t item;
          item = lane_flit_i[l].item;
          if (item.kind == KIND_MESSAGE && item.packet_mode) begin
            if (item.first_in_packet || item.index == '0) begin
              complete_q[item.channel][item.position[PACKET_BITS-1:0]] <= item.last_in_packet;
              number_q[item.channel][item.position[PACKET_BITS-1:0]] <=
                  item.position[NUMBER_BITS-1:0];
              in_packet_q[item.channel] <= !item.last_in_packet;
              next_index_q[item.channel] <= item.index + 1'b1;
            end else if (in_packet_q[item.channel] && item.index == next_index_q[item.channel]) begin
              complete_q[item.channel][item.position[PACKET_BITS-1:0]] <= item.last_in_packet;
              in_packet_q[item.channel] <= !item.last_in_packet;
              next_index_q[item.channel] <= item.index + 1'b1;
            end else begin
              in_packet_q[item.channel] <= 1'b0;
            end
          end else begin
            in_packet_q[item.channel] <= 1'b0;
          end
        end
      end
    end
  end

  // items popped per ring and channel
  logic [    RingW-1:0] pop_ring_q         [       2];
  logic                 valid_q            [NumRings] [NumChannels];
  logic [PositionW-1:0] expected_q         [NumRings] [NumChannels];
  logic [   EpochW-1:0] epoch_q            [NumRings] [NumChannels];
  logic                 after_gap_q        [NumRings] [NumChannels];
  logic [PositionW-1:0] gap_last_q         [NumRings] [NumChannels];
  logic                 open_q             [NumRings] [NumChannels];
  logic [PositionW-1:0] packet_q           [NumRings] [NumChannels];
  logic [   IndexW-1:0] index_q            [NumRings] [NumChannels];
  logic                 enable_q           [NumRings];

  logic                 item_seen;
  logic [    RingW-1:0] last_ring_q;
  logic [ ChannelW-1:0] last_channel_q;
  logic [PositionW-1:0] last_packet_q;
  logic                 skipped_q;
  logic                 gap_start_wrong_q;
  logic                 gap_end_wrong_q;
  logic                 packet_hole_q;
  logic                 packet_tail_lost_q;

  assign item_seen = pop_flit_valid_o && pop_flit_o.sop && 32'(pop_ring_q[1]) < NumRings &&
      32'(pop_flit_o.item.channel) < NumChannels;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_ring_q[0]      <= '0;
      pop_ring_q[1]      <= '0;
      skipped_q          <= 1'b0;
      gap_start_wrong_q  <= 1'b0;
      gap_end_wrong_q    <= 1'b0;
      packet_hole_q      <= 1'b0;
      packet_tail_lost_q <= 1'b0;
      for (int unsigned r = 0; r < NumRings; r++) begin
        enable_q[r] <= 1'b0;
        for (int unsigned c = 0; c < NumChannels; c++) begin
          valid_q[r][c]     <= 1'b0;
          after_gap_q[r][c] <= 1'b0;
          open_q[r][c]      <= 1'b0;
        end
      end
    end else begin
      pop_ring_q[0]      <= pop_ring_i;
      pop_ring_q[1]      <= pop_ring_q[0];
      skipped_q          <= 1'b0;
      gap_start_wrong_q  <= 1'b0;
      gap_end_wrong_q    <= 1'b0;
      packet_hole_q      <= 1'b0;
      packet_tail_lost_q <= 1'b0;
      for (int unsigned r = 0; r < NumRings; r++) begin
        enable_q[r] <= ring_enable_i[r];
      end

      if (item_seen) begin
        hfh_item_t                 item;
        logic      [    RingW-1:0] r;
        logic      [ ChannelW-1:0] c;
        logic                      known;
        logic      [PositionW-1:0] next;
        item  = pop_flit_o.item;
        r     = pop_ring_q[1];
        c     = item.channel;
        known = valid_q[r][c] && epoch_q[r][c] == item.epoch;
        last_ring_q    <= r;
        last_channel_q <= c;
        last_packet_q  <= packet_q[r][c];

        // positions
        if (checked_kind(item.kind) && known && item.position > expected_q[r][c]) begin
          skipped_q <= 1'b1;
        end
        if (item.kind == KIND_GAP && item.delivery_drop && known &&
            item.position != expected_q[r][c]) begin
          gap_start_wrong_q <= 1'b1;
        end
        if (after_gap_q[r][c] && !(checked_kind(
                item.kind
            ) && item.position == gap_last_q[r][c] + 1'b1)) begin
          gap_end_wrong_q <= 1'b1;
        end
        after_gap_q[r][c] <= item.kind == KIND_GAP && item.delivery_drop;
        gap_last_q[r][c]  <= item.position_last;

        case (item.kind)
          KIND_MESSAGE: begin
            next = (item.packet_mode && !item.last_in_packet) ? item.position : item.position + 1'b1;
          end
          KIND_GAP:      next = item.position_last + 1'b1;
          KIND_SNAP_END: next = item.position + 1'b1;
          default:       next = item.position;
        endcase
        if (item.kind == KIND_SESSION || !known) begin
          valid_q[r][c]    <= item.kind != KIND_SNAP_MESSAGE;
          expected_q[r][c] <= next;
          epoch_q[r][c]    <= item.epoch;
        end else if (item.kind != KIND_SNAP_MESSAGE && next > expected_q[r][c]) begin
          expected_q[r][c] <= next;
        end

        // whole packets
        if (item.kind == KIND_MESSAGE && item.packet_mode &&
            !(item.first_in_packet || item.index == '0)) begin
          if (!(open_q[r][c] && packet_q[r][c] == item.position && index_q[r][c] == item.index)) begin
            packet_hole_q <= 1'b1;
          end
        end else if (open_q[r][c] && complete_q[c][packet_q[r][c][PACKET_BITS-1:0]] &&
                     number_q[c][packet_q[r][c][PACKET_BITS-1:0]] ==
                     packet_q[r][c][NUMBER_BITS-1:0]) begin
          packet_tail_lost_q <= 1'b1;
        end
        if (item.kind == KIND_MESSAGE && item.packet_mode) begin
          open_q[r][c]   <= !item.last_in_packet;
          packet_q[r][c] <= item.position;
          index_q[r][c]  <= item.index + 1'b1;
        end else begin
          open_q[r][c] <= 1'b0;
        end
      end

      // an enable starts every expectation of the ring afresh
      for (int unsigned r = 0; r < NumRings; r++) begin
        if (ring_enable_i[r] && !enable_q[r]) begin
          for (int unsigned c = 0; c < NumChannels; c++) begin
            valid_q[r][c]     <= 1'b0;
            after_gap_q[r][c] <= 1'b0;
            open_q[r][c]      <= 1'b0;
          end
        end
      end
    end
  end

  // positions and gaps
  fanout_no_silent_skip_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !skipped_q);

  fanout_gap_starts_at_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gap_start_wrong_q);

  fanout_gap_ends_before_item_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gap_end_wrong_q);

  // whole packets
  fanout_packet_has_no_hole_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !packet_hole_q);

  fanout_packet_keeps_its_tail_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !packet_tail_lost_q);

endmodule
