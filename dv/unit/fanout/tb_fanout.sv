`timescale 1ns / 1ps

module tb_fanout;
  import hfh_pkg::*;
  import hfh_ref_ring_pkg::*;

  localparam hfh_cfg_t Cfg = HFH_CFG_FULL;
  localparam int Rings = Cfg.num_rings;
  localparam int Lanes = Cfg.num_lanes;
  localparam int Channels = Cfg.num_channels;
  localparam int QueueFlits = Cfg.queue_beats;
  localparam int UsedChannels = 16;
  localparam int UsedRings = 8;
  localparam int WatchdogCycles = 400000;

  // a pop is counted by the queue within this many cycles either side of the
  // cycle it was issued, so pops are held off around close fit decisions.
  localparam int Window = 6;
  localparam int Margin = Window + 2;
  localparam int Stable = 12;
  localparam int StatusLag = 4;
  localparam int TimeStep = 3;
  // a popped record may still show as the next one while the registered status catches up
  localparam int SizeLinger = 8;
  localparam int DeliveryGapBytes = 32;

  class lane_item;
    hfh_item_t item;
    logic [BeatW-1:0] beat[$];
    int flits;
    int sop_cycle;
    int targets[$];
    int reserve[$];
  endclass

  typedef struct {
    bit valid;
    bit sop;
    bit eop;
    lane_item owner;
    int flit;
  } slot_t;

  typedef struct {
    int due;
    int ring;
    int lane;
    bit sop;
    bit eop;
    bit urgent;
    bit made_here;
    int kind;
    int line;
    int channel;
    int epoch;
    int index;
    int length;
    bit packet_mode;
    bit first;
    bit last;
    bit delivery_drop;
    longint timestamp;
    longint tag;
    longint position;
    longint position_last;
    int data_bytes;
    logic [BeatW-1:0] data;
  } expected_t;

  typedef struct {
    int from;
    int to;
  } window_t;

  typedef struct {
    int due;
    int ring;
    int lane;
    int bytes;
  } size_release_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TimeW-1:0] time_value;
  logic lane_valid[Lanes];
  hfh_flit_t lane_flit[Lanes];
  hfh_subscription_t subscription[Channels];
  logic ring_enable[Rings];
  logic channel_enable[Channels];
  logic [4:0] ring_size_log2[Rings];
  logic pop_valid;
  logic [RingW-1:0] pop_ring;
  logic pop_lane;
  logic pop_flit_valid;
  hfh_flit_t pop_flit;
  logic [7:0] queue_items[Rings][Lanes];
  logic [16:0] queue_head_bytes[Rings][Lanes];
  logic queue_next_valid[Rings][Lanes];
  logic [16:0] queue_next_bytes[Rings][Lanes];
  logic queue_urgent[Rings];
  logic queue_backlog[Rings];
  logic drop_valid[Rings][Lanes];

  hfh_fanout #(
      .CFG(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .time_i            (time_value),
      .lane_valid_i      (lane_valid),
      .lane_flit_i       (lane_flit),
      .subscription_i    (subscription),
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
      .queue_next_valid_o(queue_next_valid),
      .queue_next_bytes_o(queue_next_bytes),
      .queue_urgent_o    (queue_urgent),
      .queue_backlog_o   (queue_backlog),
      .drop_valid_o      (drop_valid)
  );

  always #5 clk = ~clk;

  // cycle watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  function automatic void fail(input string message);
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
    $fatal(1);
  endfunction

  // stimulus controls, changed on the falling edge
  int seed;
  bit in_reset = 1;
  bit generate_on = 0;
  int idle_percent[Lanes];
  int pop_percent[Rings];
  bit ring_hold[Rings];
  int long_percent = 5;
  bit models_enabled[Rings];

  // channel state of the lanes
  logic [63:0] channel_position[Channels];
  logic [7:0] channel_epoch[Channels];
  bit channel_packet_mode[Channels];
  lane_item pending[Channels][$];

  // lane schedules, filled ahead so that fit decisions are known before their cycle
  slot_t schedule[Lanes][$];
  int pending_reserve[Rings][Lanes];
  window_t tight[Rings][Lanes][$];

  // pop driver
  bit popping = 0;
  int pop_ring_now;
  int pop_lane_now;
  int pop_flits_left;
  int item_ended[Rings][Lanes][$];
  expected_t expected[$];

  // checks and statistics
  int last_change[Rings];
  int drop_pulses[Rings][Lanes];
  longint items_sent = 0;
  longint flits_popped = 0;
  longint gaps_seen = 0;
  longint drops_model = 0;
  longint packet_drops = 0;
  longint snapshot_drops = 0;
  longint oversize_drops = 0;
  longint bound_drops = 0;
  longint status_checks = 0;
  longint next_checks = 0;
  longint next_checks_busy = 0;

  // record sizes of the items queued per ring and lane, for the next-record check in every cycle
  int queued_sizes[Rings][Lanes][int];
  size_release_t size_releases[$];
  int enable_changed[Rings];
  longint backlog_seen = 0;
  longint urgent_seen = 0;

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic int lane_of(input int channel);
    return channel % Lanes;
  endfunction

  function automatic bit payload_kind(input hfh_kind_e kind);
    return kind == KIND_MESSAGE || kind == KIND_SNAP_MESSAGE || kind == KIND_SESSION;
  endfunction

  function automatic int message_length();
    int pick = $urandom_range(99);
    if (pick < long_percent) begin
      if ($urandom_range(9) == 0) return $urandom_range(8300, 8150);
      return $urandom_range(8192, 1000);
    end
    if (pick < 25) return $urandom_range(700, 65);
    return $urandom_range(64, 1);
  endfunction

  function automatic lane_item new_item(input int channel, input hfh_kind_e kind);
    lane_item entry = new();
    entry.item = '0;
    entry.item.kind = kind;
    entry.item.channel = ChannelW'(channel);
    entry.item.epoch = channel_epoch[channel];
    entry.item.timestamp = random64();
    entry.item.packet_mode = channel_packet_mode[channel];
    case (kind)
      KIND_MESSAGE: entry.item.line = hfh_line_e'($urandom_range(2));
      KIND_HEARTBEAT: entry.item.line = hfh_line_e'($urandom_range(1));
      KIND_GAP, KIND_SESSION: entry.item.line = LINE_BLOCK;
      default: entry.item.line = LINE_R;
    endcase
    return entry;
  endfunction

  function automatic void fill_beats(input lane_item entry);
    entry.flits = payload_kind(entry.item.kind) ?
        hfh_ref_item_flits(int'(entry.item.kind), int'(entry.item.length)) : 1;
    for (int f = 0; f < entry.flits; f++) begin
      logic [BeatW-1:0] data;
      for (int w = 0; w < BeatW / 32; w++) data[32*w+:32] = $urandom();
      entry.beat.push_back(data);
    end
  endfunction

  // one episode of a channel as its lane releases it
  function automatic void new_episode(input int channel);
    int pick = $urandom_range(99);
    lane_item entry;
    if (pick < 70) begin
      int count = 1 + $urandom_range(3);
      int sent = count;
      lane_item first = null;
      int bound = 0;
      // a packet cut short ends without its last message
      if (channel_packet_mode[channel] && count > 1 && $urandom_range(9) == 0)
        sent = $urandom_range(count - 1, 1);
      for (int i = 0; i < count; i++) begin
        entry = new_item(channel, KIND_MESSAGE);
        entry.item.position = channel_position[channel] +
            (channel_packet_mode[channel] ? 64'd0 : 64'(i));
        entry.item.index = IndexW'(i);
        entry.item.length = LengthW'(message_length());
        entry.item.first_in_packet = i == 0;
        entry.item.last_in_packet = i == count - 1;
        fill_beats(entry);
        bound += entry.flits;
        if (i == 0) first = entry;
        if (i < sent) pending[channel].push_back(entry);
      end
      if (channel_packet_mode[channel])
        first.item.packet_flits = PacketFlitsW'(bound > 255 ? 255 : bound);
      channel_position[channel] += channel_packet_mode[channel] ? 64'd1 : 64'(count);
    end else if (pick < 78) begin
      entry = new_item(channel, KIND_HEARTBEAT);
      entry.item.position = channel_position[channel];
      entry.item.first_in_packet = 1;
      entry.item.last_in_packet = 1;
      fill_beats(entry);
      pending[channel].push_back(entry);
    end else if (pick < 86) begin
      int count = 1 + $urandom_range(4);
      entry = new_item(channel, KIND_GAP);
      entry.item.position = channel_position[channel];
      entry.item.position_last = channel_position[channel] + 64'(count - 1);
      entry.item.length = 8;
      fill_beats(entry);
      pending[channel].push_back(entry);
      channel_position[channel] += 64'(count);
    end else if (pick < 91) begin
      channel_epoch[channel]++;
      channel_position[channel] = 64'($urandom());
      entry = new_item(channel, KIND_SESSION);
      entry.item.position = channel_position[channel];
      entry.item.length = 10;
      fill_beats(entry);
      pending[channel].push_back(entry);
    end else if (!channel_packet_mode[channel]) begin
      int count = $urandom_range(4);
      logic [63:0] q = channel_position[channel] + 64'($urandom_range(10, 1));
      entry = new_item(channel, KIND_SNAP_BEGIN);
      entry.item.position = channel_position[channel];
      entry.item.position_last = q;
      entry.item.length = 8;
      fill_beats(entry);
      pending[channel].push_back(entry);
      for (int i = 0; i < count; i++) begin
        entry = new_item(channel, KIND_SNAP_MESSAGE);
        entry.item.position = q - 64'(count - 1 - i);
        entry.item.index = IndexW'(i);
        entry.item.length = LengthW'($urandom_range(200, 1));
        entry.item.first_in_packet = 1;
        entry.item.last_in_packet = 1;
        fill_beats(entry);
        pending[channel].push_back(entry);
      end
      entry = new_item(channel, KIND_SNAP_END);
      entry.item.position = q;
      fill_beats(entry);
      pending[channel].push_back(entry);
      channel_position[channel] = q + 1;
    end else begin
      entry = new_item(channel, KIND_HEARTBEAT);
      entry.item.position = channel_position[channel];
      entry.item.first_in_packet = 1;
      entry.item.last_in_packet = 1;
      fill_beats(entry);
      pending[channel].push_back(entry);
    end
  endfunction

  function automatic bit in_window(input int ring, input int lane, input int at);
    foreach (tight[ring][lane][i])
    if (at >= tight[ring][lane][i].from && at <= tight[ring][lane][i].to) return 1;
    return 0;
  endfunction

  // places an item on its lane and marks the fit decisions that a pop could change
  function automatic void schedule_item(input int lane, input lane_item entry, input bit allow_gap);
    int gap = allow_gap && $urandom_range(99) < idle_percent[lane] ? $urandom_range(12) : 0;
    int sop_cycle;
    slot_t idle;
    idle.valid = 0;
    idle.sop   = 0;
    idle.eop   = 0;
    idle.owner = null;
    idle.flit  = 0;

    // pops made before the first decision must have reached the queue
    if (allow_gap && schedule[lane].size() == 0) gap += Window + 1;
    for (int i = 0; i < gap; i++) schedule[lane].push_back(idle);
    sop_cycle = cycle + 1 + schedule[lane].size();
    entry.sop_cycle = sop_cycle;
    for (int ring = 0; ring < Rings; ring++) begin
      int flits = entry.flits;
      int free;
      if (!subscription[entry.item.channel].ring_mask[ring] || !ring_enable[ring]) continue;
      if (entry.item.packet_mode && entry.item.first_in_packet &&
          int'(entry.item.packet_flits) > flits)
        flits = int'(entry.item.packet_flits);
      free = QueueFlits - hfh_ref_fanout_flits(ring, lane) - hfh_ref_fanout_reserved(ring, lane) -
          pending_reserve[ring][lane];
      entry.targets.push_back(ring);
      entry.reserve.push_back(flits);
      pending_reserve[ring][lane] += flits;
      if (free < flits + Margin)
        tight[ring][lane].push_back('{from : sop_cycle - Window, to: sop_cycle + Window});
    end
    for (int f = 0; f < entry.flits; f++)
    schedule[lane].push_back('{valid: 1, sop: f == 0, eop: f == entry.flits - 1, owner: entry,
                             flit: f});
  endfunction

  function automatic void fill_lanes();
    for (int lane = 0; lane < Lanes; lane++) begin
      while (generate_on && schedule[lane].size() < Window + 4) begin
        int candidates[$];
        int channel;
        for (int c = lane; c < UsedChannels; c += Lanes)
        if (pending[c].size() > 0) candidates.push_back(c);
        if (candidates.size() == 0 || $urandom_range(3) == 0) begin
          channel = lane + Lanes * $urandom_range(UsedChannels / Lanes - 1);
          if (pending[channel].size() == 0) new_episode(channel);
          continue;
        end
        channel = candidates[$urandom_range(candidates.size()-1)];
        schedule_item(lane, pending[channel].pop_front(), 1);
      end
    end
  endfunction

  // the model decides each offered ring when the item starts on its lane
  function automatic void offer(input int lane, input lane_item entry);
    int mask;
    hfh_ref_item_begin(int'(entry.item.kind), int'(entry.item.line), int'(entry.item.channel),
                       int'(entry.item.epoch), int'(entry.item.index), entry.item.timestamp,
                       entry.item.position, entry.item.position_last, int'(entry.item.length),
                       int'(entry.item.packet_mode), int'(entry.item.first_in_packet),
                       int'(entry.item.last_in_packet), int'(entry.item.delivery_drop));
    hfh_ref_item_tag(longint'(time_value));
    hfh_ref_item_packet_flits(int'(entry.item.packet_flits));
    for (int f = 0; f < entry.beat.size(); f++)
    for (int w = 0; w < 8; w++) hfh_ref_item_data(8 * f + w, entry.beat[f][64*w+:64]);
    mask = hfh_ref_fanout_item(lane);
    foreach (entry.targets[i]) pending_reserve[entry.targets[i]][lane] -= entry.reserve[i];
    for (int ring = 0; ring < Rings; ring++) begin
      int need;
      int free;
      int added;
      bit accept;
      if (!mask[ring]) continue;
      need   = hfh_ref_fanout_need(ring);
      free   = QueueFlits - hfh_ref_fanout_flits(ring, lane) - hfh_ref_fanout_reserved(ring, lane);
      accept = need >= 0 && need <= free;
      if (!accept) begin
        drops_model++;
        if (entry.item.packet_mode) packet_drops++;
        if (entry.item.kind == KIND_SNAP_MESSAGE || entry.item.kind == KIND_SNAP_END)
          snapshot_drops++;
        if (hfh_ref_record_bytes(
                int'(entry.item.kind), int'(entry.item.length)
            ) > (1 << ring_size_log2[ring]) / 2 - 32)
          oversize_drops++;
        if (entry.item.packet_mode && entry.item.first_in_packet &&
            64 * int'(entry.item.packet_flits) + 32 > (1 << ring_size_log2[ring]) / 2 - 32)
          bound_drops++;
      end
      added = hfh_ref_fanout_commit(ring, accept);
      if (added > 0)
        queued_sizes[ring][lane][hfh_ref_record_bytes(
            int'(entry.item.kind), int'(entry.item.length)
        )]++;
      if (added < 0)
        fail($sformatf(
             "ring %0d lane %0d: a message was dropped from a packet already partly queued",
             ring,
             lane
             ));
      last_change[ring] = cycle;
    end
    items_sent++;
  endfunction

  function automatic void drive_lanes();
    for (int lane = 0; lane < Lanes; lane++) begin
      slot_t slot;
      hfh_flit_t flit;
      if (schedule[lane].size() == 0) begin
        lane_valid[lane] <= 0;
        continue;
      end
      slot = schedule[lane].pop_front();
      if (!slot.valid) begin
        lane_valid[lane] <= 0;
        continue;
      end
      if (slot.sop) offer(lane, slot.owner);
      foreach (slot.owner.targets[i]) last_change[slot.owner.targets[i]] = cycle;
      flit = '0;
      flit.sop = slot.sop;
      flit.eop = slot.eop;
      flit.item = slot.owner.item;
      flit.data = slot.owner.beat[slot.flit];
      lane_valid[lane] <= 1;
      lane_flit[lane]  <= flit;
    end
  endfunction

  // pops as the ring writer makes them, whole items at a time
  function automatic void drive_pops();
    int next_cycle = cycle + 1;
    pop_valid <= 0;
    if (!popping) begin
      int candidates[$];
      for (int ring = 0; ring < UsedRings; ring++)
      for (int lane = 0; lane < Lanes; lane++) begin
        int recent = 0;
        if (ring_hold[ring] || !ring_enable[ring]) continue;
        if ($urandom_range(99) >= pop_percent[ring]) continue;
        while (item_ended[ring][lane].size() > 0 &&
                 item_ended[ring][lane][0] < next_cycle - StatusLag)
        void'(item_ended[ring][lane].pop_front());
        recent = item_ended[ring][lane].size();
        if (int'(queue_items[ring][lane]) > recent) candidates.push_back(Lanes * ring + lane);
      end
      if (candidates.size() == 0) return;
      begin
        int pick = candidates[$urandom_range(candidates.size()-1)];
        pop_ring_now = pick / Lanes;
        pop_lane_now = pick % Lanes;
      end
      pop_flits_left = hfh_ref_fanout_head_flits(pop_ring_now, pop_lane_now);
      if (pop_flits_left == 0)
        fail($sformatf(
             "queue %0d lane %0d reports %0d items, the model holds none",
             pop_ring_now,
             pop_lane_now,
             queue_items[pop_ring_now][pop_lane_now]
             ));
      popping = 1;
    end
    if (in_window(pop_ring_now, pop_lane_now, next_cycle)) return;
    if ($urandom_range(9) == 0) return;
    pop_one(pop_ring_now, pop_lane_now, next_cycle);
    pop_valid <= 1;
    pop_ring  <= RingW'(pop_ring_now);
    pop_lane  <= 1'(pop_lane_now);
    last_change[pop_ring_now] = next_cycle;
    if (--pop_flits_left == 0) begin
      popping = 0;
      item_ended[pop_ring_now][pop_lane_now].push_back(next_cycle);
    end
  endfunction

  // takes the model's next flit, to be compared when the queue returns it
  function automatic void pop_one(input int ring, input int lane, input int at);
    expected_t entry;
    if (hfh_ref_fanout_pop(ring, lane) != 0)
      fail($sformatf("pop of queue %0d lane %0d, which the model holds empty", ring, lane));
    entry.due = at + 2;
    entry.ring = ring;
    entry.lane = lane;
    entry.sop = hfh_ref_flit_sop();
    entry.eop = hfh_ref_flit_eop();
    entry.urgent = hfh_ref_flit_urgent();
    entry.made_here = hfh_ref_flit_made_here();
    entry.kind = hfh_ref_flit_kind();
    if (entry.sop && !entry.made_here)
      size_releases.push_back('{due: at + SizeLinger, ring: ring, lane: lane,
                              bytes: hfh_ref_record_bytes(entry.kind, hfh_ref_flit_length())});
    entry.line = hfh_ref_flit_line();
    entry.channel = hfh_ref_flit_channel();
    entry.epoch = hfh_ref_flit_epoch();
    entry.index = hfh_ref_flit_item_index();
    entry.length = hfh_ref_flit_length();
    entry.packet_mode = hfh_ref_flit_packet_mode();
    entry.first = hfh_ref_flit_first();
    entry.last = hfh_ref_flit_last();
    entry.delivery_drop = hfh_ref_flit_delivery_drop();
    entry.timestamp = hfh_ref_flit_timestamp();
    entry.tag = hfh_ref_flit_tag();
    entry.position = hfh_ref_flit_position();
    entry.position_last = hfh_ref_flit_position_last();
    entry.data_bytes = hfh_ref_flit_data_bytes();
    for (int w = 0; w < 8; w++) entry.data[64*w+:64] = hfh_ref_flit_data(w);
    expected.push_back(entry);
    flits_popped++;
  endfunction

  function automatic void compare_flit(input expected_t entry);
    hfh_item_t seen = pop_flit.item;
    string where = $sformatf(
        "ring %0d lane %0d flit of %s item (channel %0d position %0d)",
        entry.ring,
        entry.lane,
        entry.made_here ? "GAP" : "an",
        entry.channel,
        entry.position
    );
    if (pop_flit.sop != entry.sop || pop_flit.eop != entry.eop)
      fail($sformatf(
           "%s: sop %b eop %b, expected %b %b",
           where,
           pop_flit.sop,
           pop_flit.eop,
           entry.sop,
           entry.eop
           ));
    if (pop_flit.urgent != entry.urgent)
      fail($sformatf(
           "%s: urgent %b, expected %b (kind %0d, urgent kinds %h)",
           where,
           pop_flit.urgent,
           entry.urgent,
           entry.kind,
           subscription[entry.channel].urgent_kinds[entry.ring]
           ));
    if (entry.sop) begin
      bit framed = entry.kind == KIND_MESSAGE || entry.kind == KIND_SNAP_MESSAGE ||
          entry.kind == KIND_HEARTBEAT;
      bit message = entry.kind == KIND_MESSAGE || entry.kind == KIND_SNAP_MESSAGE;
      if (int'(seen.kind) != entry.kind || int'(seen.line) != entry.line ||
          int'(seen.channel) != entry.channel || int'(seen.epoch) != entry.epoch ||
          seen.position != entry.position)
        fail($sformatf(
             "%s: kind %0d line %0d channel %0d epoch %0d position %0d, expected %0d %0d %0d %0d %0d",
             where,
             seen.kind,
             seen.line,
             seen.channel,
             seen.epoch,
             seen.position,
             entry.kind,
             entry.line,
             entry.channel,
             entry.epoch,
             entry.position
             ));
      if ((entry.kind == KIND_GAP || entry.kind == KIND_SNAP_BEGIN) &&
          seen.position_last != entry.position_last)
        fail($sformatf(
             "%s: last position %0d, expected %0d", where, seen.position_last, entry.position_last
             ));
      if (seen.packet_mode != entry.packet_mode || seen.delivery_drop != entry.delivery_drop)
        fail($sformatf(
             "%s: packet mode %b delivery drop %b, expected %b %b",
             where,
             seen.packet_mode,
             seen.delivery_drop,
             entry.packet_mode,
             entry.delivery_drop
             ));
      if (framed && (seen.first_in_packet != entry.first || seen.last_in_packet != entry.last))
        fail($sformatf(
             "%s: first %b last %b, expected %b %b",
             where,
             seen.first_in_packet,
             seen.last_in_packet,
             entry.first,
             entry.last
             ));
      if (!framed && (seen.first_in_packet || seen.last_in_packet))
        fail($sformatf(
             "%s: first %b last %b on a kind without them",
             where,
             seen.first_in_packet,
             seen.last_in_packet
             ));
      if (message && int'(seen.index) != entry.index)
        fail($sformatf("%s: index %0d, expected %0d", where, seen.index, entry.index));
      if (!message && seen.index != 0) fail($sformatf("%s: index %0d", where, seen.index));
      if (payload_kind(hfh_kind_e'(entry.kind)) && int'(seen.length) != entry.length)
        fail($sformatf("%s: length %0d, expected %0d", where, seen.length, entry.length));
      if (entry.made_here) begin
        // made between the arrival of the item it precedes and its return from the queue
        if (seen.timestamp < entry.tag || seen.timestamp > longint'(time_value))
          fail($sformatf(
               "%s: timestamp %0d outside %0d to %0d", where, seen.timestamp, entry.tag, time_value
               ));
        gaps_seen++;
      end else if (seen.timestamp != entry.timestamp)
        fail($sformatf("%s: timestamp %h, expected %h", where, seen.timestamp, entry.timestamp));
    end
    for (int i = 0; i < entry.data_bytes; i++)
    if (pop_flit.data[8*i+:8] !== entry.data[8*i+:8])
      fail($sformatf(
           "%s: data byte %0d of flit is %h, expected %h",
           where,
           i,
           pop_flit.data[8*i+:8],
           entry.data[8*i+:8]
           ));
  endfunction

  function automatic void check_returns();
    bit due = expected.size() > 0 && expected[0].due == cycle;
    if (expected.size() > 0 && expected[0].due < cycle) fail("a popped flit never came back");
    if (pop_flit_valid !== due)
      fail($sformatf("pop_flit_valid %b, a flit was %0sdue", pop_flit_valid, due ? "" : "not "));
    if (due) compare_flit(expected.pop_front());
  endfunction

  // status outputs once nothing has touched a ring for a while
  function automatic void count_drops();
    for (int ring = 0; ring < Rings; ring++)
    for (int lane = 0; lane < Lanes; lane++) if (drop_valid[ring][lane]) drop_pulses[ring][lane]++;
  endfunction

  function automatic void check_status();
    for (int ring = 0; ring < Rings; ring++) begin
      bit urgent;
      bit backlog = 0;
      if (cycle - last_change[ring] <= Stable || (popping && pop_ring_now == ring)) continue;
      for (int lane = 0; lane < Lanes; lane++) begin
        int items = hfh_ref_fanout_items(ring, lane);
        if (int'(queue_items[ring][lane]) != (items > 255 ? 255 : items))
          fail($sformatf(
               "ring %0d lane %0d holds %0d items, the model %0d",
               ring,
               lane,
               queue_items[ring][lane],
               items
               ));
        if (items > 0 && int'(queue_head_bytes[ring][lane]) != hfh_ref_fanout_head_bytes(
                ring, lane
            ))
          fail($sformatf(
               "ring %0d lane %0d head bytes %0d, expected %0d",
               ring,
               lane,
               queue_head_bytes[ring][lane],
               hfh_ref_fanout_head_bytes(
                   ring, lane
               )
               ));
        if (items > 1 && queue_next_valid[ring][lane] === 1'b1 &&
            int'(queue_next_bytes[ring][lane]) != hfh_ref_fanout_next_bytes(
                ring, lane
            ))
          fail($sformatf(
               "ring %0d lane %0d next record bytes %0d, expected %0d",
               ring,
               lane,
               queue_next_bytes[ring][lane],
               hfh_ref_fanout_next_bytes(
                   ring, lane
               )
               ));
        if (items > 1 && queue_next_valid[ring][lane] === 1'b1) next_checks++;
        if (hfh_ref_fanout_flits(ring, lane) > QueueFlits / 2) backlog = 1;
        if (longint'(drop_pulses[ring][lane]) != hfh_ref_fanout_drops(ring, lane))
          fail($sformatf(
               "ring %0d lane %0d: %0d drop pulses, the model dropped %0d items",
               ring,
               lane,
               drop_pulses[ring][lane],
               hfh_ref_fanout_drops(
                   ring, lane
               )
               ));
      end
      urgent = hfh_ref_fanout_urgent(ring);
      if (queue_urgent[ring] !== urgent)
        fail($sformatf("ring %0d urgent %b, expected %b", ring, queue_urgent[ring], urgent));
      if (queue_backlog[ring] !== backlog)
        fail($sformatf("ring %0d backlog %b, expected %b", ring, queue_backlog[ring], backlog));
      if (backlog) backlog_seen++;
      if (urgent) urgent_seen++;
      status_checks++;
    end
  endfunction

  // whenever queue_next_valid_o is high, queue_next_bytes_o is the size of a queued record
  function automatic void check_next_bytes();
    while (size_releases.size() > 0 && size_releases[0].due <= cycle) begin
      size_release_t release_entry = size_releases.pop_front();
      if (queued_sizes[release_entry.ring][release_entry.lane].exists(
              release_entry.bytes
          ) && queued_sizes[release_entry.ring][release_entry.lane][release_entry.bytes] > 0)
        queued_sizes[release_entry.ring][release_entry.lane][release_entry.bytes]--;
    end
    for (int ring = 0; ring < Rings; ring++)
    for (int lane = 0; lane < Lanes; lane++) begin
      int bytes = int'(queue_next_bytes[ring][lane]);
      if (queue_next_valid[ring][lane] !== 1'b1) continue;
      // the registered status follows a disable a few cycles late
      if (!ring_enable[ring] || cycle - enable_changed[ring] <= StatusLag) continue;
      next_checks_busy++;
      if (bytes == DeliveryGapBytes) continue;
      if (!queued_sizes[ring][lane].exists(bytes) || queued_sizes[ring][lane][bytes] == 0)
        fail($sformatf(
             "ring %0d lane %0d shows a next record of %0d bytes, and no queued record has that size",
             ring,
             lane,
             bytes
             ));
    end
  endfunction

  always @(posedge clk) begin
    if (!in_reset) begin
      check_returns();
      check_next_bytes();
      count_drops();
      check_status();
      fill_lanes();
      drive_lanes();
      drive_pops();
      for (int ring = 0; ring < Rings; ring++)
      for (int lane = 0; lane < Lanes; lane++)
      while (tight[ring][lane].size() > 0 && tight[ring][lane][0].to < cycle - Window)
      void'(tight[ring][lane].pop_front());
    end
    time_value <= time_value + 64'(TimeStep);
  end

  function automatic void subscribe(input int channel, input logic [15:0] mask,
                                    input logic [15:0][7:0] urgent);
    logic [63:0] low;
    logic [63:0] high;
    subscription[channel].ring_mask = mask;
    subscription[channel].urgent_kinds = urgent;
    for (int r = 0; r < 8; r++) begin
      low[8*r+:8]  = urgent[r];
      high[8*r+:8] = urgent[r+8];
    end
    hfh_ref_fanout_subscribe(channel, int'(mask), low, high);
  endfunction

  function automatic void random_subscriptions();
    for (int c = 0; c < Channels; c++) begin
      logic [15:0] mask = '0;
      logic [15:0][7:0] urgent;
      if (c < UsedChannels) mask[UsedRings-1:0] = UsedRings'($urandom());
      for (int r = 0; r < 16; r++) urgent[r] = $urandom_range(1) ? 8'h0c : 8'($urandom());
      subscribe(c, mask, urgent);
    end
  endfunction

  task automatic set_enable(input int ring, input bit enable);
    ring_enable[ring] = enable;
    enable_changed[ring] = cycle;
    if (!enable) for (int lane = 0; lane < Lanes; lane++) queued_sizes[ring][lane].delete();
    hfh_ref_fanout_enable(ring, int'(enable));
    last_change[ring] = cycle;
  endtask

  // waits until the lanes and the pop driver are idle
  task automatic quiet();
    generate_on = 0;
    while (schedule[0].size() > 0 || schedule[1].size() > 0 || popping || expected.size() > 0)
      @(negedge clk);
    repeat (Window + Stable) @(negedge clk);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_models();
    hfh_ref_fanout_reset(Rings, Channels, QueueFlits);
    for (int ring = 0; ring < Rings; ring++) begin
      ring_enable[ring] = 0;
      ring_size_log2[ring] = 5'd16;
      hfh_ref_fanout_ring_size(ring, 16);
      ring_hold[ring] = 0;
      last_change[ring] = 0;
      pending_reserve[ring][0] = 0;
      pending_reserve[ring][1] = 0;
      tight[ring][0].delete();
      tight[ring][1].delete();
      item_ended[ring][0].delete();
      item_ended[ring][1].delete();
      drop_pulses[ring][0] = 0;
      drop_pulses[ring][1] = 0;
      enable_changed[ring] = 0;
      queued_sizes[ring][0].delete();
      queued_sizes[ring][1].delete();
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      schedule[lane].delete();
      lane_valid[lane] = 0;
      lane_flit[lane]  = '0;
    end
    for (int c = 0; c < Channels; c++) begin
      pending[c].delete();
      channel_enable[c] = 1;
    end
    popping = 0;
    expected.delete();
    size_releases.delete();
    pop_valid = 0;
    pop_ring  = '0;
    pop_lane  = 0;
    random_subscriptions();
  endtask

  function automatic lane_item directed_message(input int channel, input logic [63:0] position,
                                                input int length, input int index, input bit first,
                                                input bit last);
    lane_item entry = new_item(channel, KIND_MESSAGE);
    entry.item.position = position;
    entry.item.length = LengthW'(length);
    entry.item.index = IndexW'(index);
    entry.item.first_in_packet = first;
    entry.item.last_in_packet = last;
    fill_beats(entry);
    return entry;
  endfunction

  task automatic expect_status(input int ring, input int lane);
    repeat (Stable + 2) @(negedge clk);
    if (int'(queue_items[ring][lane]) != hfh_ref_fanout_items(
            ring, lane
        ) || longint'(drop_pulses[ring][lane]) != hfh_ref_fanout_drops(
            ring, lane
        ))
      fail($sformatf(
           "ring %0d lane %0d holds %0d items after %0d drops, the model %0d after %0d",
           ring,
           lane,
           queue_items[ring][lane],
           drop_pulses[ring][lane],
           hfh_ref_fanout_items(
               ring, lane
           ),
           hfh_ref_fanout_drops(
               ring, lane
           )
           ));
  endtask

  // two directed cases on rings nobody reads yet
  task automatic directed_cases();
    logic [15:0][7:0] urgent = '0;
    logic [63:0] position;
    lane_item head;
    for (int c = 0; c < Channels; c++) subscribe(c, 16'h0000, urgent);
    subscribe(0, 16'h0001, urgent);
    subscribe(2, 16'h0002, urgent);
    subscribe(6, 16'h0002, urgent);
    for (int ring = 0; ring < Rings; ring++) pop_percent[ring] = 0;

    // a delivery GAP record takes no flit, so 128 one-flit messages with a GAP record among
    // them fill a queue and the 129th is dropped
    position = channel_position[0];
    schedule_item(0, directed_message(0, position, 24, 0, 1, 1), 0);
    schedule_item(0, directed_message(0, position + 2, 24, 0, 1, 1), 0);
    for (int i = 0; i < QueueFlits - 1; i++)
      schedule_item(0, directed_message(0, position + 3 + 64'(i), 24, 0, 1, 1), 0);
    channel_position[0] = position + 64'(QueueFlits + 2);
    while (schedule[0].size() > 0) @(negedge clk);
    expect_status(0, 0);
    if (hfh_ref_fanout_drops(0, 0) != 1) fail("the GAP case did not fill the queue");

    // a packet whose bound does not fit is dropped whole at its first message
    position = channel_position[2];
    for (int i = 0; i < QueueFlits - 3; i++)
      schedule_item(0, directed_message(2, position + 64'(i), 24, 0, 1, 1), 0);
    channel_position[2] = position + 64'(QueueFlits - 3);
    position = channel_position[6];
    head = directed_message(6, position, 24, 0, 1, 0);
    head.item.packet_flits = 8'd6;
    schedule_item(0, head, 0);
    schedule_item(0, directed_message(6, position, 24, 1, 0, 0), 0);
    schedule_item(0, directed_message(6, position, 200, 2, 0, 1), 0);
    channel_position[6] = position + 1;
    while (schedule[0].size() > 0) @(negedge clk);
    expect_status(1, 0);
    if (hfh_ref_fanout_items(1, 0) != QueueFlits - 3)
      fail("the packet case did not drop the whole packet in the model");

    // the same with a message of another channel between those of the packet
    pop_percent[1] = 100;
    while (hfh_ref_fanout_flits(1, 0) > QueueFlits - 8) @(negedge clk);
    pop_percent[1] = 0;
    while (popping || expected.size() > 0) @(negedge clk);
    repeat (Window + Stable) @(negedge clk);
    position = channel_position[6];
    head = directed_message(6, position, 24, 0, 1, 0);
    head.item.packet_flits = 8'd10;
    schedule_item(0, head, 0);
    schedule_item(0, directed_message(2, channel_position[2]++, 24, 0, 1, 1), 0);
    schedule_item(0, directed_message(6, position, 24, 1, 0, 0), 0);
    schedule_item(0, directed_message(6, position, 500, 2, 0, 1), 0);
    channel_position[6] = position + 1;
    while (schedule[0].size() > 0) @(negedge clk);
    expect_status(1, 0);

    // read both queues out
    pop_percent[0] = 100;
    pop_percent[1] = 100;
    while (hfh_ref_fanout_items(
        0, 0
    ) > 0 || hfh_ref_fanout_items(
        1, 0
    ) > 0 || popping || expected.size() > 0)
      @(negedge clk);
    repeat (Stable + 2) @(negedge clk);

    // a channel disabled in mid-packet returns the packet's unused reservation, so the queue
    // then takes 127 one-flit messages of another channel beside the packet's first message
    // and fills exactly
    pop_percent[1] = 0;
    position = channel_position[6];
    head = directed_message(6, position, 24, 0, 1, 0);
    head.item.packet_flits = 8'd40;
    schedule_item(0, head, 0);
    channel_position[6] = position + 1;
    while (schedule[0].size() > 0) @(negedge clk);
    repeat (Stable + 2) @(negedge clk);
    if (hfh_ref_fanout_reserved(1, 0) != 39) fail("the packet did not reserve its bound");
    channel_enable[6] = 0;
    hfh_ref_fanout_channel_disable(6);
    repeat (Stable + 2) @(negedge clk);
    begin
      automatic longint drops = hfh_ref_fanout_drops(1, 0);
      position = channel_position[2];
      for (int i = 0; i < QueueFlits - 1; i++)
      schedule_item(0, directed_message(2, position + 64'(i), 24, 0, 1, 1), 0);
      channel_position[2] = position + 64'(QueueFlits - 1);
      while (schedule[0].size() > 0) @(negedge clk);
      expect_status(1, 0);
      if (hfh_ref_fanout_drops(1, 0) != drops || hfh_ref_fanout_flits(1, 0) != QueueFlits)
        fail($sformatf(
             "the model holds %0d flits after %0d drops, %0d reserved, once the channel is disabled",
             hfh_ref_fanout_flits(
                 1, 0
             ),
             hfh_ref_fanout_drops(
                 1, 0
             ) - drops,
             hfh_ref_fanout_reserved(
                 1, 0
             )
             ));
    end
    channel_enable[6] = 1;
    pop_percent[1] = 100;
    while (hfh_ref_fanout_items(1, 0) > 0 || popping || expected.size() > 0) @(negedge clk);
    repeat (Stable + 2) @(negedge clk);
    random_subscriptions();
  endtask

  task automatic enable_used_rings();
    for (int ring = 0; ring < UsedRings; ring++) set_enable(ring, 1);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    time_value = 64'd5_000_000_000;
    for (int c = 0; c < Channels; c++) begin
      channel_position[c] = 64'(1000 * c);
      channel_epoch[c] = 8'(c);
      channel_packet_mode[c] = c == 6 || c == 7 || c == 14;
      subscription[c] = '0;
    end
    for (int lane = 0; lane < Lanes; lane++) idle_percent[lane] = 30;
    reset_models();
    repeat (4) @(negedge clk);
    rst_n = 1;
    in_reset = 0;
    for (int ring = 0; ring < Rings; ring++) begin
      ring_size_log2[ring] = 5'(12 + ring % 5);
      hfh_ref_fanout_ring_size(ring, 12 + ring % 5);
    end
    enable_used_rings();
    directed_cases();

    // pops keep up with the lanes
    $display("cycle %0d: random traffic", cycle);
    for (int ring = 0; ring < Rings; ring++) pop_percent[ring] = 90;
    generate_on = 1;
    wait_cycles(15000);

    // slow readers: queues fill and drop for their rings alone
    $display("cycle %0d: slow readers", cycle);
    for (int ring = 0; ring < 4; ring++) pop_percent[ring] = 3;
    long_percent = 10;
    wait_cycles(30000);
    for (int ring = 0; ring < 4; ring++) pop_percent[ring] = 90;
    wait_cycles(8000);

    // a ring joins and leaves channel masks at an item boundary
    $display("cycle %0d: new subscriptions", cycle);
    quiet();
    random_subscriptions();
    generate_on = 1;
    wait_cycles(10000);

    // disable flushes a ring's queues, and enable restarts its expectations
    $display("cycle %0d: disable", cycle);
    for (int ring = 0; ring < 3; ring++) pop_percent[ring] = 0;
    wait_cycles(3000);
    quiet();
    for (int ring = 0; ring < 3; ring++) set_enable(ring, 0);
    wait_cycles(Stable + 4);
    for (int ring = 0; ring < 3; ring++)
    for (int lane = 0; lane < Lanes; lane++)
    if (queue_items[ring][lane] != 0)
      fail($sformatf(
           "disabled ring %0d lane %0d still holds %0d items", ring, lane, queue_items[ring][lane]
           ));
    generate_on = 1;
    wait_cycles(2000);
    quiet();
    for (int ring = 0; ring < 3; ring++) begin
      set_enable(ring, 1);
      pop_percent[ring] = 90;
    end
    generate_on = 1;
    wait_cycles(10000);

    // reset in mid-traffic, then a lane item in the first cycle after it
    $display("cycle %0d: reset", cycle);
    @(negedge clk);
    rst_n = 0;
    in_reset = 1;
    generate_on = 0;
    reset_models();
    wait_cycles(3);
    rst_n = 1;
    in_reset = 0;
    enable_used_rings();
    for (int lane = 0; lane < Lanes; lane++) begin
      automatic lane_item entry = new_item(lane, KIND_MESSAGE);
      entry.item.position = channel_position[lane]++;
      entry.item.length = 24;
      entry.item.first_in_packet = 1;
      entry.item.last_in_packet = 1;
      fill_beats(entry);
      schedule_item(lane, entry, 0);
    end
    generate_on = 1;
    wait_cycles(15000);

    // overload again with long items, then everything is read out
    $display("cycle %0d: overload", cycle);
    for (int ring = 0; ring < UsedRings; ring++) pop_percent[ring] = $urandom_range(30, 2);
    long_percent = 15;
    wait_cycles(30000);
    for (int ring = 0; ring < UsedRings; ring++) pop_percent[ring] = 100;
    quiet();
    begin
      automatic int start = cycle;
      automatic bit busy = 1;
      while (busy) begin
        busy = 0;
        for (int ring = 0; ring < UsedRings; ring++)
        for (int lane = 0; lane < Lanes; lane++) if (hfh_ref_fanout_items(ring, lane) > 0) busy = 1;
        if (popping || expected.size() > 0) busy = 1;
        @(negedge clk);
        if (cycle - start > 50000) fail("queues were not read out");
      end
    end
    wait_cycles(Stable + 4);
    check_status();

    $display("%0d items, %0d flits popped, %0d delivery GAP records, %0d drops", items_sent,
             flits_popped, gaps_seen, drops_model);
    $display(
        "drops: %0d in packet mode, %0d inside snapshots, %0d larger than the ring, %0d packets whose bound exceeds the record limit",
        packet_drops, snapshot_drops, oversize_drops, bound_drops);
    $display("%0d status checks, %0d with backlog, %0d with an urgent item", status_checks,
             backlog_seen, urgent_seen);
    $display("%0d checks of the record after the head, %0d in every cycle against the queued sizes",
             next_checks, next_checks_busy);
    if (gaps_seen == 0 || packet_drops == 0 || snapshot_drops == 0 || oversize_drops == 0 ||
        bound_drops == 0 ||
        backlog_seen == 0 || urgent_seen == 0 || next_checks == 0)
      fail("a case of the delivery rules was not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
