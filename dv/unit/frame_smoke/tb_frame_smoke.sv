module tb_frame_smoke;
  import hfh_pkg::*;

  localparam hfh_cfg_t CFG = HFH_CFG;
  localparam int unsigned WatchdogCycles = 300000;
  localparam int unsigned Lanes = StreamBytes;
  localparam int unsigned LatencyLimit = 4;
  localparam int unsigned TestPort = 1;

  // Committed entries can also wait in the output register and the read register of a queue.
  // The model refuses a case whose outcome would depend on them.
  localparam int unsigned QueueSlack = 2;

  localparam int unsigned MoldProfile = 2;
  localparam int unsigned LittleProfile = 5;
  localparam int unsigned OpenProfile = 7;
  localparam int unsigned MoldChannel = 12;
  localparam int unsigned LittleChannel = 5;
  localparam int unsigned OpenChannel = 40;

  typedef enum int {
    FAULT_NONE,
    FAULT_ERROR,
    FAULT_COUNT_HIGH,
    FAULT_COUNT_LOW,
    FAULT_TRUNCATE,
    FAULT_LENGTH
  } fault_e;

  class packet_c;
    int unsigned                 channel;
    hfh_line_e                   line;
    logic         [   TimeW-1:0] timestamp;
    logic         [ContextW-1:0] request_context;
    logic         [         7:0] generation;
    bit                          error;
    bit                          timed;
    bit                          beats_held;
    int unsigned                 beat_gap;
    byte unsigned                payload         [$];
    int unsigned                 arrival         [$];

    function new(int unsigned channel);
      this.channel = channel;
      line = ($urandom_range(0, 1) == 0) ? LINE_A : LINE_B;
      timestamp = {$urandom, $urandom};
      request_context = ContextW'($urandom);
      generation = 8'($urandom);
      error = 1'b0;
      timed = 1'b1;
      beats_held = 1'b0;
      beat_gap = 0;
    endfunction

    function void put(longint unsigned value, int unsigned width, bit big_endian);
      for (int unsigned k = 0; k < width; k++) begin
        int unsigned shift;
        shift = big_endian ? width - 1 - k : k;
        payload.push_back(8'(value >> (8 * shift)));
      end
    endfunction

    function void fill(int unsigned count);
      repeat (count) payload.push_back(8'($urandom));
    endfunction

    function int unsigned beats();
      return (payload.size() + Lanes - 1) / Lanes;
    endfunction
  endclass

  // what the reference model predicts for one packet
  class outcome_c;
    hfh_message_t descriptors[$];
    int unsigned  arrivals   [$];
    hfh_beat_t    beats      [$];
    int unsigned  beat_kind  [$];
    int unsigned  beat_ready [$];
    int           stamp_low  [$];
    bit           dropped;
    hfh_drop_e    reason;
  endclass

  // clock, cycle count and watchdog
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned now = 0;

  always #1 clk = ~clk;

  always @(posedge clk) now <= now + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // device under test
  logic                             in_valid;
  hfh_payload_beat_t                in_beat;
  hfh_profile_t                     profiles        [CFG.num_profiles];
  logic              [ProfileW-1:0] channel_profiles[CFG.num_channels];
  logic                             desc_valid;
  hfh_message_t                     desc;
  logic                             desc_ready;
  logic                             beat_valid;
  hfh_beat_t                        beat;
  logic                             beat_ready;
  logic                             drop_valid;
  hfh_drop_e                        drop_reason;
  logic                             busy;

  hfh_frame #(
      .CFG     (CFG),
      .PORT    (TestPort),
      .RECOVERY(1'b0)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .in_valid_i       (in_valid),
      .in_i             (in_beat),
      .profile_i        (profiles),
      .channel_profile_i(channel_profiles),
      .cycle_i          (now[StampW-1:0]),
      .desc_valid_o     (desc_valid),
      .desc_o           (desc),
      .desc_ready_i     (desc_ready),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat),
      .beat_ready_i     (beat_ready),
      .drop_valid_o     (drop_valid),
      .drop_reason_o    (drop_reason),
      .busy_o           (busy)
  );

  // profiles
  function automatic hfh_profile_t mold_profile();
    hfh_profile_t profile;
    profile = '0;
    profile.header_bytes = 8'd20;
    profile.session_offset = 8'd0;
    profile.session_bytes = 4'd10;
    profile.session_big_endian = 1'b1;
    profile.sequence_offset = 8'd10;
    profile.sequence_bytes = 4'd8;
    profile.sequence_big_endian = 1'b1;
    profile.count_offset = 8'd18;
    profile.count_bytes = 2'd2;
    profile.count_big_endian = 1'b1;
    profile.length_offset = 8'd0;
    profile.length_bytes = 2'd2;
    profile.length_big_endian = 1'b1;
    profile.length_adjust = 16'sd2;
    profile.first_sequence = 64'd1;
    return profile;
  endfunction

  // little endian, one-byte length after a type byte, sequence counts packets
  function automatic hfh_profile_t little_profile();
    hfh_profile_t profile;
    profile = '0;
    profile.header_bytes = 8'd12;
    profile.session_offset = 8'd0;
    profile.session_bytes = 4'd4;
    profile.sequence_offset = 8'd4;
    profile.sequence_bytes = 4'd4;
    profile.count_offset = 8'd8;
    profile.count_bytes = 2'd1;
    profile.length_offset = 8'd1;
    profile.length_bytes = 2'd1;
    profile.length_adjust = 16'sd0;
    profile.packet_sequencing = 1'b1;
    return profile;
  endfunction

  // no count field, a four-byte sequence that can wrap, length counts itself
  function automatic hfh_profile_t open_profile();
    hfh_profile_t profile;
    profile = '0;
    profile.header_bytes = 8'd8;
    profile.session_offset = 8'd0;
    profile.session_bytes = 4'd2;
    profile.session_big_endian = 1'b1;
    profile.sequence_offset = 8'd2;
    profile.sequence_bytes = 4'd4;
    profile.sequence_big_endian = 1'b1;
    profile.count_bytes = 2'd0;
    profile.length_offset = 8'd0;
    profile.length_bytes = 2'd2;
    profile.length_big_endian = 1'b0;
    profile.length_adjust = 16'sd0;
    return profile;
  endfunction

  // packet builders
  function automatic packet_c mold_packet(longint unsigned sequence_number, int unsigned lengths[$],
                                          int count = -1);
    packet_c packet;
    packet = new(MoldChannel);
    packet.put(64'h4d4f4c4455445036, 8, 1'b1);
    packet.put(64'h3431, 2, 1'b1);
    packet.put(sequence_number, 8, 1'b1);
    packet.put((count < 0) ? lengths.size() : count, 2, 1'b1);
    foreach (lengths[i]) begin
      packet.put(lengths[i] - 2, 2, 1'b1);
      packet.fill(lengths[i] - 2);
    end
    return packet;
  endfunction

  function automatic packet_c little_packet(longint unsigned sequence_number,
                                            int unsigned lengths[$], int count = -1);
    packet_c packet;
    packet = new(LittleChannel);
    packet.put(32'h0badcafe, 4, 1'b0);
    packet.put(sequence_number, 4, 1'b0);
    packet.put((count < 0) ? lengths.size() : count, 1, 1'b0);
    packet.put(0, 3, 1'b0);
    foreach (lengths[i]) begin
      packet.fill(1);
      packet.put(lengths[i], 1, 1'b0);
      packet.fill(lengths[i] - 2);
    end
    return packet;
  endfunction

  // a field value below 2 is a length shorter than the field itself
  function automatic packet_c open_packet(longint unsigned sequence_number, int unsigned fields[$]);
    packet_c packet;
    packet = new(OpenChannel);
    packet.put(16'h5a17, 2, 1'b1);
    packet.put(sequence_number, 4, 1'b1);
    packet.put(0, 2, 1'b0);
    foreach (fields[i]) begin
      packet.put(fields[i], 2, 1'b0);
      packet.fill((fields[i] >= 2) ? fields[i] - 2 : 5);
    end
    return packet;
  endfunction

  // reference model
  function automatic longint unsigned wire_value(packet_c packet, int unsigned offset,
                                                 int unsigned width, bit big_endian);
    longint unsigned value;
    value = 0;
    for (int unsigned k = 0; k < width; k++) begin
      int unsigned shift;
      shift = big_endian ? width - 1 - k : k;
      value |= longint'(packet.payload[offset+k]) << (8 * shift);
    end
    return value;
  endfunction

  function automatic outcome_c model(packet_c packet);
    outcome_c                       result;
    hfh_profile_t                   profile;
    hfh_message_t                   template;
    int unsigned                    size;
    int unsigned                    last_start;
    int unsigned                    header;
    int unsigned                    field_offset;
    int unsigned                    field_bytes;
    int                             adjust;
    int unsigned                    session_width;
    int unsigned                    sequence_width;
    int unsigned                    count_width;
    logic            [SessionW-1:0] session;
    longint unsigned                sequence_number;
    longint unsigned                mask;
    int unsigned                    count;
    bit                             has_count;
    int unsigned                    start;
    int unsigned                    released;
    int unsigned                    queued;
    bit                             done;
    bit                             failed;
    hfh_drop_e                      reason;
    int unsigned                    smallest;
    int unsigned                    bound;
    int unsigned                    packet_flits;

    result = new();
    profile = profiles[channel_profiles[packet.channel]];
    size = packet.payload.size();
    last_start = ((size - 1) / Lanes) * Lanes;
    header = profile.header_bytes;
    field_offset = profile.length_offset;
    field_bytes = (profile.length_bytes >= 2) ? 2 : 1;
    adjust = $signed(profile.length_adjust);
    session_width = (profile.session_bytes > 10) ? 10 : profile.session_bytes;
    sequence_width = (profile.sequence_bytes > 8) ? 8 : profile.sequence_bytes;
    count_width = (profile.count_bytes > 2) ? 2 : profile.count_bytes;
    has_count = count_width != 0;

    // header fields, read only when the payload holds the header, session id in wire order
    session = '0;
    sequence_number = 0;
    count = 0;
    if (size >= header) begin
      for (int unsigned k = 0; k < session_width; k++) begin
        int unsigned source;
        source = int'(profile.session_offset) + k;
        session[8*k+:8] = packet.payload[source];
      end
      sequence_number =
          wire_value(packet, profile.sequence_offset, sequence_width, profile.sequence_big_endian);
      count = int'(wire_value(packet, profile.count_offset, count_width, profile.count_big_endian));
    end
    mask = (sequence_width >= 8) ? '1 : (64'd1 << (8 * sequence_width)) - 1;

    // flit bound of the packet: payload flits plus the count, or without a count field the
    // payload over the smallest message rounded down to a power of two
    smallest = 1;
    while (smallest * 2 <= field_offset + field_bytes) smallest *= 2;
    bound = has_count ? count : size / smallest;
    packet_flits = (size + BeatBytes - 1) / BeatBytes + bound;
    if (packet_flits > 255) packet_flits = 255;

    template = '0;
    template.channel = ChannelW'(packet.channel);
    template.line = packet.line;
    template.port = PortW'(TestPort);
    template.timestamp = packet.timestamp;
    template.packet_mode = profile.packet_sequencing;
    template.session = session;
    template.request_context = packet.request_context;
    template.generation = packet.generation;

    released = 0;
    queued = 0;
    done = 1'b0;
    failed = 1'b0;
    reason = DROP_FRAME_SPLIT;

    if (size < header) begin
      failed = 1'b1;
      reason = packet.error ? DROP_MAC_ERROR : DROP_FRAME_SPLIT;
    end else if (size == header) begin
      if (packet.error) begin
        failed = 1'b1;
        reason = DROP_MAC_ERROR;
      end else if (has_count && count != 0) begin
        failed = 1'b1;
        reason = DROP_FRAME_COUNT;
      end else begin
        hfh_message_t heartbeat;
        heartbeat = template;
        heartbeat.kind = KIND_HEARTBEAT;
        heartbeat.position = sequence_number;
        heartbeat.stamp = StampW'(packet.arrival[packet.arrival.size()-1]);
        heartbeat.first_in_packet = 1'b1;
        heartbeat.last_in_packet = 1'b1;
        heartbeat.packet_flits = PacketFlitsW'(packet_flits);
        result.descriptors.push_back(heartbeat);
        result.arrivals.push_back(packet.arrival[packet.arrival.size()-1]);
        result.stamp_low.push_back(-1);
        done = 1'b1;
      end
    end else if (has_count && count == 0) begin
      failed = 1'b1;
      reason = (packet.error && header >= last_start) ? DROP_MAC_ERROR : DROP_FRAME_COUNT;
    end else begin
      start = header;
      while (!done && !failed) begin
        int unsigned field_last;
        int          length;
        int unsigned last;
        bit          whole;
        bit          flagged_last;

        field_last = start + field_offset + field_bytes - 1;
        if (field_last >= size) begin
          failed = 1'b1;
          reason = packet.error ? DROP_MAC_ERROR : DROP_FRAME_SPLIT;
          break;
        end
        length = int'(wire_value(packet, start + field_offset, field_bytes,
                                 profile.length_big_endian)) + adjust;
        if (length < int'(field_offset + field_bytes)) begin
          failed = 1'b1;
          reason = (packet.error && field_last >= last_start) ? DROP_MAC_ERROR : DROP_FRAME_SPLIT;
          break;
        end
        last = start + length - 1;
        if (last >= size) begin
          failed = 1'b1;
          reason = packet.error ? DROP_MAC_ERROR : DROP_FRAME_SPLIT;
          break;
        end
        if (packet.error && last >= last_start) begin
          failed = 1'b1;
          reason = DROP_MAC_ERROR;
          break;
        end

        // A message that the beat queue cannot hold ends the packet. Beats of earlier messages
        // count only when the reader holds beat_ready low for the whole packet.
        begin
          int unsigned beats;
          int unsigned waiting;
          beats   = (length + BeatBytes - 1) / BeatBytes;
          waiting = packet.beats_held ? queued : 0;
          if (waiting + beats > CFG.port_beat_depth + QueueSlack) begin
            failed = 1'b1;
            reason = DROP_OVERRUN;
            break;
          end
          if (waiting + beats > CFG.port_beat_depth) begin
            $fatal(1, "TEST FAILED: testbench case of %0d beats is too close to the queue depth",
                   waiting + beats);
          end
          queued += beats;
        end

        // the message is complete and released
        whole = last == size - 1;
        flagged_last = whole && !(has_count && released + 1 < count);
        begin
          hfh_message_t message;
          message = template;
          message.kind = KIND_MESSAGE;
          message.position = profile.packet_sequencing ? sequence_number
                                                       : (sequence_number + released) & mask;
          message.index = IndexW'(released);
          message.length = LengthW'(length);
          message.stamp = StampW'(packet.arrival[last/Lanes]);
          message.first_in_packet = released == 0;
          message.last_in_packet = flagged_last;
          message.packet_flits = (released == 0) ? PacketFlitsW'(packet_flits) : '0;
          result.descriptors.push_back(message);
          result.arrivals.push_back(packet.arrival[last/Lanes]);
          result.stamp_low.push_back(-1);
          for (int unsigned base = 0; base < length; base += BeatBytes) begin
            hfh_beat_t expected;
            expected = '0;
            expected.last = base + BeatBytes >= length;
            for (int unsigned k = 0; k < BeatBytes && base + k < length; k++) begin
              expected.data[8*k+:8] = packet.payload[start+base+k];
            end
            result.beats.push_back(expected);
            result.beat_kind.push_back((base != 0) ? 0 : (length > BeatBytes) ? 2 : 1);
            result.beat_ready.push_back(packet.arrival[last/Lanes]);
          end
        end
        released++;

        if (flagged_last) begin
          done = 1'b1;
        end else if (whole || (has_count && released == count)) begin
          failed = 1'b1;
          reason = DROP_FRAME_COUNT;
        end else begin
          start = last + 1;
        end
      end
    end

    if (failed) begin
      result.dropped = 1'b1;
      result.reason  = reason;
      if (released != 0) begin
        hfh_message_t abort;
        abort = template;
        abort.kind = KIND_NONE;
        abort.position = profile.packet_sequencing ? sequence_number
                                                   : (sequence_number + released) & mask;
        abort.index = IndexW'(released);
        abort.stamp = StampW'(packet.arrival[packet.arrival.size()-1]);
        abort.aborted = 1'b1;
        result.descriptors.push_back(abort);
        result.arrivals.push_back(packet.arrival[packet.arrival.size()-1]);

        // a full queue is found at a beat the model does not predict, so any beat of the
        // packet can give the stamp
        result.stamp_low.push_back((reason == DROP_OVERRUN) ? int'(packet.arrival[0]) : -1);
      end
    end
    return result;
  endfunction

  // expectations, in output order
  hfh_message_t expected_descriptors     [$];
  int unsigned  expected_arrivals        [$];
  bit           expected_timed           [$];
  int           expected_stamp_low       [$];
  hfh_beat_t    expected_beats           [$];
  int unsigned  expected_beat_kind       [$];
  int unsigned  expected_beat_ready      [$];
  hfh_drop_e    expected_drops           [$];

  int unsigned  packets_sent = 0;
  int unsigned  descriptors_seen = 0;
  int unsigned  beats_seen = 0;
  int unsigned  drops_seen = 0;
  int unsigned  overruns_seen = 0;
  int unsigned  latency_max = 0;
  int unsigned  latency_samples = 0;
  int unsigned  beat_latency_min         [3] = '{0, 1000, 1000};

  // output side: ready pattern and checks, evaluated at the falling edge
  int unsigned  desc_ready_percent = 100;
  int unsigned  beat_ready_percent = 100;

  // an overrun packet is checked as a prefix of its clean outcome
  bit           overrun_mode = 1'b0;
  outcome_c     overrun_outcome;
  hfh_message_t overrun_descriptors      [$];
  hfh_beat_t    overrun_beats            [$];
  hfh_drop_e    overrun_drops            [$];

  function automatic void show(string label, hfh_message_t value);
    $display(
        "  %s kind %0d ch %0d line %0d port %0d pos %0h idx %0d len %0d stamp %0d pm %0b f %0b l %0b a %0b session %h ctx %0d gen %0d time %h flits %0d",
        label, value.kind, value.channel, value.line, value.port, value.position, value.index,
        value.length, value.stamp, value.packet_mode, value.first_in_packet, value.last_in_packet,
        value.aborted, value.session, value.request_context, value.generation, value.timestamp,
        value.packet_flits);
  endfunction

  // a stamp given as a range must lie between the first and the last beat of the packet
  function automatic bit stamp_fits(hfh_message_t value, hfh_message_t expected,
                                    int unsigned arrival, int low);
    logic [StampW-1:0] offset;
    logic [StampW-1:0] span;
    if (low < 0) return value === expected;
    offset = value.stamp - StampW'(low);
    span = StampW'(arrival) - StampW'(low);
    expected.stamp = value.stamp;
    return value === expected && offset <= span;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      desc_ready = ($urandom_range(1, 100) <= desc_ready_percent);
      beat_ready = ($urandom_range(1, 100) <= beat_ready_percent);

      if (desc_valid && desc_ready) begin
        descriptors_seen++;
        if (overrun_mode) begin
          overrun_descriptors.push_back(desc);
        end else begin
          if (expected_descriptors.size() == 0) begin
            show("got", desc);
            $fatal(1, "TEST FAILED: unexpected descriptor at cycle %0d", now);
          end
          if (!stamp_fits(
                  desc, expected_descriptors[0], expected_arrivals[0], expected_stamp_low[0]
              )) begin
            show("got", desc);
            show("expected", expected_descriptors[0]);
            $fatal(1, "TEST FAILED: descriptor mismatch at cycle %0d", now);
          end
          if (expected_timed[0]) begin
            int unsigned latency;
            latency = now - expected_arrivals[0];
            latency_samples++;
            if (latency > latency_max) latency_max = latency;
            if (latency > LatencyLimit) begin
              show("late", desc);
              $fatal(1, "TEST FAILED: descriptor latency %0d cycles at cycle %0d", latency, now);
            end
          end
          void'(expected_descriptors.pop_front());
          void'(expected_arrivals.pop_front());
          void'(expected_timed.pop_front());
          void'(expected_stamp_low.pop_front());
        end
      end

      if (beat_valid && beat_ready) begin
        beats_seen++;
        if (overrun_mode) begin
          overrun_beats.push_back(beat);
        end else begin
          if (expected_beats.size() == 0) begin
            $fatal(1, "TEST FAILED: unexpected beat at cycle %0d", now);
          end
          if (beat !== expected_beats[0]) begin
            $display("  got      last %0b data %h", beat.last, beat.data);
            $display("  expected last %0b data %h", expected_beats[0].last, expected_beats[0].data);
            $fatal(1, "TEST FAILED: beat mismatch at cycle %0d", now);
          end
          // first beats are timed from the arrival of the message's last byte
          if (expected_beat_kind[0] != 0
              && now - expected_beat_ready[0] < beat_latency_min[expected_beat_kind[0]]) begin
            beat_latency_min[expected_beat_kind[0]] = now - expected_beat_ready[0];
          end
          void'(expected_beats.pop_front());
          void'(expected_beat_kind.pop_front());
          void'(expected_beat_ready.pop_front());
        end
      end

      if (drop_valid) begin
        drops_seen++;
        if (overrun_mode) begin
          overrun_drops.push_back(drop_reason);
        end else begin
          if (expected_drops.size() == 0) begin
            $fatal(1, "TEST FAILED: unexpected drop %s at cycle %0d", drop_reason.name(), now);
          end
          if (drop_reason != expected_drops[0]) begin
            $fatal(1, "TEST FAILED: drop %s, expected %s, at cycle %0d", drop_reason.name(),
                   expected_drops[0].name(), now);
          end
          if (drop_reason == DROP_OVERRUN) overruns_seen++;
          void'(expected_drops.pop_front());
        end
      end
    end else begin
      desc_ready = 1'b0;
      beat_ready = 1'b0;
    end
  end

  // busy from a packet's first beat to its last, and low once everything has drained
  bit in_packet = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (((in_valid && in_beat.first) || in_packet) && !busy) begin
        $fatal(1, "TEST FAILED: busy low inside a packet at cycle %0d", now);
      end
      if (in_valid) in_packet = !in_beat.last;
    end
  end

  // input side, driven at the falling edge so that now is the arrival cycle
  function automatic hfh_payload_beat_t noise();
    logic [255:0] bits;
    bits = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    return bits[$bits(hfh_payload_beat_t)-1:0];
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_beat  = noise();
    end
  endtask

  task automatic send(packet_c packet, int unsigned gap_after = 0);
    outcome_c    result;
    int unsigned beats;
    int unsigned cycle;

    // arrival cycles are fixed before the model runs, because output can start mid-packet
    beats = packet.beats();
    @(negedge clk);
    cycle = now;
    packet.arrival.delete();
    for (int unsigned k = 0; k < beats; k++) begin
      if (k != 0) cycle += packet.beat_gap;
      packet.arrival.push_back(cycle);
      cycle++;
    end

    result = model(packet);
    if (overrun_mode) begin
      overrun_outcome = result;
    end else begin
      foreach (result.descriptors[i]) begin
        expected_descriptors.push_back(result.descriptors[i]);
        expected_arrivals.push_back(result.arrivals[i]);
        expected_timed.push_back(packet.timed && !result.descriptors[i].aborted);
        expected_stamp_low.push_back(result.stamp_low[i]);
      end
      foreach (result.beats[i]) begin
        expected_beats.push_back(result.beats[i]);
        expected_beat_kind.push_back(packet.timed ? result.beat_kind[i] : 0);
        expected_beat_ready.push_back(result.beat_ready[i]);
      end
      // a packet ending in an error beat is counted by ingress, so framing shows no drop
      if (result.dropped && result.reason != DROP_MAC_ERROR)
        expected_drops.push_back(result.reason);
    end

    for (int unsigned k = 0; k < beats; k++) begin
      hfh_payload_beat_t value;
      if (k != 0) begin
        in_valid = 1'b0;
        repeat (packet.beat_gap) @(negedge clk);
      end
      if (now != packet.arrival[k]) $fatal(1, "TEST FAILED: testbench schedule slipped");
      value = noise();
      value.first = k == 0;
      value.last = k == beats - 1;
      value.error = value.last && packet.error;
      value.bytes = 5'((k == beats - 1) ? packet.payload.size() - k * Lanes : Lanes);
      for (
          int unsigned lane = 0; lane < Lanes && k * Lanes + lane < packet.payload.size(); lane++
      ) begin
        value.data[8*lane+:8] = packet.payload[k*Lanes+lane];
      end
      if (k == 0) begin
        value.meta.channel = ChannelW'(packet.channel);
        value.meta.line = packet.line;
        value.meta.port = PortW'(TestPort);
        value.meta.payload_bytes = LengthW'(packet.payload.size());
        value.meta.timestamp = packet.timestamp;
        value.meta.request_context = packet.request_context;
        value.meta.generation = packet.generation;
      end
      in_valid = 1'b1;
      in_beat  = value;
      if (k != beats - 1) @(negedge clk);
    end
    packets_sent++;
    idle(gap_after + 1);
  endtask

  task automatic drain(int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while (expected_descriptors.size() != 0 || expected_beats.size() != 0
           || expected_drops.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "TEST FAILED: %0d descriptors, %0d beats, %0d drops still expected",
               expected_descriptors.size(), expected_beats.size(), expected_drops.size());
      end
    end
    idle(20);
    if (busy) $fatal(1, "TEST FAILED: busy after every packet has drained, cycle %0d", now);
  endtask

  // random traffic
  function automatic int unsigned pick_length(int unsigned profile);
    int unsigned roll;
    roll = $urandom_range(0, 99);
    if (profile == LittleProfile) begin
      return (roll < 10) ? $urandom_range(2, 15) : $urandom_range(16, 255);
    end
    if (roll < 10) return $urandom_range(2, 15);
    if (roll < 80) return $urandom_range(16, 130);
    return $urandom_range(131, 700);
  endfunction

  function automatic packet_c random_packet(longint unsigned sequence_number);
    packet_c     packet;
    int unsigned lengths       [$];
    int unsigned messages;
    int unsigned profile;
    fault_e      fault;
    int          count;
    bit          short_message;

    profile = ($urandom_range(0, 2) == 0) ?
        MoldProfile : ($urandom_range(0, 1) == 0) ? LittleProfile : OpenProfile;
    messages = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, 8);
    short_message = 1'b0;
    for (int unsigned k = 0; k < messages; k++) begin
      lengths.push_back(pick_length(profile));
      if (lengths[k] < Lanes) short_message = 1'b1;
    end
    fault = ($urandom_range(0, 1) == 0) ? FAULT_NONE : fault_e'($urandom_range(1, 5));
    count = -1;
    if (fault == FAULT_COUNT_HIGH) count = messages + $urandom_range(1, 3);
    if (fault == FAULT_COUNT_LOW && messages > 0) count = $urandom_range(0, messages - 1);

    if (profile == MoldProfile) begin
      packet = mold_packet(sequence_number, lengths, count);
    end else if (profile == LittleProfile) begin
      packet = little_packet(sequence_number, lengths, count);
    end else begin
      if (fault == FAULT_LENGTH && messages > 0) lengths[$urandom_range(0, messages-1)] = 1;
      packet = open_packet(sequence_number, lengths);
    end

    if (fault == FAULT_TRUNCATE && packet.payload.size() > 1) begin
      repeat ($urandom_range(1, packet.payload.size() - 1)) void'(packet.payload.pop_back());
    end
    packet.error = fault == FAULT_ERROR;

    // messages below 16 bytes are walked more slowly than one beat per cycle
    packet.timed = 1'b0;
    packet.beat_gap = short_message ? 3 : 0;
    return packet;
  endfunction

  // a packet cut short is checked as a prefix of its clean outcome, then an abort
  task automatic check_cut(packet_c packet, string label, bit stamp_known, int unsigned fewest,
                           int unsigned most);
    int unsigned released;
    int unsigned beats_expected;

    if (overrun_drops.size() != 1 || overrun_drops[0] != DROP_OVERRUN) begin
      $fatal(1, "TEST FAILED: %s gave %0d drops", label, overrun_drops.size());
    end
    if (overrun_descriptors.size() < 2) begin
      $fatal(1, "TEST FAILED: %s gave %0d descriptors", label, overrun_descriptors.size());
    end
    released = overrun_descriptors.size() - 1;
    if (released < fewest || released > most || released >= overrun_outcome.descriptors.size()) begin
      $fatal(1, "TEST FAILED: %s released %0d messages, expected %0d to %0d", label, released,
             fewest, most);
    end
    beats_expected = 0;
    for (int unsigned k = 0; k < released; k++) begin
      if (overrun_descriptors[k] !== overrun_outcome.descriptors[k]) begin
        show("got", overrun_descriptors[k]);
        show("expected", overrun_outcome.descriptors[k]);
        $fatal(1, "TEST FAILED: %s descriptor %0d", label, k);
      end
      beats_expected += (overrun_outcome.descriptors[k].length + BeatBytes - 1) / BeatBytes;
    end
    if (!overrun_descriptors[released].aborted
        || overrun_descriptors[released].kind != KIND_NONE
        || overrun_descriptors[released].index != IndexW'(released)
        || (stamp_known
            && overrun_descriptors[released].stamp != StampW'(packet.arrival[packet.arrival.size()-1]))) begin
      show("got", overrun_descriptors[released]);
      $fatal(1, "TEST FAILED: %s does not end with an abort", label);
    end
    if (overrun_beats.size() != beats_expected) begin
      $fatal(1, "TEST FAILED: %s gave %0d beats, expected %0d", label, overrun_beats.size(),
             beats_expected);
    end
    foreach (overrun_beats[k]) begin
      if (overrun_beats[k] !== overrun_outcome.beats[k]) begin
        $fatal(1, "TEST FAILED: %s beat %0d", label, k);
      end
    end
    $display("%s released %0d of %0d messages", label, released,
             overrun_outcome.descriptors.size());
    overrun_descriptors.delete();
    overrun_beats.delete();
    overrun_drops.delete();
  endtask

  // stimulus
  int unsigned seed;

  initial begin
    packet_c packet;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));

    foreach (profiles[i]) profiles[i] = '0;
    profiles[MoldProfile]   = mold_profile();
    profiles[LittleProfile] = little_profile();
    profiles[OpenProfile]   = open_profile();
    foreach (channel_profiles[i]) channel_profiles[i] = '0;
    channel_profiles[MoldChannel] = ProfileW'(MoldProfile);
    channel_profiles[LittleChannel] = ProfileW'(LittleProfile);
    channel_profiles[OpenChannel] = ProfileW'(OpenProfile);

    in_valid = 1'b0;
    in_beat = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    idle(5);

    // 24-byte messages back to back
    send(mold_packet(1000, '{24, 24, 24, 24, 24}), 30);

    // one message over many beats, then a short one
    send(mold_packet(1005, '{1000, 24}), 30);

    // heartbeat
    send(mold_packet(1007, '{}), 30);

    // count above the messages found, then below
    send(mold_packet(1007, '{24, 40, 24}, 4), 30);
    send(mold_packet(1010, '{24, 24, 24}, 2), 30);

    // MAC error on the last beat after messages were released
    packet = mold_packet(1020, '{24, 24, 24, 24, 24, 24});
    packet.error = 1'b1;
    send(packet, 30);

    // little endian, one-byte length, packet sequencing
    send(little_packet(32'h01020304, '{20, 37, 64, 65, 128, 200}), 30);
    send(little_packet(32'h01020305, '{}), 30);

    // positions wrap at the sequence width
    send(open_packet(32'hfffffffe, '{30, 64, 17}), 30);

    // payload shorter than the header, a length below its field, a message past the end
    packet = mold_packet(1030, '{24});
    repeat (30) void'(packet.payload.pop_back());
    send(packet, 30);
    send(open_packet(77, '{24, 1, 24}), 30);
    packet = open_packet(78, '{24, 40});
    repeat (3) void'(packet.payload.pop_back());
    send(packet, 30);

    // count of 0 with bytes after the header
    send(mold_packet(1040, '{24}, 0), 30);

    // messages below 16 bytes, walked with stalls
    packet = mold_packet(1050, '{6, 10, 3, 8, 12, 2, 9});
    packet.timed = 1'b0;
    send(packet, 60);
    packet = little_packet(9, '{2, 2, 5, 16, 3, 2, 30});
    packet.timed = 1'b0;
    send(packet, 60);
    drain();

    // full rate, packets back to back
    for (int unsigned k = 0; k < 20; k++) begin
      int unsigned lengths[$];
      lengths.delete();
      repeat (20) lengths.push_back(24);
      send(mold_packet(2000 + 20 * k, lengths), 0);
    end
    for (int unsigned k = 0; k < 10; k++) begin
      int unsigned lengths[$];
      lengths.delete();
      repeat ($urandom_range(1, 12)) lengths.push_back($urandom_range(16, 90));
      send(mold_packet(3000 + 20 * k, lengths), 0);
    end
    drain();
    $display("directed and full-rate packets done, latency max %0d over %0d descriptors",
             latency_max, latency_samples);
    $display("first beat latency min %0d for one-beat messages, %0d for longer ones",
             beat_latency_min[1], beat_latency_min[2]);

    // random packets and faults under output backpressure
    desc_ready_percent = 70;
    beat_ready_percent = 70;
    for (int unsigned k = 0; k < 300; k++) begin
      packet = random_packet(64'(k) * 100 + 5000);
      send(packet, 3 * packet.beats() + 12);
    end
    drain();
    desc_ready_percent = 100;
    beat_ready_percent = 100;

    // a flood of 2-byte messages overruns framing
    begin
      int unsigned fields[$];
      repeat (600) fields.push_back(2);
      packet = open_packet(500, fields);
      overrun_mode = 1'b1;
      send(packet, 0);
      idle(3000);
      overrun_mode = 1'b0;
      check_cut(packet, "overrun packet", 1'b1, 1, overrun_outcome.descriptors.size() - 1);
    end

    // a message longer than the beat queue, in a jumbo packet
    begin
      int unsigned beats_before;
      int unsigned descriptors_before;
      int unsigned overruns_before;
      beats_before = beats_seen;
      descriptors_before = descriptors_seen;
      overruns_before = overruns_seen;
      packet = mold_packet(9100, '{9000});
      packet.timed = 1'b0;
      send(packet, 30);
      drain();
      if (overruns_seen != overruns_before + 1 || descriptors_seen != descriptors_before
          || beats_seen != beats_before) begin
        $fatal(1, "TEST FAILED: long message gave %0d overruns, %0d descriptors, %0d beats",
               overruns_seen - overruns_before, descriptors_seen - descriptors_before,
               beats_seen - beats_before);
      end
      $display("9000-byte message dropped as OVERRUN");
    end

    // a long second message behind the unread beats of the first
    begin
      int unsigned waited;
      int unsigned overruns_before;
      overruns_before = overruns_seen;
      beat_ready_percent = 0;
      packet = mold_packet(9200, '{2000, 7000, 24});
      packet.timed = 1'b0;
      packet.beats_held = 1'b1;
      send(packet, 30);
      waited = 0;
      while (expected_descriptors.size() != 0 || expected_drops.size() != 0) begin
        @(negedge clk);
        waited++;
        if (waited > 2000) $fatal(1, "TEST FAILED: stalled packet did not end");
      end
      if (expected_beats.size() != (2000 + BeatBytes - 1) / BeatBytes) begin
        $fatal(1, "TEST FAILED: %0d beats expected from the first message", expected_beats.size());
      end
      beat_ready_percent = 100;
      drain();
      if (overruns_seen != overruns_before + 1) begin
        $fatal(1, "TEST FAILED: stalled packet gave %0d overruns", overruns_seen - overruns_before);
      end
      $display("second message dropped as OVERRUN behind unread beats");
    end

    // 24-byte messages while the descriptor reader is stalled
    begin
      int unsigned lengths[$];
      repeat (80) lengths.push_back(24);
      packet = mold_packet(9300, lengths);
      packet.timed = 1'b0;
      desc_ready_percent = 0;
      overrun_mode = 1'b1;
      send(packet, 30);
      desc_ready_percent = 100;
      idle(300);
      overrun_mode = 1'b0;
      check_cut(packet, "descriptor queue packet", 1'b0, CFG.port_desc_depth - 1,
                CFG.port_desc_depth + QueueSlack);
    end

    // the unit is idle and still works after the overrun
    send(mold_packet(9000, '{24, 24}), 30);
    drain();
    if (desc_valid || beat_valid) $fatal(1, "TEST FAILED: output left after the last packet");

    $display("%0d packets, %0d descriptors, %0d beats, %0d drops, latency max %0d", packets_sent,
             descriptors_seen, beats_seen, drops_seen, latency_max);
    $display("TEST PASSED");
    $finish;
  end

endmodule
