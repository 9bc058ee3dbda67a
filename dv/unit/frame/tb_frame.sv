module tb_frame;
  import hfh_pkg::*;
  import hfh_ref_pkg::*;

  localparam hfh_cfg_t Cfg = HFH_CFG_FULL;
  localparam int Port = 0;
  localparam int WatchdogCycles = 600000;
  localparam int IdleLimit = 5000;
  localparam int SettleCycles = 64;
  localparam int ProfileSets = 12;
  localparam int FirstSet = 5;
  localparam int PacketsPerSet = 40;
  localparam int MaxPayload = 9000;
  localparam int LongestMessage = 2600;
  localparam int BusyPercent = 90;

  typedef enum int {
    ERROR_NONE,
    ERROR_SHORT_HEADER,
    ERROR_RUNS_PAST,
    ERROR_FIELD_PAST,
    ERROR_BELOW_MINIMUM,
    ERROR_COUNT_HIGH,
    ERROR_COUNT_LOW,
    ERROR_COUNT_ZERO,
    ERROR_END_OF_SESSION
  } error_e;

  class packet_record;
    int serial;
    int slot;
    int channel;
    int line;
    logic [TimeW-1:0] timestamp;
    int declared;
    int delivered;
    bit error;
    int beats;
    int beat_cycle[];
    int starts[];
    logic [SessionW-1:0] session;
    bit packet_mode;
    int sequence_bytes;
    int session_bytes;
    bit session_big_endian;
    int count_bytes;
    int length_bytes;
    bit negative_adjust;
    error_e kind;
    int end_cycle;
  endclass

  class expected_descriptor;
    packet_record packet;
    int kind;
    logic [PositionW-1:0] position;
    int index;
    int length;
    bit first;
    bit last;
    bit aborted;
    int finish;
  endclass

  class expected_beat;
    packet_record packet;
    int start;
    int bytes;
    bit last;
  endclass

  typedef struct {
    int reason;
    bit optional;
    packet_record packet;
  } expected_drop_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  hfh_payload_beat_t in_beat;
  hfh_profile_t profile_value[Cfg.num_profiles];
  logic [ProfileW-1:0] channel_profile[Cfg.num_channels];
  logic [StampW-1:0] cycle_value;
  logic desc_valid;
  hfh_message_t desc;
  logic desc_ready;
  logic beat_valid;
  hfh_beat_t beat;
  logic beat_ready;
  logic drop_valid;
  hfh_drop_e drop_reason;

  hfh_frame #(
      .CFG     (Cfg),
      .PORT    (Port),
      .RECOVERY(1'b0)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .in_valid_i       (in_valid),
      .in_i             (in_beat),
      .profile_i        (profile_value),
      .channel_profile_i(channel_profile),
      .cycle_i          (cycle_value),
      .desc_valid_o     (desc_valid),
      .desc_o           (desc),
      .desc_ready_i     (desc_ready),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat),
      .beat_ready_i     (beat_ready),
      .drop_valid_o     (drop_valid),
      .drop_reason_o    (drop_reason)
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

  function automatic void fail(string message);
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
    $fatal(1);
  endfunction

  function automatic string reason_name(int reason);
    hfh_drop_e value = hfh_drop_e'(reason);
    if (reason == RefAccept) return "none";
    if (reason < 0 || reason >= NumDropReasons) return $sformatf("reason %0d", reason);
    return value.name();
  endfunction

  // run statistics
  int seed;
  int ready_percent = 100;
  int packets_sent = 0;
  int descriptors_checked = 0;
  int messages_seen = 0;
  int beats_checked = 0;
  int drops_checked = 0;
  int aborted_seen = 0;
  int heartbeats_seen = 0;
  int longest_message = 0;
  int wraps_seen = 0;
  int session_widths[11];
  int sequence_widths[9];
  int count_widths[3];
  int length_widths[3];
  int error_kinds[9];
  int error_beats_seen = 0;
  int negative_adjust_seen = 0;
  int packet_mode_seen = 0;
  int optional_drops_seen = 0;
  int optional_drops_absent = 0;
  int stamp_offset_min = 1 << 30;
  int stamp_offset_max = -1;
  int resets = 0;

  // expectations in flight
  expected_descriptor desc_queue[$];
  expected_beat beat_queue[$];
  expected_drop_t drop_queue[$];
  packet_record sending;
  int sending_beat;
  bit have_stamp = 0;
  logic [StampW-1:0] last_stamp;
  int last_end_cycle = 0;
  int serial = 0;

  // profile fields as driven, per slot
  int header_bytes[8];
  int session_offset[8];
  int session_bytes[8];
  int session_big[8];
  int sequence_offset[8];
  int sequence_bytes[8];
  int sequence_big[8];
  int count_offset[8];
  int count_bytes[8];
  int count_big[8];
  int length_offset[8];
  int length_bytes[8];
  int length_big[8];
  int length_adjust[8];
  int packet_sequencing[8];
  longint first_sequence[8];

  function automatic void apply_profile(int slot);
    hfh_profile_t profile;
    profile.header_bytes = 8'(header_bytes[slot]);
    profile.session_offset = 8'(session_offset[slot]);
    profile.session_bytes = 4'(session_bytes[slot]);
    profile.session_big_endian = 1'(session_big[slot]);
    profile.sequence_offset = 8'(sequence_offset[slot]);
    profile.sequence_bytes = 4'(sequence_bytes[slot]);
    profile.sequence_big_endian = 1'(sequence_big[slot]);
    profile.count_offset = 8'(count_offset[slot]);
    profile.count_bytes = 2'(count_bytes[slot]);
    profile.count_big_endian = 1'(count_big[slot]);
    profile.length_offset = 8'(length_offset[slot]);
    profile.length_bytes = 2'(length_bytes[slot]);
    profile.length_big_endian = 1'(length_big[slot]);
    profile.length_adjust = 16'(length_adjust[slot]);
    profile.packet_sequencing = 1'(packet_sequencing[slot]);
    profile.first_sequence = 64'(first_sequence[slot]);
    profile_value[slot] = profile;
    hfh_ref_profile_set(slot, header_bytes[slot], session_offset[slot], session_bytes[slot],
                        session_big[slot], sequence_offset[slot], sequence_bytes[slot],
                        sequence_big[slot], count_offset[slot], count_bytes[slot], count_big[slot],
                        length_offset[slot], length_bytes[slot], length_big[slot],
                        length_adjust[slot], packet_sequencing[slot], first_sequence[slot]);
  endfunction

  // header fields in a random order with random gaps, the widths taken from the variant
  function automatic void random_profile(int slot, int variant);
    int widths[3];
    int order[$] = '{0, 1, 2};
    int offsets[3];
    int position = $urandom_range(3);
    int adjust_kind;
    widths[0] = variant % 11;
    widths[1] = variant % 8 + 1;
    widths[2] = variant % 3;
    order.shuffle();
    foreach (order[i]) begin
      int gap = $urandom_range(3) == 0 ? $urandom_range(4, 1) : 0;
      offsets[order[i]] = position;
      position += widths[order[i]] + gap;
    end

    header_bytes[slot] = position + ($urandom_range(1) == 1 ? $urandom_range(6) : 0);
    session_offset[slot] = widths[0] == 0 ? $urandom_range(header_bytes[slot] - 1) : offsets[0];
    session_bytes[slot] = widths[0];
    session_big[slot] = $urandom_range(1);
    sequence_offset[slot] = offsets[1];
    sequence_bytes[slot] = widths[1];
    sequence_big[slot] = $urandom_range(1);
    count_offset[slot] = widths[2] == 0 ? $urandom_range(header_bytes[slot] - 1) : offsets[2];
    count_bytes[slot] = widths[2];
    count_big[slot] = $urandom_range(1);
    length_bytes[slot] = (variant / 11) % 2 + 1;
    length_offset[slot] = $urandom_range(1) == 1 ? 0 : $urandom_range(6);
    length_big[slot] = $urandom_range(1);
    adjust_kind = $urandom_range(3);
    case (adjust_kind)
      0: length_adjust[slot] = 0;
      1: length_adjust[slot] = length_offset[slot] + length_bytes[slot];
      2: length_adjust[slot] = -int'($urandom_range(20, 1));
      default: length_adjust[slot] = $urandom_range(40, 1);
    endcase
    packet_sequencing[slot] = (variant / 5) % 2;
    first_sequence[slot] = {$urandom, $urandom};
    apply_profile(slot);
  endfunction

  // the example profile, laid out like MoldUDP64
  function automatic void mold_profile(int slot);
    header_bytes[slot] = 20;
    session_offset[slot] = 0;
    session_bytes[slot] = 10;
    session_big[slot] = 1;
    sequence_offset[slot] = 10;
    sequence_bytes[slot] = 8;
    sequence_big[slot] = 1;
    count_offset[slot] = 18;
    count_bytes[slot] = 2;
    count_big[slot] = 1;
    length_offset[slot] = 0;
    length_bytes[slot] = 2;
    length_big[slot] = 1;
    length_adjust[slot] = 2;
    packet_sequencing[slot] = 0;
    first_sequence[slot] = 1;
    apply_profile(slot);
  endfunction

  // shortest and longest message the profile can carry
  function automatic int minimum_length(int slot);
    int minimum = length_offset[slot] + length_bytes[slot];
    if (length_adjust[slot] > minimum) minimum = length_adjust[slot];
    return minimum;
  endfunction

  function automatic int maximum_length(int slot);
    int maximum = (length_bytes[slot] == 1 ? 255 : 65535) + length_adjust[slot];
    return maximum > LongestMessage ? LongestMessage : maximum;
  endfunction

  // checks, at the pre-edge
  /* verilator lint_off WIDTHEXPAND */
  // fields of every width go through one 128-bit comparison and are zero extended on purpose
  function automatic void mismatch(packet_record packet, string field, logic [127:0] seen,
                                   logic [127:0] expected);
    string text = $sformatf(
        "packet %0d (channel %0d, profile %0d)", packet.serial, packet.channel, packet.slot
    );
    fail($sformatf("%s: %s %0h, expected %0h", text, field, seen, expected));
  endfunction

  function automatic void check_field(packet_record packet, string field, logic [127:0] seen,
                                      logic [127:0] expected);
    if (seen !== expected) mismatch(packet, field, seen, expected);
  endfunction

  function automatic void check_stamp();
    logic [StampW-1:0] step = desc.stamp - last_stamp;
    if (have_stamp && step >= StampW'(1 << (StampW - 1)))
      fail($sformatf("stamp %0d after stamp %0d", desc.stamp, last_stamp));
    have_stamp = 1;
    last_stamp = desc.stamp;
  endfunction

  // delay from the beat that held the last byte, reported and not checked
  function automatic void note_stamp(expected_descriptor expected);
    int arrival = expected.packet.beat_cycle[expected.finish/StreamBytes];
    int offset = int'(StampW'(desc.stamp - StampW'(arrival)));
    if (offset < stamp_offset_min) stamp_offset_min = offset;
    if (offset > stamp_offset_max) stamp_offset_max = offset;
  endfunction

  function automatic void count_descriptor(expected_descriptor expected);
    packet_record packet = expected.packet;
    descriptors_checked++;
    if (expected.aborted) aborted_seen++;
    if (expected.kind == int'(KIND_HEARTBEAT)) heartbeats_seen++;
    if (expected.kind != int'(KIND_MESSAGE)) return;
    messages_seen++;
    if (expected.length > longest_message) longest_message = expected.length;
    session_widths[packet.session_bytes]++;
    sequence_widths[packet.sequence_bytes]++;
    count_widths[packet.count_bytes]++;
    length_widths[packet.length_bytes]++;
    if (packet.packet_mode) packet_mode_seen++;
    if (packet.negative_adjust) negative_adjust_seen++;
    if (expected.index > 0 && !packet.packet_mode && expected.position == 0) wraps_seen++;
  endfunction

  function automatic void check_descriptor();
    expected_descriptor expected;
    packet_record packet;
    string field;
    if (desc_queue.size() == 0) fail($sformatf("descriptor of kind %0d with none due", desc.kind));
    expected = desc_queue.pop_front();
    packet   = expected.packet;
    check_stamp();

    check_field(packet, "kind", desc.kind, expected.kind);
    check_field(packet, "aborted", desc.aborted, expected.aborted);
    check_field(packet, "channel", desc.channel, packet.channel);
    check_field(packet, "line", desc.line, packet.line);
    check_field(packet, "port", desc.port, Port);
    check_field(packet, "length", desc.length, expected.length);
    if (!expected.aborted) begin
      check_field(packet, "position", desc.position, expected.position);
      if (expected.kind == int'(KIND_MESSAGE))
        check_field(packet, "index", desc.index, expected.index);
      check_field(packet, "timestamp", desc.timestamp, packet.timestamp);
      check_field(packet, "first_in_packet", desc.first_in_packet, expected.first);
      check_field(packet, "last_in_packet", desc.last_in_packet, expected.last);
      check_field(packet, "packet_mode", desc.packet_mode, packet.packet_mode);

      // the id is kept in wire order whatever session_big_endian says
      field = $sformatf("session (%0d bytes, big endian %0b)", packet.session_bytes,
                        packet.session_big_endian);
      check_field(packet, field, desc.session, packet.session);
      note_stamp(expected);
    end
    count_descriptor(expected);
  endfunction

  function automatic void check_beat();
    expected_beat expected;
    packet_record packet;
    if (beat_queue.size() == 0) fail("message beat with none due");
    expected = beat_queue.pop_front();
    packet   = expected.packet;
    for (int k = 0; k < expected.bytes; k++) begin
      int value = hfh_ref_packet_saved_byte(packet.serial, expected.start + k);
      string field = $sformatf("payload byte %0d", expected.start + k);
      check_field(packet, field, beat.data[8*k+:8], value);
    end
    check_field(packet, "beat last", beat.last, expected.last);
    beats_checked++;
  endfunction
  /* verilator lint_on WIDTHEXPAND */

  function automatic void check_drop(int reason);
    expected_drop_t expected;
    string seen = reason_name(reason);
    string wanted;
    if (drop_queue.size() == 0) fail({"drop ", seen, " with none due"});
    expected = drop_queue.pop_front();
    wanted   = reason_name(expected.reason);
    if (reason != expected.reason)
      fail($sformatf("packet %0d: drop %s, expected %s", expected.packet.serial, seen, wanted));
    if (expected.optional) optional_drops_seen++;
    drops_checked++;
  endfunction

  function automatic void check_cycle();
    if (!rst_n) begin
      if (desc_valid !== 1'b0 || beat_valid !== 1'b0 || drop_valid !== 1'b0)
        fail("valid output in reset");
      return;
    end
    if ($isunknown({desc_valid, beat_valid, drop_valid})) fail("unknown valid output");
    if (in_valid && sending != null) begin
      sending.beat_cycle[sending_beat] = int'(cycle_value);
      if (in_beat.last) begin
        sending.end_cycle = cycle;
        last_end_cycle = cycle;
      end
    end
    if (desc_valid && desc_ready) check_descriptor();
    if (beat_valid && beat_ready) check_beat();
    if (drop_valid) check_drop(int'(drop_reason));
  endfunction

  always @(negedge clk) begin
    #4;
    check_cycle();
  end

  // cycle counter and ready
  always @(negedge clk) begin
    cycle_value <= cycle_value + 1'b1;
    desc_ready  <= $urandom_range(99) < ready_percent;
    beat_ready  <= $urandom_range(99) < ready_percent;
  end

  // packet build, with the model's expectations queued before the first beat
  function automatic bit usable(int slot, error_e kind);
    int field_end = length_offset[slot] + length_bytes[slot];
    case (kind)
      ERROR_SHORT_HEADER: return header_bytes[slot] >= 2;
      ERROR_FIELD_PAST: return field_end >= 2;
      ERROR_BELOW_MINIMUM: return length_adjust[slot] < field_end;
      ERROR_COUNT_HIGH, ERROR_COUNT_LOW, ERROR_COUNT_ZERO: return count_bytes[slot] != 0;
      ERROR_END_OF_SESSION: return count_bytes[slot] == 2;
      default: return 1;
    endcase
  endfunction

  function automatic int random_length(int minimum, int maximum);
    int pick = $urandom_range(99);
    int top = maximum < 200 ? maximum : 200;
    int bottom = maximum / 2 > minimum ? maximum / 2 : minimum;
    if (pick < 55 && minimum <= 24 && maximum >= 24) return 24;
    if (pick < 92 || maximum <= 200) return $urandom_range(top, minimum);
    return $urandom_range(maximum, bottom);
  endfunction

  function automatic int count_field(error_e kind, int messages);
    case (kind)
      ERROR_COUNT_HIGH: return messages + $urandom_range(3, 1);
      ERROR_COUNT_LOW: return messages - $urandom_range(messages - 1, 1);
      ERROR_COUNT_ZERO: return 0;
      ERROR_END_OF_SESSION: return 'hFFFF;
      ERROR_FIELD_PAST: return messages + 1;
      default: return messages;
    endcase
  endfunction

  function automatic bit kind_agrees(error_e kind, int drop);
    case (kind)
      ERROR_NONE: return drop == RefAccept;
      ERROR_SHORT_HEADER, ERROR_RUNS_PAST, ERROR_FIELD_PAST, ERROR_BELOW_MINIMUM:
      return drop == int'(DROP_FRAME_SPLIT);
      default: return drop == int'(DROP_FRAME_COUNT);
    endcase
  endfunction

  function automatic packet_record new_packet(int channel, error_e kind);
    packet_record packet = new();
    int slot = int'(channel_profile[channel]);
    packet.serial = serial++;
    packet.slot = slot;
    packet.channel = channel;
    packet.line = $urandom_range(1);
    packet.timestamp = {$urandom, $urandom};
    packet.kind = kind;
    packet.packet_mode = packet_sequencing[slot] != 0;
    packet.sequence_bytes = sequence_bytes[slot];
    packet.session_bytes = session_bytes[slot];
    packet.session_big_endian = session_big[slot] != 0;
    packet.count_bytes = count_bytes[slot];
    packet.length_bytes = length_bytes[slot];
    packet.negative_adjust = length_adjust[slot] < 0;
    packet.end_cycle = -1;
    return packet;
  endfunction

  // descriptors, beats and drop the model gives for the packet
  function automatic void expect_outcome(packet_record packet);
    int descriptors = hfh_ref_frame_packet(
        Port, packet.slot, packet.declared, packet.delivered, int'(packet.error)
    );
    int drop = hfh_ref_frame_drop(Port);
    logic [15:0] session_high = 16'(hfh_ref_frame_session_high(Port));
    logic [63:0] session_low = 64'(hfh_ref_frame_session_low(Port));
    packet.session = {session_high, session_low};
    if (!packet.error && !kind_agrees(packet.kind, drop)) begin
      string model = reason_name(drop);
      fail($sformatf(
           "packet %0d: model gives %s, the case is %s", packet.serial, model, packet.kind.name()));
    end

    for (int d = 0; d < descriptors; d++) begin
      expected_descriptor expected = new();
      expected.packet = packet;
      expected.kind = hfh_ref_frame_kind(Port, d);
      expected.position = 64'(hfh_ref_frame_position(Port, d));
      expected.index = hfh_ref_frame_index(Port, d);
      expected.length = hfh_ref_frame_length(Port, d);
      expected.first = hfh_ref_frame_first(Port, d) != 0;
      expected.last = hfh_ref_frame_last(Port, d) != 0;
      expected.aborted = hfh_ref_frame_aborted(Port, d) != 0;
      expected.finish = hfh_ref_frame_end(Port, d);
      desc_queue.push_back(expected);
      if (expected.kind == int'(KIND_MESSAGE)) expect_beats(expected, hfh_ref_frame_start(Port, d));
    end

    if (drop != RefAccept) begin
      expected_drop_t expected;
      expected.reason   = drop;
      expected.optional = hfh_ref_frame_drop_optional(Port) != 0;
      expected.packet   = packet;
      drop_queue.push_back(expected);
    end
  endfunction

  function automatic void expect_beats(expected_descriptor message, int start);
    message.packet.starts[start/StreamBytes]++;
    for (int offset = 0; offset < message.length; offset += BeatBytes) begin
      expected_beat part = new();
      part.packet = message.packet;
      part.start  = start + offset;
      part.bytes  = message.length - offset > BeatBytes ? BeatBytes : message.length - offset;
      part.last   = offset + BeatBytes >= message.length;
      beat_queue.push_back(part);
    end
  endfunction

  function automatic packet_record build_packet(int channel, error_e kind, int messages,
                                                int fixed_length, bit error_beat, bit truncate);
    packet_record packet = new_packet(channel, kind);
    int slot = packet.slot;
    int minimum = minimum_length(slot);
    int maximum = maximum_length(slot);
    int field_end = length_offset[slot] + length_bytes[slot];
    int lengths[$];
    int payload = header_bytes[slot];
    longint unsigned sequence_value;
    longint unsigned mask;
    if (!usable(slot, kind)) fail($sformatf("error kind %s on profile %0d", kind.name(), slot));

    // sequence, sometimes just below the wrap
    mask = sequence_bytes[slot] == 8 ? 64'hFFFF_FFFF_FFFF_FFFF :
        (64'd1 << (8 * sequence_bytes[slot])) - 1;
    sequence_value = {$urandom, $urandom};
    if ($urandom_range(4) == 0) sequence_value = mask - 64'($urandom_range(3));
    sequence_value &= mask;

    // message lengths within the payload limit
    if (kind == ERROR_END_OF_SESSION) messages = 0;
    if (count_bytes[slot] == 1 && messages > 200) messages = 200;
    for (int i = 0; i < messages; i++) begin
      int length = fixed_length > 0 ? fixed_length : random_length(minimum, maximum);
      if (length < minimum) length = minimum;
      if (length > maximum) length = maximum;
      if (payload + length > MaxPayload && i > 0) break;
      lengths.push_back(length);
      payload += length;
    end
    messages = lengths.size();

    hfh_ref_packet_begin(Port, slot, $urandom);
    hfh_ref_packet_header(Port, sequence_value, count_field(kind, messages));
    foreach (lengths[i]) begin
      int length = lengths[i];
      int body = length;
      int floor = length_adjust[slot] > 0 ? length_adjust[slot] : 0;
      if (kind == ERROR_RUNS_PAST && i == messages - 1) begin
        if (length < 2) length = 2;
        body = $urandom_range(length - 1, 1);
      end
      if (kind == ERROR_BELOW_MINIMUM && i == messages / 2)
        length = $urandom_range(field_end - 1, floor);
      if (hfh_ref_packet_message(Port, length, body) == 0)
        fail($sformatf("length %0d does not fit the length field of profile %0d", length, slot));
    end
    if (kind == ERROR_FIELD_PAST) hfh_ref_packet_raw(Port, $urandom_range(field_end - 1, 1));

    packet.declared = hfh_ref_packet_bytes(Port);
    if (kind == ERROR_SHORT_HEADER) packet.declared = $urandom_range(header_bytes[slot] - 1, 1);
    packet.delivered = packet.declared;
    packet.error = error_beat;
    if (error_beat && truncate && packet.declared > 1)
      packet.delivered = $urandom_range(packet.declared - 1, 1);
    packet.beats = (packet.delivered + StreamBytes - 1) / StreamBytes;
    packet.beat_cycle = new[packet.beats];
    packet.starts = new[packet.beats];
    hfh_ref_packet_save(Port, packet.serial);
    expect_outcome(packet);

    if (error_beat) error_beats_seen++;
    error_kinds[kind]++;
    return packet;
  endfunction

  // input beats
  task automatic idle_cycle();
    @(negedge clk);
    in_valid = 1'b0;
    in_beat = hfh_payload_beat_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    sending = null;
  endtask

  function automatic void present_beat(packet_record packet, int beat_index);
    int bytes = packet.delivered - beat_index * StreamBytes;
    if (bytes > StreamBytes) bytes = StreamBytes;
    sending = packet;
    sending_beat = beat_index;
    in_valid = 1'b1;
    in_beat = hfh_payload_beat_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    in_beat.first = beat_index == 0;
    in_beat.last = beat_index == packet.beats - 1;
    in_beat.error = in_beat.last && packet.error;
    in_beat.bytes = 5'(bytes);
    for (int k = 0; k < bytes; k++) begin
      int offset = beat_index * StreamBytes + k;
      in_beat.data[8*k+:8] = 8'(hfh_ref_packet_saved_byte(packet.serial, offset));
    end
    if (beat_index != 0) return;
    in_beat.meta.channel = ChannelW'(packet.channel);
    in_beat.meta.line = hfh_line_e'(packet.line);
    in_beat.meta.port = PortW'(Port);
    in_beat.meta.payload_bytes = LengthW'(packet.declared);
    in_beat.meta.timestamp = packet.timestamp;
  endfunction

  // a new layout for one slot and a new slot for one channel, in mid-packet
  function automatic void change_profiles();
    int slot = $urandom_range(Cfg.num_profiles - 1);
    int channel = $urandom_range(Cfg.num_channels - 1);
    random_profile(slot, $urandom_range(131));
    channel_profile[channel] = ProfileW'($urandom_range(Cfg.num_profiles - 1));
  endfunction

  // with ready always high nothing may be left from long before the reset
  function automatic void flush_at_reset();
    foreach (desc_queue[i]) begin
      packet_record packet = desc_queue[i].packet;
      if (ready_percent == 100 && packet.end_cycle >= 0 && cycle - packet.end_cycle > SettleCycles)
        fail($sformatf("descriptor of packet %0d lost in reset", packet.serial));
    end
    desc_queue.delete();
    beat_queue.delete();
    drop_queue.delete();
    have_stamp = 0;
  endfunction

  function automatic bit outcomes_due();
    while (drop_queue.size() > 0) begin
      expected_drop_t head = drop_queue[0];
      bit ended = head.packet.end_cycle >= 0;
      if (!head.optional || !ended || cycle - head.packet.end_cycle <= SettleCycles) break;
      void'(drop_queue.pop_front());
      optional_drops_absent++;
    end
    return desc_queue.size() > 0 || beat_queue.size() > 0 || drop_queue.size() > 0;
  endfunction

  // settling is judged at the pre-edge, and a wait that never settles fails there
  string idle_step = "";
  int idle_start;
  bit settled = 0;

  function automatic void check_settled();
    settled = cycle - last_end_cycle > SettleCycles && !outcomes_due();
    if (settled || idle_step == "" || cycle - idle_start <= IdleLimit) return;
    fail($sformatf(
         "%s: %0d descriptors, %0d beats and %0d drops still due",
         idle_step,
         desc_queue.size(),
         beat_queue.size(),
         drop_queue.size()
         ));
  endfunction

  always @(negedge clk) begin
    #4;
    if (rst_n) check_settled();
  end

  task automatic wait_idle(string step);
    idle_step = step;
    idle_start = cycle;
    settled = 0;
    do @(negedge clk); while (!settled);
    idle_step = "";
  endtask

  // packets wait in a queue and one driver builds and sends them in order
  class packet_job;
    bit random_choice;
    int channel;
    error_e kind;
    int messages;
    int fixed_length;
    bit error_beat;
    bit truncate;
    int gap_percent;
    bit throttle;
    bit changes;
    int reset_at;
    bit settle;
  endclass

  packet_job jobs[$];
  bit driver_busy = 0;

  function automatic void push_packet(int channel, error_e kind, int messages, int fixed_length,
                                      int gap_percent);
    packet_job job = new();
    job.channel = channel;
    job.kind = kind;
    job.messages = messages;
    job.fixed_length = fixed_length;
    job.gap_percent = gap_percent;
    job.reset_at = -1;
    jobs.push_back(job);
  endfunction

  function automatic void push_random(int count, int gap_percent, bit changes);
    for (int i = 0; i < count; i++) begin
      packet_job job = new();
      job.random_choice = 1;
      job.gap_percent = gap_percent;
      job.changes = changes;
      job.reset_at = -1;
      jobs.push_back(job);
    end
  endfunction

  function automatic error_e random_kind(int slot);
    error_e kind;
    forever begin
      kind = error_e'($urandom_range(ERROR_END_OF_SESSION, ERROR_SHORT_HEADER));
      if (usable(slot, kind)) return kind;
    end
  endfunction

  // channel and error of a random packet, from the profiles in force when it is built
  function automatic void choose_random(packet_job job);
    int slot;
    int pick = $urandom_range(99);
    job.channel = $urandom_range(Cfg.num_channels - 1);
    slot = int'(channel_profile[job.channel]);
    job.kind = ERROR_NONE;
    job.error_beat = pick < 6;
    job.truncate = $urandom_range(1) == 1;
    job.throttle = minimum_length(slot) < 24 || ready_percent < 100;
    job.messages = $urandom_range(99) < 10 ? 0 : $urandom_range(12, 1);
    if (pick >= 6 && pick < 20) begin
      job.kind = random_kind(slot);
      if (job.kind != ERROR_SHORT_HEADER && job.messages == 0) job.messages = 1;
      if (job.kind == ERROR_COUNT_LOW && job.messages < 2) job.messages = 2;
    end
  endfunction

  task automatic send_packet(packet_job job);
    packet_record packet;
    int change_at = job.changes && $urandom_range(9) == 0 ? 1 : -1;
    if (job.random_choice) choose_random(job);
    packet = build_packet(job.channel, job.kind, job.messages, job.fixed_length, job.error_beat,
                          job.truncate);
    packets_sent++;
    for (int b = 0; b < packet.beats; b++) begin
      if (b > 0 && $urandom_range(99) < job.gap_percent) repeat ($urandom_range(3, 1)) idle_cycle();
      @(negedge clk);
      if (b == job.reset_at) begin
        apply_reset($urandom_range(5, 2));
        break;
      end
      if (b == change_at) change_profiles();
      present_beat(packet, b);

      // one message start per cycle at most
      if (job.throttle) repeat (packet.starts[b]) idle_cycle();
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    in_valid = 1'b0;
    sending = null;
    flush_at_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    resets++;
  endtask

  initial begin
    packet_job job;
    forever begin
      while (jobs.size() == 0) idle_cycle();
      driver_busy = 1;
      job = jobs.pop_front();
      send_packet(job);
      if (job.settle) begin
        idle_cycle();
        wait_idle("packet alone");
      end
      driver_busy = 0;
    end
  end

  task automatic drain(string step);
    while (jobs.size() > 0 || driver_busy) @(negedge clk);
    wait_idle(step);
  endtask

  // phases
  function automatic void profile_set(int set);
    for (int slot = 0; slot < Cfg.num_profiles; slot++) begin
      random_profile(slot, set * Cfg.num_profiles + slot);
    end
    foreach (channel_profile[c]) begin
      channel_profile[c] = ProfileW'($urandom_range(Cfg.num_profiles - 1));
    end
  endfunction

  // the example profile on channel 12
  function automatic void example_profile();
    mold_profile(2);
    channel_profile[12] = 3'd2;
    push_packet(12, ERROR_NONE, 1, 24, 0);
    push_packet(12, ERROR_NONE, 0, 0, 0);
    push_packet(12, ERROR_NONE, 5, 0, 0);
    push_packet(12, ERROR_END_OF_SESSION, 0, 0, 0);
  endfunction

  // framing errors that also end on a flagged beat, one packet at a time
  function automatic void combined_errors();
    for (int i = 0; i < 24; i++) begin
      int channel = $urandom_range(Cfg.num_channels - 1);
      int slot = int'(channel_profile[channel]);
      error_e kind = count_bytes[slot] != 0 && i % 2 == 1 ? ERROR_COUNT_LOW : ERROR_RUNS_PAST;
      push_packet(channel, kind, 4, 0, 0);
      jobs[jobs.size()-1].error_beat = 1;
      jobs[jobs.size()-1].truncate = i % 3 == 0;
      jobs[jobs.size()-1].throttle = 1;
      jobs[jobs.size()-1].settle = 1;
    end
  endfunction

  // a reset in mid-packet, then traffic again
  function automatic void reset_then_traffic(int reset_at);
    push_packet(12, ERROR_NONE, 40, 24, 0);
    jobs[jobs.size()-1].reset_at = reset_at;
    push_random(20, 0, 0);
  endfunction

  task automatic final_checks();
    for (int width = 0; width <= 10; width++) begin
      if (session_widths[width] == 0) fail($sformatf("no message with a %0d-byte session", width));
    end
    for (int width = 1; width <= 8; width++) begin
      if (sequence_widths[width] == 0)
        fail($sformatf("no message with a %0d-byte sequence", width));
    end
    for (int width = 0; width <= 2; width++) begin
      if (count_widths[width] == 0) fail($sformatf("no message with a %0d-byte count", width));
    end
    for (int width = 1; width <= 2; width++) begin
      if (length_widths[width] == 0) fail($sformatf("no message with a %0d-byte length", width));
    end
    for (int kind = int'(ERROR_SHORT_HEADER); kind <= int'(ERROR_END_OF_SESSION); kind++) begin
      if (error_kinds[kind] == 0) fail($sformatf("no packet with error kind %0d", kind));
    end
    if (heartbeats_seen == 0 || aborted_seen == 0 || wraps_seen == 0 || packet_mode_seen == 0 ||
        negative_adjust_seen == 0 || error_beats_seen == 0 || longest_message < 2000)
      fail("a directed case was not reached");

    $display("packets %0d, descriptors %0d (message %0d, heartbeat %0d, aborted %0d)",
             packets_sent, descriptors_checked, messages_seen, heartbeats_seen, aborted_seen);
    $display("beats %0d, drops %0d, longest message %0d bytes, sequence wraps %0d", beats_checked,
             drops_checked, longest_message, wraps_seen);
    $display("framing drops with an error beat: %0d shown, %0d not shown", optional_drops_seen,
             optional_drops_absent);
    $display("stamp minus the cycle of the last byte: %0d to %0d cycles", stamp_offset_min,
             stamp_offset_max);
    $display("resets: %0d", resets);
  endtask

  // steps of the run, each drained before the next
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    cycle_value = StampW'($urandom);
    desc_ready  = 1'b1;
    beat_ready  = 1'b1;
    for (int slot = 0; slot < Cfg.num_profiles; slot++) random_profile(slot, slot);
    foreach (channel_profile[c]) channel_profile[c] = ProfileW'(c % Cfg.num_profiles);
    in_valid = 1'b0;
    in_beat  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int step = 0; step < FirstSet + 2 * ProfileSets + 4; step++) begin
      automatic int set = step - FirstSet;
      ready_percent = 100;
      if (step == 0) example_profile();

      // 24-byte messages back to back, then long messages, without and with backpressure
      if (step >= 1 && step < FirstSet) begin
        ready_percent = step >= 3 ? BusyPercent : 100;
        for (int i = 0; i < (step % 2 == 1 ? 12 : 4); i++) begin
          automatic int length = 2000 + $urandom_range(LongestMessage - 2000);
          if (step % 2 == 1) push_packet(12, ERROR_NONE, 60, 24, 0);
          else push_packet(12, ERROR_NONE, 3, length, step == 4 ? 20 : 0);
        end
      end

      // every width, with ready always high, then with backpressure and profile changes
      if (set >= 0 && set < 2 * ProfileSets) begin
        profile_set(set % ProfileSets);
        ready_percent = set < ProfileSets ? 100 : BusyPercent;
        push_random(PacketsPerSet, set < ProfileSets ? 0 : 25, set >= ProfileSets);
      end

      if (set == 2 * ProfileSets) combined_errors();
      if (set > 2 * ProfileSets) reset_then_traffic(10 + 7 * (set - 2 * ProfileSets - 1));
      drain($sformatf("step %0d", step));
    end

    final_checks();
    $display("TEST PASSED");
    $finish;
  end

endmodule
