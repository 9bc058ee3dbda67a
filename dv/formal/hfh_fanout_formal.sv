module hfh_fanout_formal
  import hfh_pkg::*;
#(
    parameter int unsigned QUEUE_BEATS = 128
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          lane_valid_in  [2],
    input hfh_item_t                     lane_item_in   [2],
    input logic                          packet_mode_in [2],
    input hfh_subscription_t             subscription_in[2],
    input logic                          pop_start_in,
    input logic              [RingW-1:0] pop_ring_in,
    input logic                          pop_lane_in
);

  localparam hfh_cfg_t Small = '{
      num_ports: 4,
      num_lanes: 2,
      num_channels: 2,
      num_rings: 2,
      num_cells: 8,
      num_banks: 2,
      queue_beats: QUEUE_BEATS,
      num_contexts: 16,
      group_sets: 64,
      group_ways: 4,
      stash_entries: 8,
      max_gaps: 4,
      num_profiles: 8,
      write_slots: 256,
      max_bursts: 64,
      port_desc_depth: 64,
      port_beat_depth: 128
  };

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // subscriptions and the packet mode of each lane's channel, fixed after the first cycle
  hfh_subscription_t subscription_q[2];
  logic              packet_mode_q [2];

  always_ff @(posedge clk_i) begin
    subscription_q <= subscription_in;
    packet_mode_q  <= packet_mode_in;
  end

  always_comb begin
    if (started) begin
      assume (subscription_in == subscription_q);
      assume (packet_mode_in == packet_mode_q);
    end
  end

  // hfh_seq: lane l carries channel l, an item's flits in order, and a packet's messages in order
  // with its number as their position
  logic      [1:0] remaining_q[2];
  hfh_item_t       last_q     [2];
  logic            open_q     [2];
  logic            lane_valid [2];
  hfh_flit_t       lane_flit  [2];

  function automatic logic [1:0] flits_of(input logic [LengthW-1:0] length);
    return (length > 16'd128) ? 2'd3 : (length > 16'd64) ? 2'd2 : 2'd1;
  endfunction

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      hfh_item_t item;
      item = lane_item_in[l];
      lane_valid[l] = lane_valid_in[l];
      lane_flit[l] = '0;
      lane_flit[l].sop = remaining_q[l] == '0;
      lane_flit[l].eop = remaining_q[l] == '0 ? flits_of(item.length) == 2'd1 :
          remaining_q[l] == 2'd1;
      lane_flit[l].item = remaining_q[l] == '0 ? item : last_q[l];
      if (rst_ni && lane_valid_in[l] && remaining_q[l] == '0) begin
        assume (item.channel == ChannelW'(l));
        assume (item.epoch == '0);
        assume (32'(item.length) <= 192);
        assume (item.packet_mode == (packet_mode_q[l] && item.kind == KIND_MESSAGE));
        assume (item.kind inside {KIND_MESSAGE, KIND_HEARTBEAT, KIND_GAP, KIND_SESSION,
                                  KIND_SNAP_BEGIN, KIND_SNAP_MESSAGE, KIND_SNAP_END});
        assume (item.position < 64'd1024 && item.position_last < 64'd1024);
        if (item.packet_mode) begin
          assume (item.first_in_packet == (item.index == '0));
          assume (32'(item.packet_flits) >= 32'(flits_of(item.length)));
          assume (32'(item.packet_flits) <= 40);
          if (item.index != '0) begin
            assume (open_q[l] && item.index == last_q[l].index + 1'b1 &&
                    item.position == last_q[l].position &&
                    item.packet_flits == last_q[l].packet_flits);
          end
        end else begin
          assume (item.index == '0 && !item.first_in_packet && !item.last_in_packet);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < 2; l++) begin
        remaining_q[l] <= '0;
        last_q[l]      <= '0;
        open_q[l]      <= 1'b0;
      end
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (lane_valid_in[l]) begin
          if (remaining_q[l] == '0) begin
            remaining_q[l] <= flits_of(lane_item_in[l].length) - 1'b1;
            last_q[l]      <= lane_item_in[l];
            open_q[l]      <= lane_item_in[l].packet_mode && !lane_item_in[l].last_in_packet;
          end else begin
            remaining_q[l] <= remaining_q[l] - 1'b1;
          end
        end
      end
    end
  end

  // hfh_sched: the head record of a queue with an item, its flits back to back on one ring and lane.
  // A queue rests three cycles after a record, except that the record after the head, known from
  // queue_next_bytes_o, can follow at once while the queue holds two items.
  logic             queue_present        [2][2];
  logic             queue_more           [2][2];
  logic             queue_next_valid     [2][2];
  logic [     16:0] queue_next_bytes     [2][2];
  logic [     16:0] queue_head_bytes     [2][2];
  logic [      1:0] pop_remaining_q;
  logic [      1:0] rest_q               [2][2];
  logic             follow_q;
  logic [     16:0] follow_bytes_q;
  logic             follow_ready_q;
  logic [     16:0] follow_ready_bytes_q;
  logic [RingW-1:0] pop_ring_q;
  logic             pop_lane_q;
  logic             pop_valid;
  logic [RingW-1:0] pop_ring;
  logic             pop_lane;
  logic [     16:0] head_bytes;
  logic [      1:0] head_flits;
  logic             same_queue;
  logic             may_start;

  function automatic logic [1:0] flits_of_bytes(input logic [16:0] bytes);
    return (bytes > 17'd152) ? 2'd3 : (bytes > 17'd88) ? 2'd2 : 2'd1;
  endfunction

  always_comb begin
    same_queue = pop_ring_in == pop_ring_q && pop_lane_in == pop_lane_q;
    may_start = pop_ring_in < RingW'(2) && ((same_queue && follow_ready_q) ||
        (rest_q[pop_ring_in[0]][pop_lane_in] == '0 && queue_present[pop_ring_in[0]][pop_lane_in]));
    head_bytes = (same_queue && follow_ready_q) ? follow_ready_bytes_q :
        queue_head_bytes[pop_ring_in[0]][pop_lane_in];
    head_flits = flits_of_bytes(head_bytes);
    if (pop_remaining_q != '0) begin
      pop_valid = 1'b1;
      pop_ring  = pop_ring_q;
      pop_lane  = pop_lane_q;
    end else begin
      pop_valid = pop_start_in && may_start;
      pop_ring  = pop_ring_in;
      pop_lane  = pop_lane_in;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_remaining_q      <= '0;
      pop_ring_q           <= '0;
      pop_lane_q           <= 1'b0;
      follow_q             <= 1'b0;
      follow_bytes_q       <= '0;
      follow_ready_q       <= 1'b0;
      follow_ready_bytes_q <= '0;
      for (int r = 0; r < 2; r++) begin
        for (int l = 0; l < 2; l++) begin
          rest_q[r][l] <= '0;
        end
      end
    end else begin
      logic        last_pop;
      logic        follow;
      logic [16:0] follow_bytes;
      for (int r = 0; r < 2; r++) begin
        for (int l = 0; l < 2; l++) begin
          if (rest_q[r][l] != '0) begin
            rest_q[r][l] <= rest_q[r][l] - 1'b1;
          end
        end
      end
      follow = follow_q;
      follow_bytes = follow_bytes_q;
      if (pop_valid && pop_remaining_q == '0) begin
        follow = queue_more[pop_ring[0]][pop_lane] && queue_next_valid[pop_ring[0]][pop_lane];
        follow_bytes = queue_next_bytes[pop_ring[0]][pop_lane];
      end
      last_pop = pop_valid &&
          (pop_remaining_q == '0 ? head_flits == 2'd1 : pop_remaining_q == 2'd1);
      follow_ready_q <= last_pop && follow;
      follow_ready_bytes_q <= follow_bytes;
      if (last_pop) begin
        rest_q[pop_ring[0]][pop_lane] <= 2'd3;
      end
      follow_q <= follow;
      follow_bytes_q <= follow_bytes;
      if (pop_remaining_q != '0) begin
        pop_remaining_q <= pop_remaining_q - 1'b1;
      end else if (pop_valid) begin
        pop_remaining_q <= head_flits - 1'b1;
        pop_ring_q      <= pop_ring;
        pop_lane_q      <= pop_lane;
      end
    end
  end

  logic            channel_enable [2];
  logic            ring_enable    [2];
  logic      [4:0] ring_size_log2 [2];
  logic            pop_flit_valid;
  hfh_flit_t       pop_flit;
  logic      [7:0] queue_items    [2] [2];
  logic            queue_urgent   [2];
  logic            queue_backlog  [2];
  logic            drop_valid     [2] [2];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      channel_enable[i] = 1'b1;
      ring_enable[i]    = 1'b1;
      ring_size_log2[i] = 5'd12;
    end
  end

  hfh_fanout #(
      .CFG(Small)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_i            ('0),
      .lane_valid_i      (lane_valid),
      .lane_flit_i       (lane_flit),
      .subscription_i    (subscription_in),
      .channel_enable_i  (channel_enable),
      .ring_enable_i     (ring_enable),
      .ring_size_log2_i  (ring_size_log2),
      .pop_valid_i       (pop_valid),
      .pop_ring_i        (pop_ring),
      .pop_lane_i        (pop_lane),
      .pop_flit_valid_o  (pop_flit_valid),
      .pop_flit_o        (pop_flit),
      .queue_items_o     (queue_items),
      .queue_head_bytes_o(queue_head_bytes),
      .queue_present_o   (queue_present),
      .queue_more_o      (queue_more),
      .queue_next_valid_o(queue_next_valid),
      .queue_next_bytes_o(queue_next_bytes),
      .queue_urgent_o    (queue_urgent),
      .queue_backlog_o   (queue_backlog),
      .drop_valid_o      (drop_valid)
  );

  // reachability of a GAP record made here and of a packet on a ring
  always_comb begin
    if (rst_ni) begin
      cover (pop_flit_valid && pop_flit.sop && pop_flit.item.kind == KIND_GAP &&
             pop_flit.item.delivery_drop);
      cover (pop_flit_valid && pop_flit.sop && pop_flit.item.kind == KIND_MESSAGE &&
             pop_flit.item.packet_mode && pop_flit.item.index == 16'd1);
    end
  end

  hfh_fanout_check #(
      .CFG(Small),
      .PACKET_BITS(4),
      .NUMBER_BITS(10)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_valid_i    (lane_valid),
      .lane_flit_i     (lane_flit),
      .ring_enable_i   (ring_enable),
      .pop_valid_i     (pop_valid),
      .pop_ring_i      (pop_ring),
      .pop_flit_valid_o(pop_flit_valid),
      .pop_flit_o      (pop_flit)
  );

endmodule
