module tb_fanout_smoke;

  import hfh_pkg::*;

  // the pnr size keeps the build short, the logic is the same at full size
  localparam hfh_cfg_t CFG = HFH_CFG_PNR;
  localparam int NumRings = CFG.num_rings;
  localparam int NumChannels = CFG.num_channels;
  localparam int Capacity = CFG.queue_beats;
  localparam int LaneChannels = NumChannels / 2;
  localparam int RandomRounds = 40;
  localparam int WatchdogCycles = 200000;

  logic                          clk;
  logic                          rst_n;
  logic                          lane_valid      [          2];
  hfh_flit_t                     lane_flit       [          2];
  hfh_subscription_t             subscription    [NumChannels];
  logic                          channel_enable  [NumChannels];
  logic                          ring_enable     [   NumRings];
  logic              [      4:0] ring_size_log2  [   NumRings];
  logic              [     63:0] time_value;
  logic                          pop_valid;
  logic              [RingW-1:0] pop_ring;
  logic                          pop_lane;
  logic                          pop_flit_valid;
  hfh_flit_t                     pop_flit;
  logic              [      7:0] queue_items     [   NumRings] [2];
  logic              [     16:0] queue_head_bytes[   NumRings] [2];
  logic                          queue_urgent    [   NumRings];
  logic                          queue_backlog   [   NumRings];
  logic                          drop_valid      [   NumRings] [2];

  hfh_fanout #(
      .CFG(CFG)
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
      .queue_urgent_o    (queue_urgent),
      .queue_backlog_o   (queue_backlog),
      .drop_valid_o      (drop_valid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  task automatic fail(input string message);
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
    $fatal(1);
  endtask

  // reference model of the queues and the contiguity state
  typedef enum int {
    MODEL_IDLE,
    MODEL_PACKET,
    MODEL_PACKET_DROP,
    MODEL_SNAP,
    MODEL_SNAP_DROP
  } model_state_e;

  typedef struct {
    bit           known;
    logic [63:0]  expected;
    logic [7:0]   epoch;
    model_state_e state;
    int           reserved;
    int           consumed;
  } model_contig_t;

  typedef struct {
    hfh_flit_t flit;
    bit        made_gap;
  } model_entry_t;

  class fanout_model;
    hfh_subscription_t subscription[NumChannels];
    bit                enabled     [   NumRings];
    int                limit       [   NumRings];
    model_entry_t      queue       [   NumRings] [       2] [$];
    int                alloc       [   NumRings] [       2];
    int                drops       [   NumRings] [       2];
    model_contig_t     contig      [NumChannels] [NumRings];
    hfh_flit_t         pending     [          2] [       $];
    int                gaps_made;

    function new();
      foreach (subscription[channel]) subscription[channel] = '0;
      foreach (enabled[ring]) begin
        enabled[ring] = 1'b1;
        limit[ring]   = 1 << 20;
      end
      foreach (contig[channel, ring]) contig[channel][ring].known = 1'b0;
      foreach (alloc[ring, lane]) begin
        alloc[ring][lane] = 0;
        drops[ring][lane] = 0;
      end
      gaps_made = 0;
    endfunction

    static function int item_flits(input hfh_item_t item);
      int flits = (int'(item.length) + 63) / 64;
      if (item.kind != KIND_MESSAGE && item.kind != KIND_SNAP_MESSAGE && item.kind != KIND_SESSION)
        return 1;
      return flits == 0 ? 1 : flits;
    endfunction

    static function int record_size(input hfh_item_t item);
      int payload;
      case (item.kind)
        KIND_GAP, KIND_SNAP_BEGIN: payload = 8;
        KIND_SESSION: payload = 10;
        KIND_HEARTBEAT, KIND_SNAP_END: payload = 0;
        default: payload = int'(item.length);
      endcase
      return 24 + ((payload + 7) / 8) * 8;
    endfunction

    // position a is above b, modulo 2^64
    static function bit above(input logic [63:0] a, input logic [63:0] b);
      logic [63:0] difference;
      difference = a - b;
      return difference != 0 && difference < 64'h8000_0000_0000_0000;
    endfunction

    function bit urgent_for(input int ring, input int channel, input hfh_kind_e kind);
      if (int'(kind) >= 8) return 1'b0;
      return subscription[channel].urgent_kinds[ring][int'(kind)];
    endfunction

    function void flush(input int ring);
      queue[ring][0].delete();
      queue[ring][1].delete();
      alloc[ring][0] = 0;
      alloc[ring][1] = 0;
      for (int channel = 0; channel < NumChannels; channel++) contig[channel][ring].known = 1'b0;
    endfunction

    // a channel disable returns what its open packets have not used
    function void disable_channel(input int channel, input int lane);
      for (int ring = 0; ring < NumRings; ring++) begin
        if (contig[channel][ring].known && contig[channel][ring].state == MODEL_PACKET
            && enabled[ring]) begin
          alloc[ring][lane] -= contig[channel][ring].reserved - contig[channel][ring].consumed;
          contig[channel][ring].reserved = contig[channel][ring].consumed;
        end
      end
    endfunction

    function model_entry_t pop(input int ring, input int lane);
      model_entry_t entry;
      entry = queue[ring][lane].pop_front();
      if (!entry.made_gap) alloc[ring][lane]--;
      return entry;
    endfunction

    // expected position after an item, and the position it is compared at
    static function logic [63:0] advance_of(input hfh_item_t item);
      case (item.kind)
        KIND_MESSAGE:
        return (item.packet_mode && !item.last_in_packet) ? item.position : item.position + 1;
        KIND_GAP: return item.position_last + 1;
        KIND_SNAP_END: return item.position + 1;
        default: return item.position;
      endcase
    endfunction

    function void item(input int lane, input hfh_item_t item, input logic [BeatW-1:0] beats[$]);
      int channel = int'(item.channel);
      int flits = item_flits(item);
      bit is_message = item.kind == KIND_MESSAGE;
      bit snapshot_item = item.kind == KIND_SNAP_MESSAGE || item.kind == KIND_SNAP_END;
      bit gap_kind = is_message || item.kind == KIND_SNAP_BEGIN || item.kind == KIND_GAP
          || item.kind == KIND_HEARTBEAT;
      bit moves = gap_kind || item.kind == KIND_SNAP_END;
      bit in_packet = is_message && item.packet_mode;
      bit new_packet = in_packet && item.first_in_packet && !item.last_in_packet;
      logic [63:0] advance = advance_of(item);
      logic [63:0] basis = item.kind == KIND_GAP ? item.position_last : item.position;
      for (int ring = 0; ring < NumRings; ring++) begin
        model_contig_t state;
        bit subscribed;
        model_state_e now;
        bit same_epoch;
        bit packet_more;
        bit snapshot_more;
        bit orphan;
        bit size_ok;
        int open_left;
        bit admit;
        bit gap;

        state = contig[channel][ring];
        subscribed = subscription[channel].ring_mask[ring] && enabled[ring];
        now = state.known ? state.state : MODEL_IDLE;
        same_epoch = state.known && state.epoch == item.epoch;
        packet_more = in_packet && !item.first_in_packet && same_epoch
            && item.position == state.expected && (now == MODEL_PACKET || now == MODEL_PACKET_DROP);
        snapshot_more = snapshot_item && same_epoch && (now == MODEL_SNAP || now == MODEL_SNAP_DROP);
        orphan = in_packet && !item.first_in_packet && !packet_more;
        size_ok = record_size(item) <= limit[ring];
        open_left = (now == MODEL_PACKET && !packet_more) ? state.reserved - state.consumed : 0;
        admit = 1'b0;

        if (!subscribed) begin
          if (enabled[ring]) alloc[ring][lane] -= open_left;
          state.known = 1'b0;
          state.state = MODEL_IDLE;
          contig[channel][ring] = state;
          continue;
        end

        state.state = now;
        if (snapshot_more) begin
          admit = now == MODEL_SNAP && alloc[ring][lane] + flits <= Capacity && size_ok;
          if (admit) alloc[ring][lane] += flits;
          if (item.kind == KIND_SNAP_END) state.state = MODEL_IDLE;
          else if (!admit) state.state = MODEL_SNAP_DROP;
        end else if (packet_more) begin
          if (now == MODEL_PACKET) begin
            int sum = state.consumed + flits;
            int over = sum > state.reserved ? sum - state.reserved : 0;
            if (alloc[ring][lane] + over <= Capacity && size_ok) begin
              admit = 1'b1;
              alloc[ring][lane] += over;
              state.consumed = sum;
              if (over != 0) state.reserved = sum;
              if (item.last_in_packet) begin
                alloc[ring][lane] -= state.reserved - state.consumed;
                state.state = MODEL_IDLE;
              end
            end else begin
              alloc[ring][lane] -= state.reserved - state.consumed;
              state.state = item.last_in_packet ? MODEL_IDLE : MODEL_PACKET_DROP;
            end
          end else begin
            state.state = item.last_in_packet ? MODEL_IDLE : MODEL_PACKET_DROP;
          end
        end else if (orphan) begin
          alloc[ring][lane] -= open_left;
          state.state = item.last_in_packet ? MODEL_IDLE : MODEL_PACKET_DROP;
        end else begin
          int bound = int'(item.packet_flits);
          int need = (new_packet && flits < bound) ? bound : flits;
          alloc[ring][lane] -= open_left;
          admit = alloc[ring][lane] + need <= Capacity && size_ok &&
              (!new_packet || bound * 64 + 32 <= limit[ring]);
          if (admit) alloc[ring][lane] += need;
          if (new_packet) begin
            state.state = admit ? MODEL_PACKET : MODEL_PACKET_DROP;
            state.consumed = flits;
            state.reserved = need;
          end else if (item.kind == KIND_SNAP_BEGIN) begin
            state.state = admit ? MODEL_SNAP : MODEL_SNAP_DROP;
          end else begin
            state.state = MODEL_IDLE;
          end
        end

        gap = admit && gap_kind && same_epoch && above(item.position, state.expected) &&
            !packet_more;
        if (admit) begin
          if (gap) begin
            model_entry_t entry;
            entry.flit = '0;
            entry.flit.sop = 1'b1;
            entry.flit.eop = 1'b1;
            entry.flit.urgent = urgent_for(ring, channel, KIND_GAP);
            entry.flit.item.kind = KIND_GAP;
            entry.flit.item.channel = item.channel;
            entry.flit.item.line = LINE_BLOCK;
            entry.flit.item.position = state.expected;
            entry.flit.item.position_last = item.position - 1;
            entry.flit.item.epoch = item.epoch;
            entry.flit.item.delivery_drop = 1'b1;
            entry.made_gap = 1'b1;
            queue[ring][lane].push_back(entry);
            gaps_made++;
          end
          for (int beat = 0; beat < flits; beat++) begin
            model_entry_t entry;
            entry.flit.sop = beat == 0;
            entry.flit.eop = beat == flits - 1;
            entry.flit.urgent = urgent_for(ring, channel, item.kind);
            entry.flit.item = item;
            entry.flit.data = beats[beat];
            entry.made_gap = 1'b0;
            queue[ring][lane].push_back(entry);
          end
        end else begin
          drops[ring][lane]++;
        end

        if (item.kind == KIND_SESSION) begin
          state.known = 1'b1;
          state.expected = item.position;
          state.epoch = item.epoch;
        end else if (moves && !same_epoch) begin
          state.known = 1'b1;
          state.epoch = item.epoch;
          state.expected = admit ? advance : item.position;
        end else if (moves && admit && !above(
                state.expected, basis
            ) && (!packet_more || item.last_in_packet)) begin
          state.expected = advance;
        end
        contig[channel][ring] = state;
      end
    endfunction

    // draws the beats of an item, applies it to the model and queues its lane flits
    function void stage(input int lane, input hfh_item_t item);
      logic [BeatW-1:0] beats[$];
      int flits = item_flits(item);
      for (int beat = 0; beat < flits; beat++) begin
        logic [BeatW-1:0] data;
        for (int word = 0; word < BeatW / 32; word++) data[word*32+:32] = $urandom;
        beats.push_back(data);
      end
      this.item(lane, item, beats);
      for (int beat = 0; beat < flits; beat++) begin
        hfh_flit_t flit;
        flit.sop = beat == 0;
        flit.eop = beat == flits - 1;
        flit.urgent = 1'b0;
        flit.item = item;
        // only the first flit carries the descriptor
        if (beat != 0) begin
          for (int bit_index = 0; bit_index < $bits(hfh_item_t); bit_index++) begin
            flit.item[bit_index] = 1'($urandom_range(1));
          end
        end
        flit.data = beats[beat];
        pending[lane].push_back(flit);
      end
    endfunction

    // expected status of one queue
    function void queue_status(input int ring, input int lane, output int items,
                               output int head_bytes, output bit urgent, output bit backlog);
      int occupancy = 0;
      items = 0;
      urgent = 1'b0;
      head_bytes = 0;
      foreach (queue[ring][lane][index]) begin
        if (queue[ring][lane][index].flit.eop) items++;
        if (!queue[ring][lane][index].made_gap) occupancy++;
        if (queue[ring][lane][index].flit.urgent) urgent = 1'b1;
      end
      if (queue[ring][lane].size() != 0) begin
        head_bytes = queue[ring][lane][0].made_gap ? 32 :
            record_size(queue[ring][lane][0].flit.item);
      end
      if (items > 255) items = 255;
      backlog = occupancy > Capacity / 2;
    endfunction
  endclass

  // random lane sources
  typedef struct {
    logic [7:0]  epoch;
    logic [63:0] next;
    bit          packet_mode;
    bit          in_packet;
    logic [63:0] packet;
    int          index;
    int          count;
    int          snapshot_left;
    logic [63:0] snapshot_last;
  } source_t;

  class traffic;
    source_t source        [NumChannels];
    int      packet_lengths[NumChannels] [$];

    function new();
      foreach (source[channel]) begin
        source[channel].epoch = 8'($urandom);
        source[channel].next = 64'($urandom);
        source[channel].packet_mode = $urandom_range(3) == 0;
        source[channel].in_packet = 1'b0;
        source[channel].snapshot_left = -1;
      end
    endfunction

    static function int random_length();
      int pick = $urandom_range(99);
      if (pick < 60) return $urandom_range(24, 120);
      if (pick < 90) return $urandom_range(121, 400);
      if (pick < 97) return $urandom_range(401, 900);
      if (pick < 98) return $urandom_range(3900, 4100);
      return 0;
    endfunction

    static function hfh_item_t make_item(input hfh_kind_e kind, input int channel,
                                         input logic [63:0] position, input int length,
                                         input logic [7:0] epoch);
      hfh_item_t item;
      item = '0;
      item.kind = kind;
      item.channel = ChannelW'(channel);
      item.line = hfh_line_e'($urandom_range(2));
      item.position = position;
      item.position_last = position;
      item.timestamp = {$urandom, $urandom};
      item.length = LengthW'(length);
      item.epoch = epoch;
      return item;
    endfunction

    static function hfh_item_t make_packet_message(
        input int channel, input logic [63:0] packet, input int index, input int count,
        input int length, input logic [7:0] epoch, input int bound);
      hfh_item_t item = make_item(KIND_MESSAGE, channel, packet, length, epoch);
      item.packet_mode = 1'b1;
      item.packet_flits = (index == 0) ? PacketFlitsW'(bound > 255 ? 255 : bound) : '0;
      item.index = IndexW'(index);
      item.first_in_packet = index == 0;
      item.last_in_packet = index == count - 1;
      return item;
    endfunction

    // next item of a channel, or none when the source skips positions
    function bit next_item(input int channel, output hfh_item_t item);
      source_t state = source[channel];
      int pick = $urandom_range(99);
      bit emit = 1'b1;
      if (state.snapshot_left > 0) begin
        item = make_item(
            KIND_SNAP_MESSAGE,
            channel,
            state.next + 64'($urandom_range(
                int'(state.snapshot_last - state.next)
            )),
            random_length(),
            state.epoch
        );
        state.snapshot_left--;
      end else if (state.snapshot_left == 0) begin
        item = make_item(KIND_SNAP_END, channel, state.snapshot_last, 0, state.epoch);
        state.next = state.snapshot_last + 1;
        state.snapshot_left = -1;
      end else if (!state.in_packet && pick < 4) begin
        item = make_item(KIND_SNAP_BEGIN, channel, state.next, 0, state.epoch);
        item.position_last = state.next + 64'($urandom_range(1, 12));
        state.snapshot_last = item.position_last;
        state.snapshot_left = $urandom_range(0, 6);
      end else if (state.in_packet && pick >= 3) begin
        state.index++;
        item = make_packet_message(
            channel,
            state.packet,
            state.index,
            state.count,
            packet_lengths[channel][state.index],
            state.epoch,
            0
        );
        if (state.index == state.count - 1) state.in_packet = 1'b0;
      end else if (pick < 70) begin
        if (state.packet_mode) begin
          state.in_packet = 1'b1;
          state.packet = state.next;
          state.index = 0;
          state.count = $urandom_range(1, 5);
          state.next++;
          begin
            int bound = $urandom_range(0, 2);
            packet_lengths[channel].delete();
            for (int k = 0; k < state.count; k++) begin
              int length = random_length();
              int flits = (length + 63) / 64;
              packet_lengths[channel].push_back(length);
              bound += (flits == 0) ? 1 : flits;
            end
            item = make_packet_message(
                channel,
                state.packet,
                0,
                state.count,
                packet_lengths[channel][0],
                state.epoch,
                bound
            );
          end
          if (state.count == 1) state.in_packet = 1'b0;
        end else begin
          item = make_item(KIND_MESSAGE, channel, state.next, random_length(), state.epoch);
          state.next++;
        end
      end else if (pick < 78) begin
        item = make_item(KIND_HEARTBEAT, channel, state.next, 0, state.epoch);
      end else if (pick < 86) begin
        item = make_item(KIND_GAP, channel, state.next, 0, state.epoch);
        item.position_last = state.next + 64'($urandom_range(0, 20));
        item.packet_mode = state.packet_mode;
        state.next = item.position_last + 1;
      end else if (pick < 91) begin
        state.epoch++;
        state.in_packet = 1'b0;
        state.snapshot_left = -1;
        state.next = ($urandom_range(3) == 0) ? 64'hFFFF_FFFF_FFFF_FFF0 + 64'($urandom_range(15)) :
            64'($urandom);
        item = make_item(KIND_SESSION, channel, state.next, 10, state.epoch);
      end else if (pick < 95) begin
        state.next += 64'($urandom_range(1, 6));
        emit = 1'b0;
      end else begin
        item = make_item(KIND_SNAP_END, channel, state.next, 0, state.epoch);
      end
      source[channel] = state;
      return emit;
    endfunction
  endclass

  fanout_model model = new();
  int          seen_drops            [NumRings][2];
  int          flits_checked = 0;

  // lane and pop drivers, pop checker
  int          lane_idle_percent = 0;
  int          pop_idle_percent = 0;

  typedef struct {
    int ring;
    int lane;
  } pop_request_t;

  pop_request_t pop_pending    [$];
  bit           expect_valid   [2];
  bit           expect_made_gap[2];
  hfh_flit_t    expect_flit    [2];
  hfh_flit_t    popped_log     [$];

  always @(negedge clk) begin
    if (rst_n) begin
      // a pop returns its flit exactly two cycles later
      if (pop_flit_valid !== expect_valid[1]) begin
        fail($sformatf("pop_flit_valid_o is %b, expected %b", pop_flit_valid, expect_valid[1]));
      end
      if (expect_valid[1]) begin
        // a gap record made by hfh_fanout carries time_i of the cycle after its pop
        if (expect_made_gap[1]) expect_flit[1].item.timestamp = time_value;
        if (pop_flit !== expect_flit[1]) begin
          $display("got      sop %b eop %b urgent %b kind %0d ch %0d pos %0d last %0d len %0d",
                   pop_flit.sop, pop_flit.eop, pop_flit.urgent, pop_flit.item.kind,
                   pop_flit.item.channel, pop_flit.item.position, pop_flit.item.position_last,
                   pop_flit.item.length);
          $display("expected sop %b eop %b urgent %b kind %0d ch %0d pos %0d last %0d len %0d",
                   expect_flit[1].sop, expect_flit[1].eop, expect_flit[1].urgent,
                   expect_flit[1].item.kind, expect_flit[1].item.channel,
                   expect_flit[1].item.position, expect_flit[1].item.position_last,
                   expect_flit[1].item.length);
          fail("popped flit differs from the model");
        end
        popped_log.push_back(pop_flit);
        flits_checked++;
      end
      expect_valid[1] = expect_valid[0];
      expect_made_gap[1] = expect_made_gap[0];
      expect_flit[1] = expect_flit[0];

      for (int ring = 0; ring < NumRings; ring++) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (drop_valid[ring][lane]) seen_drops[ring][lane]++;
        end
      end
    end

    for (int lane = 0; lane < 2; lane++) begin
      if (rst_n && model.pending[lane].size() != 0 && $urandom_range(99) >= lane_idle_percent) begin
        lane_valid[lane] = 1'b1;
        lane_flit[lane]  = model.pending[lane].pop_front();
      end else begin
        lane_valid[lane] = 1'b0;
        lane_flit[lane]  = hfh_flit_t'({$urandom, $urandom, $urandom, $urandom});
      end
    end

    time_value = time_value + 64'd3;
    expect_valid[0] = 1'b0;
    pop_valid = 1'b0;
    if (rst_n && pop_pending.size() != 0 && $urandom_range(99) >= pop_idle_percent) begin
      pop_request_t request;
      model_entry_t entry;
      request = pop_pending.pop_front();
      if (model.queue[request.ring][request.lane].size() == 0) begin
        fail("testbench popped an empty model queue");
      end
      entry = model.pop(request.ring, request.lane);
      pop_valid = 1'b1;
      pop_ring = RingW'(request.ring);
      pop_lane = request.lane[0];
      expect_valid[0] = 1'b1;
      expect_made_gap[0] = entry.made_gap;
      expect_flit[0] = entry.flit;
    end
  end

  // stimulus helpers
  task automatic send(input int lane, input hfh_item_t item);
    model.stage(lane, item);
  endtask

  task automatic settle();
    while (model.pending[0].size() != 0 || model.pending[1].size() != 0 || pop_pending.size() != 0)
      @(posedge clk);
    repeat (6) @(posedge clk);
  endtask

  bit check_now = 1'b0;

  task automatic check_status();
    check_now = 1'b1;
    while (check_now) @(posedge clk);
  endtask

  always @(negedge clk) begin
    if (check_now) begin
      for (int ring = 0; ring < NumRings; ring++) begin
        bit urgent;
        bit backlog;
        urgent  = 1'b0;
        backlog = 1'b0;
        for (int lane = 0; lane < 2; lane++) begin
          int items;
          int head_bytes;
          bit lane_urgent;
          bit lane_backlog;
          model.queue_status(ring, lane, items, head_bytes, lane_urgent, lane_backlog);
          urgent |= lane_urgent;
          backlog |= lane_backlog;
          if (int'(queue_items[ring][lane]) != items) begin
            fail($sformatf(
                 "ring %0d lane %0d items %0d, expected %0d",
                 ring,
                 lane,
                 queue_items[ring][lane],
                 items
                 ));
          end
          if (int'(queue_head_bytes[ring][lane]) != head_bytes) begin
            fail($sformatf(
                 "ring %0d lane %0d head bytes %0d, expected %0d",
                 ring,
                 lane,
                 queue_head_bytes[ring][lane],
                 head_bytes
                 ));
          end
          if (seen_drops[ring][lane] != model.drops[ring][lane]) begin
            fail($sformatf(
                 "ring %0d lane %0d drops %0d, expected %0d",
                 ring,
                 lane,
                 seen_drops[ring][lane],
                 model.drops[ring][lane]
                 ));
          end
        end
        if (queue_urgent[ring] !== urgent) begin
          fail($sformatf("ring %0d urgent %b, expected %b", ring, queue_urgent[ring], urgent));
        end
        if (queue_backlog[ring] !== backlog) begin
          fail($sformatf("ring %0d backlog %b, expected %b", ring, queue_backlog[ring], backlog));
        end
      end
      check_now = 1'b0;
    end
  end

  task automatic drain(input int ring, input int lane, input int count);
    for (int index = 0; index < count; index++) begin
      pop_request_t request;
      request.ring = ring;
      request.lane = lane;
      pop_pending.push_back(request);
    end
  endtask

  task automatic drain_all();
    for (int ring = 0; ring < NumRings; ring++) begin
      for (int lane = 0; lane < 2; lane++) drain(ring, lane, model.queue[ring][lane].size());
    end
    settle();
    check_status();
  endtask

  // the model and the design see the same table
  task automatic apply_subscriptions();
    @(negedge clk);
    for (int channel = 0; channel < NumChannels; channel++) begin
      subscription[channel] = model.subscription[channel];
    end
  endtask

  task automatic subscribe(input int channel, input logic [15:0] mask);
    model.subscription[channel].ring_mask = mask;
    apply_subscriptions();
  endtask

  task automatic set_urgent(input int ring, input hfh_kind_e kind);
    for (int channel = 0; channel < NumChannels; channel++) begin
      model.subscription[channel].urgent_kinds[ring][int'(kind)] = 1'b1;
    end
    apply_subscriptions();
  endtask

  task automatic random_subscriptions();
    for (int channel = 0; channel < NumChannels; channel++) begin
      model.subscription[channel] = '0;
      model.subscription[channel].ring_mask = 16'($urandom);
      for (int ring = 0; ring < NumRings; ring++) begin
        model.subscription[channel].urgent_kinds[ring] = 8'($urandom) & 8'($urandom);
      end
    end
    apply_subscriptions();
  endtask

  // reset while items and pops are in flight, then items from the first cycle after it
  task automatic reset_in_traffic();
    repeat ($urandom_range(5, 40)) @(negedge clk);
    rst_n = 1'b0;
    model.pending[0].delete();
    model.pending[1].delete();
    pop_pending.delete();
    expect_valid[0] = 1'b0;
    expect_valid[1] = 1'b0;
    for (int ring = 0; ring < NumRings; ring++) model.flush(ring);
    repeat (3) @(negedge clk);
    for (int ring = 0; ring < NumRings; ring++) begin
      for (int lane = 0; lane < 2; lane++) begin
        model.drops[ring][lane] = 0;
        seen_drops[ring][lane]  = 0;
      end
    end
    for (int step = 0; step < 10; step++) begin
      int lane;
      int channel;
      hfh_item_t item;
      lane = $urandom_range(1);
      channel = lane * LaneChannels + $urandom_range(LaneChannels - 1);
      if (sources.next_item(channel, item)) send(lane, item);
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic set_ring_size(input int ring, input int size_log2);
    @(negedge clk);
    ring_size_log2[ring] = 5'(size_log2);
    model.limit[ring] = (1 << (size_log2 - 1)) - 32;
    repeat (2) @(negedge clk);
  endtask

  task automatic disable_ring(input int ring, input int cycles);
    @(negedge clk);
    ring_enable[ring] = 1'b0;
    model.flush(ring);
    repeat (cycles) @(negedge clk);
    ring_enable[ring] = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // the lane is idle, so the release lands before the next item
  task automatic disable_channel(input int channel, input int cycles);
    @(negedge clk);
    channel_enable[channel] = 1'b0;
    model.disable_channel(channel, channel < LaneChannels ? 0 : 1);
    repeat (cycles) @(negedge clk);
    channel_enable[channel] = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic expect_gap(input int index, input logic [63:0] first, input logic [63:0] last,
                            input bit urgent);
    hfh_flit_t flit;
    flit = popped_log[index];
    if (flit.item.kind != KIND_GAP || flit.item.position != first
        || flit.item.position_last != last || flit.urgent != urgent) begin
      fail($sformatf(
           "expected gap %0d..%0d urgent %b, popped kind %0d %0d..%0d urgent %b",
           first,
           last,
           urgent,
           flit.item.kind,
           flit.item.position,
           flit.item.position_last,
           flit.urgent
           ));
    end
  endtask

  task automatic send_messages(input int lane, input int channel, input int first, input int count,
                               input int length, input logic [7:0] epoch);
    for (int index = first; index < first + count; index++) begin
      send(lane, traffic::make_item(KIND_MESSAGE, channel, 64'(index), length, epoch));
    end
  endtask

  task automatic send_packet(input int channel, input int packet, input int first, input int count,
                             input int total, input int bound);
    for (int index = first; index < first + count; index++) begin
      send(0, traffic::make_packet_message(channel, 64'(packet), index, total, 30, 8'd4, bound));
    end
  endtask

  // scenario
  int     seed;
  traffic sources;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d, %0d rings, %0d channels", seed, NumRings, NumChannels);
    void'($urandom(seed));

    rst_n = 1'b0;
    pop_valid = 1'b0;
    pop_ring = '0;
    pop_lane = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      lane_valid[lane] = 1'b0;
      lane_flit[lane]  = '0;
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      subscription[channel]   = '0;
      channel_enable[channel] = 1'b1;
    end
    time_value = 64'd1_000_000;
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_enable[ring] = 1'b1;
      ring_size_log2[ring] = 5'd20;
      model.limit[ring] = (1 << 19) - 32;
    end
    for (int ring = 0; ring < NumRings; ring++) begin
      seen_drops[ring][0] = 0;
      seen_drops[ring][1] = 0;
    end
    repeat (5) @(posedge clk);

    // two rings, urgent marking, both lanes at once, from the first cycle after reset
    subscribe(3, 16'b0011);
    subscribe(LaneChannels + 1, 16'b0110);
    set_urgent(1, KIND_GAP);
    set_urgent(1, KIND_HEARTBEAT);
    set_urgent(2, KIND_SESSION);
    send(0, traffic::make_item(KIND_SESSION, 3, 100, 10, 8'd1));
    send(0, traffic::make_item(KIND_MESSAGE, 3, 100, 40, 8'd1));
    send(0, traffic::make_item(KIND_MESSAGE, 3, 101, 130, 8'd1));
    send(0, traffic::make_item(KIND_MESSAGE, 3, 102, 64, 8'd1));
    send(0, traffic::make_item(KIND_MESSAGE, 3, 103, 65, 8'd1));
    send(0, traffic::make_item(KIND_HEARTBEAT, 3, 104, 0, 8'd1));
    send(1, traffic::make_item(KIND_SESSION, LaneChannels + 1, 1000, 10, 8'd5));
    send_messages(1, LaneChannels + 1, 1000, 5, 200, 8'd5);
    @(posedge clk);
    #1 rst_n = 1'b1;
    settle();
    check_status();
    if (queue_items[0][0] != 8'd6 || queue_items[1][1] != 8'd6 || !queue_urgent[1]
        || queue_urgent[0] || !queue_urgent[2]) begin
      fail("item counts or urgent flags after the first items");
    end
    drain_all();
    $display("two rings and urgent marking: pass");

    // ring 1 fills, drops, and reports the exact range before the next message
    subscribe(4, 16'b0010);
    send_messages(0, 4, 0, 15, 512, 8'd2);
    send_messages(0, 3, 104, 8, 150, 8'd1);
    settle();
    check_status();
    if (seen_drops[1][0] != 6 || seen_drops[0][0] != 0) begin
      fail($sformatf("ring 1 dropped %0d, ring 0 dropped %0d", seen_drops[1][0], seen_drops[0][0]));
    end
    drain_all();
    send_messages(0, 3, 112, 1, 20, 8'd1);
    settle();
    check_status();
    if (queue_items[1][0] != 8'd2 || queue_head_bytes[1][0] != 17'd32 || !queue_urgent[1]) begin
      fail("ring 1 does not show a pending urgent gap record");
    end
    popped_log.delete();
    drain(1, 0, model.queue[1][0].size());
    settle();
    expect_gap(0, 106, 111, 1'b1);
    drain_all();
    $display("drop and exact gap record: pass");

    // packet mode, a whole packet is dropped for ring 2 and later named by a gap record
    subscribe(6, 16'b0101);
    subscribe(5, 16'b0100);
    send_messages(0, 5, 0, 15, 512, 8'd3);
    send_packet(6, 500, 0, 4, 4, 12);
    settle();
    check_status();
    if (seen_drops[2][0] != 4 || seen_drops[0][0] != 0 || queue_items[0][0] != 8'd4) begin
      fail("packet 500 was not dropped whole for ring 2 and kept whole for ring 0");
    end
    drain_all();
    send_packet(6, 501, 0, 1, 3, 3);
    send_messages(0, 5, 15, 15, 512, 8'd3);
    send_messages(0, 5, 30, 1, 384, 8'd3);
    send_packet(6, 501, 1, 2, 3, 3);
    settle();
    check_status();
    if (seen_drops[2][0] != 5) fail("the reservation of packet 501 did not hold");
    popped_log.delete();
    drain(2, 0, model.queue[2][0].size());
    settle();
    expect_gap(0, 500, 500, 1'b0);
    drain_all();
    $display("packet mode whole-packet drop: pass");

    // a channel disable returns the unused reservation of its open packet, and the rest of the
    // packet is then charged message by message
    send_packet(6, 502, 0, 1, 3, 100);
    settle();
    disable_channel(6, 6);
    send_messages(0, 5, 31, 20, 320, 8'd3);
    settle();
    check_status();
    if (seen_drops[2][0] != 5) fail("the reservation of packet 502 outlived its channel disable");
    send_packet(6, 502, 1, 2, 3, 100);
    settle();
    check_status();
    if (seen_drops[2][0] != 5) fail("the rest of packet 502 was not taken after the release");
    popped_log.delete();
    drain(2, 0, model.queue[2][0].size());
    settle();
    begin
      int packet_flits = 0;
      foreach (popped_log[index]) begin
        if (popped_log[index].item.channel == 6) begin
          if (popped_log[index].item.position != 502
              || popped_log[index].item.index != IndexW'(packet_flits)) begin
            fail("ring 2 took a message of channel 6 out of packet 502 or out of order");
          end
          packet_flits++;
        end
      end
      if (packet_flits != 3) begin
        fail($sformatf("ring 2 took %0d of the 3 messages of packet 502", packet_flits));
      end
    end
    drain_all();
    $display("channel disable releases a packet reservation: pass");

    // ring disable flushes the queues and forgets the expected positions
    send_messages(0, 3, 113, 3, 40, 8'd1);
    settle();
    disable_ring(1, 2);
    check_status();
    popped_log.delete();
    send_messages(0, 3, 200, 1, 20, 8'd1);
    settle();
    check_status();
    drain(1, 0, model.queue[1][0].size());
    drain(0, 0, model.queue[0][0].size());
    settle();
    if (popped_log.size() != 6 || popped_log[0].item.kind != KIND_MESSAGE) begin
      fail("ring 1 reported a gap after it was flushed");
    end
    expect_gap(4, 116, 199, 1'b0);
    drain_all();
    $display("ring disable: pass");

    // a record must also be at most half the ring size less 32 bytes
    if (NumRings > 3) begin
      subscribe(2, 16'b1001);
      set_ring_size(3, 12);
      send_messages(0, 2, 300, 1, 1992, 8'd6);
      send_messages(0, 2, 301, 1, 1993, 8'd6);
      settle();
      check_status();
      if (seen_drops[3][0] != 1 || seen_drops[0][0] != 0) fail("ring size limit not applied");
      drain_all();
      send_messages(0, 2, 302, 1, 30, 8'd6);
      settle();
      popped_log.delete();
      drain(3, 0, model.queue[3][0].size());
      settle();
      expect_gap(0, 301, 301, 1'b0);
      drain_all();
      subscribe(2, 16'b0000);
      $display("ring size limit: pass");
    end

    // a snapshot that loses an item loses the rest, and the replaced range is named later
    subscribe(1, 16'b0011);
    subscribe(4, 16'b0010);
    send_messages(0, 4, 15, 15, 512, 8'd2);
    begin
      hfh_item_t item;
      item = traffic::make_item(KIND_SNAP_BEGIN, 1, 400, 0, 8'd7);
      item.position_last = 409;
      send(0, item);
      for (int index = 0; index < 10; index++) begin
        send(0, traffic::make_item(KIND_SNAP_MESSAGE, 1, 64'(400 + index), 30, 8'd7));
      end
      send(0, traffic::make_item(KIND_SNAP_END, 1, 409, 0, 8'd7));
    end
    settle();
    check_status();
    drain_all();
    send_messages(0, 1, 410, 1, 30, 8'd7);
    settle();
    popped_log.delete();
    drain(1, 0, model.queue[1][0].size());
    settle();
    expect_gap(0, 400, 409, 1'b1);
    if (popped_log.size() != 2) fail("ring 1 kept part of a dropped snapshot");
    drain_all();

    // a heartbeat also exposes what the ring missed
    send_messages(0, 4, 30, 15, 512, 8'd2);
    send_messages(0, 1, 411, 5, 600, 8'd7);
    settle();
    drain_all();
    send(0, traffic::make_item(KIND_HEARTBEAT, 1, 416, 0, 8'd7));
    settle();
    popped_log.delete();
    drain(1, 0, model.queue[1][0].size());
    settle();
    expect_gap(0, 411, 415, 1'b1);
    drain_all();
    $display("whole snapshots and heartbeat gaps: pass");

    // random traffic with partial drains
    sources = new();
    for (int round = 0; round < RandomRounds; round++) begin
      if (round % 8 == 0) random_subscriptions();
      if (round % 10 == 5) disable_ring($urandom_range(NumRings - 1), $urandom_range(1, 3));
      if (round % 10 == 7) disable_channel($urandom_range(NumChannels - 1), $urandom_range(1, 8));
      lane_idle_percent = $urandom_range(50);
      pop_idle_percent  = $urandom_range(50);
      if (round == RandomRounds / 2) begin
        for (int step = 0; step < 60; step++) begin
          int lane;
          int channel;
          hfh_item_t item;
          lane = $urandom_range(1);
          channel = lane * LaneChannels + $urandom_range(LaneChannels - 1);
          if (sources.next_item(channel, item)) send(lane, item);
        end
        reset_in_traffic();
        settle();
        check_status();
        $display("reset in traffic: pass");
      end
      for (int step = 0; step < 60; step++) begin
        int lane;
        int channel;
        hfh_item_t item;
        lane = $urandom_range(1);
        channel = lane * LaneChannels + $urandom_range(LaneChannels - 1);
        if (sources.next_item(channel, item)) send(lane, item);
      end
      settle();
      check_status();
      for (int ring = 0; ring < NumRings; ring++) begin
        for (int lane = 0; lane < 2; lane++) begin
          int size;
          size = model.queue[ring][lane].size();
          drain(ring, lane, $urandom_range(2) == 0 ? size : $urandom_range(size));
        end
      end
      pop_pending.shuffle();
      settle();
      check_status();
    end
    lane_idle_percent = 0;
    pop_idle_percent  = 0;
    drain_all();

    $display("%0d flits checked, %0d gap records made", flits_checked, model.gaps_made);
    $display("TEST PASSED");
    $finish;
  end

endmodule
