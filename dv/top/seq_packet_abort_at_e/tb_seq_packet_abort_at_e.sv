module tb_seq_packet_abort_at_e;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Profile = 3;
  localparam int Ring = 5;
  localparam int UdpBase = 36500;
  localparam int Tick = 256;
  localparam int Window = 1;
  localparam int RequestTimeout = 10;
  localparam int Length = 40;
  localparam longint Session = 64'h4142_4f52_5445_0000;
  localparam longint CutPacket = 4;

  hfh_tb_recov r ();
  hfh_tb_model_tap tap;

  int count_of[longint];
  int answered = 0;

  always @(posedge h.clk) if (tap != null) tap.cycle = h.cycle;

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.21.%0d.%0d", line, channel));
  endfunction

  // one packet, a heartbeat when count is 0, cut by FRAME_SPLIT after split messages when set
  function automatic int build(input int channel, input int line, input int port,
                               input longint packet, input int count, input int split = -1);
    hfh_top_session(channel, Session | longint'(channel), 16'h0);
    hfh_top_build_begin(port, channel, line, Profile, packet);
    for (int i = 0; i < count; i++)
    if (hfh_top_build_message(Length + 4 * i) == 0) fail("message does not fit");
    if (split >= 0) hfh_top_build_split(split, 5);
    if (line == LineR) return hfh_top_build_end(32'hef00_0000, 1, 0);
    return hfh_top_build_end(group_of(channel, line), UdpBase + channel, 0);
  endfunction

  function automatic void send(input int channel, input int line, input longint packet,
                               input int count, input int split = -1);
    h.mac[line].push(build(channel, line, line, packet, count, split), 40);
  endfunction

  // one frame per packet of the range, each packet whole, the last flagged LAST
  always @(posedge h.clk)
    if (r.active && answered < r.server.requests.size()) begin
      automatic request_t request = r.server.requests[answered];
      for (longint p = request.first; p <= request.last; p++)
      r.server.insert(r.server.wrap(
                      answered,
                      build(
                          request.channel, LineR, 0, p, count_of[p]
                      ),
                      p == request.last,
                      h.cycle + 200
                      ));
      answered++;
    end

  task automatic set_up(input int channel, input int recovery);
    for (int line = 0; line < 2; line++)
      h.map_group(line, group_of(channel, line), UdpBase + channel, channel, line);
    h.set_channel(channel, Profile, h.ArbAb, Window, recovery, 3, 16, 128);
    h.reg_write(h.channel_base(channel) + h.ChannelRequestTimeout, RequestTimeout);
    h.commit_channel(channel);
    h.subscribe(Ring, channel, 2, 0);
    void'(r.feed.open_session(channel, Session | longint'(channel), 16'h0));
  endtask

  // packets 1 to 3 on both lines, packet 4 lost on A and cut on B, then heartbeats naming 5
  task automatic feed(input int channel);
    for (longint p = 1; p <= 3; p++) count_of[p] = 2;
    count_of[CutPacket] = 6;
    for (longint p = 1; p <= 3; p++) begin
      send(channel, h.LineA, p, count_of[p]);
      send(channel, h.LineB, p, count_of[p]);
    end
    h.wait_macs();
    send(channel, h.LineB, CutPacket, count_of[CutPacket], 3);
    h.wait_macs();
    send(channel, h.LineA, CutPacket + 1, 0);
    send(channel, h.LineB, CutPacket + 1, 0);
    h.wait_macs();
  endtask

  // The rest of the cut packet must be recovered or named lost within the quiet time. The wait is
  // counted in cycles, so a hang fails here instead of at the harness watchdog.
  task automatic wait_rest(input int channel, input string what);
    longint stop = h.cycle + 40 * Tick;
    bit done = 0;
    while (!done) begin
      foreach (tap.seen[i])
      if (tap.seen[i].channel == channel && tap.seen[i].position == CutPacket &&
          (tap.seen[i].kind == KindGap ||
           (tap.seen[i].kind == KindMessage && tap.seen[i].index == count_of[CutPacket] - 1)))
        done = 1;
      if (!done && h.cycle > stop) begin
        logic [31:0] state;
        h.reg_read(h.channel_base(channel) + h.ChannelState, state);
        fail($sformatf(
             "%s: 40 ticks after the heartbeats the rest of packet %0d is neither delivered nor named lost (%0d request records, STATE %h)",
             what,
             CutPacket,
             r.server.requests.size(),
             state
             ));
      end
      if (!done) @(posedge h.clk);
    end
    r.wait_idle();
  endtask

  function automatic string line_name(input int line);
    return line == LineA ? "A" : line == LineB ? "B" : line == LineR ? "R" : "-";
  endfunction

  // message records of the channel as line and index per packet
  function automatic string outline(input int channel);
    string text = "";
    foreach (tap.seen[i])
    if (tap.seen[i].channel == channel)
      text = {
        text,
        tap.seen[i].kind == KindGap ? $sformatf(
            " GAP[%0d,%0d]", tap.seen[i].position, tap.seen[i].last_position
        ) : tap.seen[i].kind == KindMessage ? $sformatf(
            " %0d.%0d%s", tap.seen[i].position, tap.seen[i].index, line_name(tap.seen[i].line)
        ) : $sformatf(
            " kind%0d@%0d", tap.seen[i].kind, tap.seen[i].position
        )
      };
    return text;
  endfunction

  function automatic void expect_packet(input int channel, input int lines[$], input string what);
    int at = 0;
    foreach (tap.seen[i])
    if (tap.seen[i].channel == channel && tap.seen[i].kind == KindMessage &&
        tap.seen[i].position == CutPacket) begin
      if (at >= lines.size() || tap.seen[i].index != at || tap.seen[i].line != lines[at])
        fail($sformatf("%s: packet %0d delivered as%s", what, CutPacket, outline(channel)));
      at++;
    end
    if (at != lines.size())
      fail($sformatf("%s: packet %0d delivered as%s", what, CutPacket, outline(channel)));
  endfunction

  task automatic expect_counter(input int channel, input int offset, input string name,
                                input longint value, input string what);
    logic [31:0] seen;
    h.reg_read(h.channel_base(channel) + offset, seen);
    if (seen != 32'(value)) fail($sformatf("%s: %s %0d, expected %0d", what, name, seen, value));
  endtask

  initial
    if (h.selected("seq_packet_abort_at_e")) begin
      automatic int seed;
      automatic int first_request;
      automatic int gap_records;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 200_000;
      r.bring_up(1);
      tap = new(r.server);
      h.host.tap = tap;
      r.server.model = 1;
      hfh_top_shadow(0);

      h.reg_write(h.GlobalTickPeriod, Tick);
      hfh_top_tick_period(Tick);
      h.reg_expect(h.GlobalTickPeriod, Tick, "TICK_PERIOD");
      h.set_profile(Profile, 20, 0, 10, 10, 8, 1, 18, 2, 1, 0, 2, 1, 2, 1, 1);
      h.set_ring(Ring, 16);
      r.request_ring();
      h.enable_ports(4'b0011);

      // recovery REQUEST: the rest of packet 4 is requested and completed by index from R
      set_up(30, h.RecoverRequest);
      first_request = r.server.requests.size();
      feed(30);
      wait_rest(30, "answered");
      $display("answered:%s", outline(30));
      if (r.server.requests.size() != first_request + 1)
        fail($sformatf(
             "answered: %0d request records, expected 1", r.server.requests.size() - first_request
             ));
      r.expect_request(first_request, 30, CutPacket, CutPacket, RequestRetransmit, "answered");
      expect_packet(30, '{LineB, LineB, LineB, LineR, LineR, LineR}, "answered");
      expect_counter(30, r.ChannelDupR, "DUP_R", 3, "answered");
      expect_counter(30, h.ChannelLost, "LOST", 0, "answered");
      expect_counter(30, h.ChannelGaps, "GAPS", 0, "answered");
      h.check_records(0);
      if (hfh_top_stat(30, StatDupR) != 3 || hfh_top_stat(30, StatRecovered) != 3)
        fail("answered: the model does not complete packet 4 from line R");
      h.check_stats(30);

      // recovery NONE: the rest of packet 4 is named lost after the window
      set_up(31, h.RecoverNone);
      first_request = r.server.requests.size();
      feed(31);
      wait_rest(31, "unanswered");
      $display("unanswered:%s", outline(31));
      gap_records = 0;
      foreach (tap.seen[i])
      if (tap.seen[i].channel == 31 && tap.seen[i].kind == KindGap) begin
        if (tap.seen[i].position != CutPacket || tap.seen[i].last_position != CutPacket)
          fail($sformatf(
               "unanswered: GAP record [%0d, %0d]", tap.seen[i].position, tap.seen[i].last_position
               ));
        gap_records++;
      end
      if (gap_records != 1) fail($sformatf("unanswered: %0d GAP records", gap_records));
      expect_packet(31, '{LineB, LineB, LineB}, "unanswered");
      expect_counter(31, h.ChannelLost, "LOST", 1, "unanswered");
      expect_counter(31, h.ChannelGaps, "GAPS", 0, "unanswered");
      if (r.server.requests.size() != first_request) fail("unanswered: a request was made");
      h.check_records(0);
      if (hfh_top_stat(31, StatLost) != 1) fail("unanswered: the model loses no gap");
      h.check_stats(31);

      for (int p = 0; p < 2; p++) h.check_port(p);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
