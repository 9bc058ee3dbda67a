module hfh_tb_two_lines #(
    parameter int Profile = 2,
    parameter int Ring = 0,
    parameter int UdpBase = 0,
    parameter int GroupOctet = 0,
    parameter longint Session = 0,
    parameter bit SessionByChannel = 1,
    parameter int Window = 2,
    parameter int LineSpacing = 300,
    parameter bit Answer = 0
);
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Tick = 256;
  localparam int CutLead = 4;
  localparam int CutBytes = 3;

  hfh_tb_recov r ();
  hfh_tb_model_tap tap;

  int length_of[longint];
  int answered = 0;

  always @(posedge h.clk) if (tap != null) tap.cycle = h.cycle;

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.%0d.%0d.%0d", GroupOctet, line, channel));
  endfunction

  function automatic longint session_of(input int channel);
    return SessionByChannel ? Session | longint'(channel) : Session;
  endfunction

  function automatic string line_name(input int line);
    return line == LineA ? "A" : line == LineB ? "B" : line == LineR ? "R" : "-";
  endfunction

  // one packet of count messages from first, optionally ending short bytes into its last message
  function automatic int build(input int channel, input int line, input int port,
                               input longint first, input int count, input int unsigned address,
                               input int udp_port, input int short_bytes = 0);
    hfh_top_session(channel, session_of(channel), 16'h0);
    hfh_top_build_begin(port, channel, line, Profile, first);
    for (int i = 0; i < count; i++)
    if (hfh_top_build_message(length_of[first+i]) == 0) fail("message does not fit");
    if (short_bytes > 0) hfh_top_build_split(count - 1, length_of[first+count-1] - short_bytes);
    return hfh_top_build_end(address, udp_port, 0);
  endfunction

  // whole messages from the first requested position, in frames within the credit
  function automatic void answer(input int index);
    request_t request = r.server.requests[index];
    hfh_tb_response frames[$];
    longint position = request.first;
    int used = 0;
    while (position <= request.last) begin
      int count = 0;
      int bytes = FeedHeaderBytes;
      int source;
      while (count < 12 && position + count <= request.last && length_of.exists(
          position + count
      ) && used + ResponseHeaderBytes + bytes + length_of[position+count] <= request.credit) begin
        bytes += length_of[position+count];
        count++;
      end
      if (count == 0) break;
      source = build(request.channel, LineR, 0, position, count, 32'hef00_0000, 1);
      frames.push_back(r.server.wrap(index, source, 0, h.cycle + 200));
      used += ResponseHeaderBytes + bytes;
      position += count;
    end
    if (frames.size() == 0) return;
    frames[$].bytes[3] = frames[$].bytes[3] | 8'(FlagLast);
    foreach (frames[i]) r.server.insert(frames[i]);
  endfunction

  always @(posedge h.clk)
    if (Answer && r.active && answered < r.server.requests.size()) begin
      answer(answered);
      answered++;
    end

  // seed, watchdog, bring-up with the model tap, and the tick period
  task automatic start(input longint watchdog);
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    h.watchdog_limit = watchdog;
    r.bring_up(1);
    tap = new(r.server);
    h.host.tap = tap;
    r.server.model = 1;
    hfh_top_shadow(0);

    h.reg_write(h.GlobalTickPeriod, Tick);
    hfh_top_tick_period(Tick);
    h.reg_expect(h.GlobalTickPeriod, Tick, "TICK_PERIOD");
  endtask

  task automatic set_up(input int channel, input int recovery, input int retries,
                        input int reserve_kib, input int cap_kib);
    for (int line = 0; line < 2; line++)
      h.map_group(line, group_of(channel, line), UdpBase + channel, channel, line);
    h.set_channel(channel, Profile, h.ArbAb, Window, recovery, retries, reserve_kib, cap_kib);
    h.subscribe(Ring, channel, 2, 0);
  endtask

  // count messages from first on a line, optionally ending short bytes into the last one with a
  // MAC error
  task automatic send(input int channel, input int line, input longint first, input int count,
                      input int short_bytes = 0);
    int frame = build(
        channel, line, line, first, count, group_of(channel, line), UdpBase + channel, short_bytes
    );
    h.mac[line].push(frame, 0, short_bytes > 0);
  endtask

  // line A's copy first, line B's after a lead
  task automatic send_both(input int channel, input longint first, input int count, input int lead,
                           input int short_bytes = 0);
    send(channel, h.LineA, first, count, short_bytes);
    h.wait_cycles(lead);
    send(channel, h.LineB, first, count);
    h.wait_macs();
    h.wait_cycles(LineSpacing);
  endtask

  function automatic void random_lengths(output int lengths[$], input int count);
    lengths.delete();
    for (int i = 0; i < count; i++) lengths.push_back($urandom_range(26, 147));
  endfunction

  // one copy of packet number packet, cut by FRAME_SPLIT three bytes into message cut when it is
  // not negative
  task automatic send_packet(input int channel, input int line, input longint packet,
                             input int lengths[$], input int cut = -1);
    int frame;
    hfh_top_session(channel, session_of(channel), 16'h0);
    hfh_top_build_begin(line, channel, line, Profile, packet);
    foreach (lengths[i]) if (hfh_top_build_message(lengths[i]) == 0) fail("message does not fit");
    if (cut >= 0) hfh_top_build_split(cut, CutBytes);
    frame = hfh_top_build_end(group_of(channel, line), UdpBase + channel, 0);
    h.mac[line].push(frame);
  endtask

  // A SESSION record at packet 1, then every packet whole and once, in order, and nothing else.
  // A packet listed in from_b comes from line B whole.
  function automatic void expect_packets(input int channel, input int counts[$],
                                         input bit from_b[$], input string what);
    int packet = 0;
    int index = 0;
    int sessions = 0;
    foreach (tap.seen[i])
    if (tap.seen[i].channel == channel) begin
      if (tap.seen[i].kind == KindSession) begin
        if (sessions > 0 || packet > 0 || tap.seen[i].position != 1)
          fail($sformatf("%s: SESSION record at packet %0d", what, tap.seen[i].position));
        sessions++;
      end else if (tap.seen[i].kind == KindMessage) begin
        if (index == 0) packet++;
        if (packet > counts.size() || tap.seen[i].position != packet ||
            tap.seen[i].index != index || tap.seen[i].last != (index == counts[packet-1] - 1) ||
            (from_b[packet-1] && tap.seen[i].line != LineB))
          fail($sformatf(
               "%s: message record %0d.%0d from line %s, expected %0d.%0d%s",
               what,
               tap.seen[i].position,
               tap.seen[i].index,
               line_name(
                   tap.seen[i].line
               ),
               packet,
               index,
               packet <= counts.size() && from_b[packet-1] ? " from line B" : ""
               ));
        index = tap.seen[i].last ? 0 : index + 1;
      end else begin
        fail($sformatf(
             "%s: record of kind %0d at %0d to %0d",
             what,
             tap.seen[i].kind,
             tap.seen[i].position,
             tap.seen[i].last_position
             ));
      end
    end
    $display("%s: %0d SESSION records, %0d packets delivered whole", what, sessions,
             index == 0 ? packet : packet - 1);
    if (sessions != 1 || packet != counts.size() || index != 0)
      fail($sformatf(
           "%s: %0d SESSION records and %0d of %0d packets delivered",
           what,
           sessions,
           packet,
           counts.size()
           ));
  endfunction

  // Packet 1 of seven messages: line A's copy is cut three bytes into its fifth message and line
  // B's whole copy starts four cycles later. Packets 2 and 3 follow whole on both lines. Every
  // packet must reach the ring whole and once, packet 1 from line B.
  task automatic first_packet_cut(input int channel, input string what);
    int lengths[$];
    int counts [$] = '{7, 3, 4};
    bit from_b [$] = '{1, 0, 0};
    h.wait_cycles(100);
    random_lengths(lengths, counts[0]);
    send_packet(channel, h.LineA, 1, lengths, 4);
    h.wait_cycles(CutLead);
    send_packet(channel, h.LineB, 1, lengths);
    h.wait_macs();
    h.wait_cycles(LineSpacing);
    for (int k = 1; k < counts.size(); k++) begin
      random_lengths(lengths, counts[k]);
      send_packet(channel, h.LineA, k + 1, lengths);
      h.wait_cycles(LineSpacing);
      send_packet(channel, h.LineB, k + 1, lengths);
      h.wait_macs();
      h.wait_cycles(LineSpacing);
    end
    r.wait_idle();
    expect_packets(channel, counts, from_b, what);
  endtask

  // Every position once up to last. Positions gap_first to gap_last come as one GAP record when
  // want_gap is set and from line R when it is not, b_first to b_last from line B, and the rest
  // from line A.
  function automatic void expect_positions(
      input int channel, input longint last, input longint gap_first, input longint gap_last,
      input bit want_gap, input longint b_first, input longint b_last, input string what);
    int gaps = 0;
    int sessions = 0;
    longint next = 1;
    foreach (tap.seen[i])
    if (tap.seen[i].channel == channel) begin
      case (tap.seen[i].kind)
        KindSession: sessions++;
        KindGap: begin
          $display("%s: GAP record [%0d, %0d]", what, tap.seen[i].position,
                   tap.seen[i].last_position);
          if (!want_gap || gaps > 0 || tap.seen[i].position != gap_first ||
                tap.seen[i].last_position != gap_last || next != gap_first)
            fail($sformatf(
                 "%s: GAP record [%0d, %0d] after position %0d",
                 what,
                 tap.seen[i].position,
                 tap.seen[i].last_position,
                 next - 1
                 ));
          gaps++;
          next = gap_last + 1;
        end
        KindMessage: begin
          automatic
          int
          want_line = next >= b_first && next <= b_last ? LineB :
                next >= gap_first && next <= gap_last ? LineR : LineA;
          if (tap.seen[i].position != next || tap.seen[i].line != want_line)
            fail($sformatf(
                 "%s: message record at %0d from line %s, expected %0d from line %s",
                 what,
                 tap.seen[i].position,
                 line_name(
                     tap.seen[i].line
                 ),
                 next,
                 line_name(
                     want_line
                 )
                 ));
          next++;
        end
        default: fail($sformatf("%s: record of kind %0d", what, tap.seen[i].kind));
      endcase
    end
    $display("%s: up to position %0d, %0d GAP records", what, next - 1, gaps);
    if (sessions != 1 || next != last + 1 || gaps != int'(want_gap))
      fail($sformatf(
           "%s: %0d SESSION records, %0d GAP records, positions up to %0d",
           what,
           sessions,
           gaps,
           next - 1
           ));
  endfunction

  task automatic expect_counter(input int channel, input int offset, input string name,
                                input longint value, input string what);
    h.reg_expect(h.channel_base(channel) + offset, 32'(value), {what, ": ", name});
  endtask

  // the duplicate, refusal, gap and loss counters, a negative value left unchecked
  task automatic expect_counters(input int channel, input longint dup_a, input longint dup_b,
                                 input longint refused, input longint gaps, input longint lost,
                                 input string what);
    if (dup_a >= 0) expect_counter(channel, h.ChannelDupA, "DUP_A", dup_a, what);
    if (dup_b >= 0) expect_counter(channel, h.ChannelDupB, "DUP_B", dup_b, what);
    if (refused >= 0) expect_counter(channel, h.ChannelRefused, "REFUSED", refused, what);
    if (gaps >= 0) expect_counter(channel, h.ChannelGaps, "GAPS", gaps, what);
    if (lost >= 0) expect_counter(channel, h.ChannelLost, "LOST", lost, what);
  endtask

  // call after h.check_records, which runs the model up to the current cycle
  function automatic void expect_model(input int channel, input int stat, input string name,
                                       input longint value, input string what);
    longint predicted = hfh_top_stat(channel, stat);
    if (predicted != value)
      fail($sformatf("%s: the model predicts %s %0d, expected %0d", what, name, predicted, value));
  endfunction

  task automatic expect_no_drops(input string what);
    h.reg_expect(h.ring_base(Ring) + h.RingDrops, 0, $sformatf("%s: ring %0d DROPS", what, Ring));
  endtask

  // each cut copy is a MAC error of port 0
  task automatic expect_mac_errors(input int count);
    h.reg_expect(h.port_base(0) + h.PortDropMacError, 32'(count), "port 0 MAC_ERROR");
  endtask

  task automatic finish();
    for (int p = 0; p < 2; p++) h.check_port(p);
    h.check_ring(Ring);
    h.finish();
  endtask

endmodule
