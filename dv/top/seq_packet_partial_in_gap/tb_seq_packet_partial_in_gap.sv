module tb_seq_packet_partial_in_gap;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Profile = 3;
  localparam int Ring = 7;
  localparam int UdpBase = 36700;
  localparam int Tick = 256;
  localparam int Length = 40;
  localparam int RequestTimeout = 20;
  localparam longint Session = 64'h5041_5254_4741_0000;

  localparam int BottomCopy = 50;
  localparam int SplitCopy = 51;
  localparam int TwoCuts = 52;
  localparam int LostPart = 53;
  localparam int FifthGap = 54;

  hfh_tb_recov r ();
  hfh_tb_model_tap tap;

  int count_of[longint];
  int answered = 0;
  int answer_source[longint];

  always @(posedge h.clk) if (tap != null) tap.cycle = h.cycle;

  function automatic longint key(input int channel, input longint packet);
    return longint'(channel) * 64 + packet;
  endfunction

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.23.%0d.%0d", line, channel));
  endfunction

  // a packet of count_of messages, cut by FRAME_SPLIT five bytes into message split when set
  function automatic int build(input int channel, input int line, input int port,
                               input longint packet, input int split = -1);
    hfh_top_session(channel, Session | longint'(channel), 16'h0);
    hfh_top_build_begin(port, channel, line, Profile, packet);
    for (int i = 0; i < count_of[key(channel, packet)]; i++)
    if (hfh_top_build_message(Length + 4 * i) == 0) fail("message does not fit");
    if (split >= 0) hfh_top_build_split(split, 5);
    if (line == LineR) return hfh_top_build_end(32'hef00_0000, 1, 0);
    return hfh_top_build_end(group_of(channel, line), UdpBase + channel, 0);
  endfunction

  function automatic int send(input int channel, input int line, input longint packet,
                              input int split = -1);
    int frame = build(channel, line, line, packet, split);
    h.mac[line].push(frame, 40);
    return frame;
  endfunction

  // every request is answered after 200 cycles, one whole frame per packet, the last flagged LAST
  always @(posedge h.clk)
    if (r.active && answered < r.server.requests.size()) begin
      automatic request_t request = r.server.requests[answered];
      for (longint p = request.first; p <= request.last; p++) begin
        automatic int source = build(request.channel, LineR, 0, p);
        answer_source[key(request.channel, p)] = source;
        r.server.insert(r.server.wrap(answered, source, p == request.last, h.cycle + 200));
      end
      answered++;
    end

  task automatic set_up(input int channel, input int window, input int recovery);
    for (int line = 0; line < 2; line++)
      h.map_group(line, group_of(channel, line), UdpBase + channel, channel, line);
    h.set_channel(channel, Profile, h.ArbAb, window, recovery, 3, 8, 8);
    h.reg_write(h.channel_base(channel) + h.ChannelRequestTimeout, RequestTimeout);
    h.commit_channel(channel);
    h.subscribe(Ring, channel, 2, 0);
    void'(r.feed.open_session(channel, Session | longint'(channel), 16'h0));
  endtask

  function automatic void counts(input int channel, input longint first, input longint last,
                                 input int count);
    for (longint p = first; p <= last; p++) count_of[key(channel, p)] = count;
  endfunction

  // +case=NAME runs one case alone
  function automatic bit wanted(input string name);
    string only;
    return !$value$plusargs("case=%s", only) || only == name;
  endfunction

  function automatic string line_name(input int line);
    return line == LineA ? "A" : line == LineB ? "B" : line == LineR ? "R" : "-";
  endfunction

  // message and GAP records of the channel that touch [first, last], in the order read
  function automatic string outline(input int channel, input longint first, input longint last);
    string text = "";
    foreach (tap.seen[i])
    if (tap.seen[i].channel == channel && tap.seen[i].position <= last &&
        tap.seen[i].last_position >= first) begin
      if (tap.seen[i].kind == KindGap)
        text = {text, $sformatf(" GAP[%0d,%0d]", tap.seen[i].position, tap.seen[i].last_position)};
      else if (tap.seen[i].kind == KindMessage)
        text = {
          text,
          $sformatf(
              " %0d.%0d%s", tap.seen[i].position, tap.seen[i].index, line_name(tap.seen[i].line)
          )
        };
    end
    return text;
  endfunction

  function automatic void expect_outline(input int channel, input longint first, input longint last,
                                         input string expected, input string what);
    string seen = outline(channel, first, last);
    if (seen != expected)
      fail($sformatf(
           "%s: packets %0d to %0d delivered as%s, expected%s", what, first, last, seen, expected));
  endfunction

  // each message record of the packet carries the time of the frame given for its index
  function automatic void expect_frames(input int channel, input longint packet,
                                        input int frames[$], input string what);
    int at = 0;
    foreach (tap.seen[i])
    if (tap.seen[i].channel == channel && tap.seen[i].kind == KindMessage &&
        tap.seen[i].position == packet) begin
      if (at >= frames.size() || !r.feed.sof_time.exists(
              frames[at]
          ) || tap.seen[i].stamp != r.feed.sof_time[frames[at]])
        fail($sformatf(
             "%s: packet %0d index %0d has time %0d, not that of the frame it came in",
             what,
             packet,
             tap.seen[i].index,
             tap.seen[i].stamp
             ));
      at++;
    end
    if (at != frames.size())
      fail($sformatf(
           "%s: packet %0d has %0d message records, expected %0d", what, packet, at, frames.size()
           ));
  endfunction

  task automatic expect_counter(input int channel, input int offset, input string name,
                                input longint value, input string what);
    logic [31:0] seen;
    h.reg_read(h.channel_base(channel) + offset, seen);
    if (seen != 32'(value)) fail($sformatf("%s: %s %0d, expected %0d", what, name, seen, value));
  endtask

  // the request records of the channel name exactly these ranges, in any order
  function automatic void expect_requests(input int channel, input longint ranges[$],
                                          input string what);
    longint left[$] = ranges;
    string text = "";
    foreach (r.server.requests[i])
    if (r.server.requests[i].channel == channel) begin
      int at = -1;
      text = {
        text, $sformatf(" [%0d, %0d]", r.server.requests[i].first, r.server.requests[i].last)
      };
      for (int k = 0; k + 1 < left.size(); k += 2)
      if (at < 0 && left[k] == r.server.requests[i].first &&
          left[k+1] == r.server.requests[i].last &&
          r.server.requests[i].kind == RequestRetransmit)
        at = k;
      if (at < 0) fail($sformatf("%s: request records%s", what, text));
      left.delete(at + 1);
      left.delete(at);
    end
    if (left.size() != 0) fail($sformatf("%s: request records%s", what, text));
  endfunction

  // the last message of the packet, or a GAP record over it, is read within the limit
  task automatic wait_packet(input int channel, input longint packet, input int ticks,
                             input string what);
    longint stop = h.cycle + ticks * Tick;
    bit done = 0;
    while (!done) begin
      foreach (tap.seen[i])
      if (tap.seen[i].channel == channel && tap.seen[i].position <= packet &&
          tap.seen[i].last_position >= packet &&
          (tap.seen[i].kind == KindGap || (tap.seen[i].kind == KindMessage && tap.seen[i].last)))
        done = 1;
      if (!done && h.cycle > stop) begin
        r.show_channel(channel);
        fail($sformatf(
             "%s: packet %0d not delivered within %0d ticks:%s",
             what,
             packet,
             ticks,
             outline(
                 channel, 1, packet
             )
             ));
      end
      if (!done) @(posedge h.clk);
    end
    r.wait_idle();
  endtask

  // the model agrees with the customer's outcome and with every record and counter of the block
  task automatic compare_model(input int channel, input int selector, input longint value,
                               input string name, input string what);
    h.check_records(0);
    if (hfh_top_stat(channel, selector) != value)
      fail($sformatf("%s: the model predicts %s %0d", what, name, hfh_top_stat(channel, selector)));
    h.check_stats(channel);
  endtask

  // A loses 3, 5 and 6 and opens [3, 3] and [5, 6]. B's packet 5 of six messages is cut after
  // three at the bottom of [5, 6], then A's late whole copy completes it, and B's 3 closes the
  // head gap before any window expires.
  task automatic bottom_copy();
    longint none[$];
    int b5;
    int a5;
    string what = "bottom copy";
    counts(BottomCopy, 1, 7, 3);
    count_of[key(BottomCopy, 5)] = 6;
    set_up(BottomCopy, 40, h.RecoverRequest);
    for (longint p = 1; p <= 7; p++) if (p inside {1, 2, 4, 7}) void'(send(BottomCopy, h.LineA, p));
    h.wait_macs();
    for (longint p = 1; p <= 4; p++) if (p != 3) void'(send(BottomCopy, h.LineB, p));
    b5 = send(BottomCopy, h.LineB, 5, 3);
    void'(send(BottomCopy, h.LineB, 6));
    h.wait_macs();
    a5 = send(BottomCopy, h.LineA, 5);
    h.wait_macs();
    void'(send(BottomCopy, h.LineB, 3));
    void'(send(BottomCopy, h.LineB, 7));
    wait_packet(BottomCopy, 7, 40, what);
    $display("%s:%s", what, outline(BottomCopy, 3, 7));

    expect_outline(BottomCopy, 5, 5, " 5.0B 5.1B 5.2B 5.3A 5.4A 5.5A",
                   "bottom copy released messages");
    expect_frames(BottomCopy, 5, '{b5, b5, b5, a5, a5, a5}, what);
    expect_outline(BottomCopy, 3, 7, {
                   " 3.0B 3.1B 3.2B 4.0A 4.1A 4.2A 5.0B 5.1B 5.2B 5.3A 5.4A 5.5A",
                   " 6.0B 6.1B 6.2B 7.0A 7.1A 7.2A"
                   }, what);
    expect_counter(BottomCopy, h.ChannelDupA, "DUP_A", 3, what);
    expect_counter(BottomCopy, h.ChannelGaps, "GAPS", 2, what);
    expect_counter(BottomCopy, h.ChannelLost, "LOST", 0, what);
    expect_requests(BottomCopy, none, what);
    compare_model(BottomCopy, StatDupA, 3, "DUP_A", what);
  endtask

  // A loses 3 to 5 and opens [3, 5], and B's packet 4 of five messages is cut after two, which
  // splits the gap into [3, 3] and [4, 5]. Recovery closes both.
  task automatic split_copy();
    int b4;
    string what = "split copy";
    counts(SplitCopy, 1, 6, 3);
    count_of[key(SplitCopy, 4)] = 5;
    set_up(SplitCopy, 8, h.RecoverRequest);
    for (longint p = 1; p <= 6; p++) if (p < 3 || p > 5) void'(send(SplitCopy, h.LineA, p));
    h.wait_macs();
    for (longint p = 1; p <= 2; p++) void'(send(SplitCopy, h.LineB, p));
    b4 = send(SplitCopy, h.LineB, 4, 2);
    h.wait_macs();
    wait_packet(SplitCopy, 6, 60, what);
    $display("%s:%s", what, outline(SplitCopy, 3, 6));
    r.server.show_requests(SplitCopy);

    expect_outline(SplitCopy, 4, 4, " 4.0B 4.1B 4.2R 4.3R 4.4R", "split copy released messages");
    expect_frames(SplitCopy, 4,
                  '{
                      b4,
                      b4,
                      answer_source[key(SplitCopy, 4)],
                      answer_source[key(SplitCopy, 4)],
                      answer_source[key(SplitCopy, 4)]
                  },
                  what);
    expect_outline(SplitCopy, 3, 6,
                   " 3.0R 3.1R 3.2R 4.0B 4.1B 4.2R 4.3R 4.4R 5.0R 5.1R 5.2R 6.0A 6.1A 6.2A", what);
    expect_requests(SplitCopy, '{3, 3, 4, 5}, what);
    expect_counter(SplitCopy, r.ChannelDupR, "DUP_R", 2, what);
    expect_counter(SplitCopy, h.ChannelGaps, "GAPS", 1, what);
    expect_counter(SplitCopy, h.ChannelLost, "LOST", 0, what);
    compare_model(SplitCopy, StatDupR, 2, "DUP_R", what);
  endtask

  // A loses 3 and 4 and opens [3, 4]. B's packet 4 of six messages is cut after two and A's late
  // copy after four, then B's 3 closes [3, 3] and the answer to [4, 4] completes packet 4.
  task automatic two_cuts();
    int b4;
    int a4;
    string what = "two cuts";
    counts(TwoCuts, 1, 5, 3);
    count_of[key(TwoCuts, 4)] = 6;
    set_up(TwoCuts, 12, h.RecoverRequest);
    for (longint p = 1; p <= 5; p++) if (p < 3 || p > 4) void'(send(TwoCuts, h.LineA, p));
    h.wait_macs();
    for (longint p = 1; p <= 2; p++) void'(send(TwoCuts, h.LineB, p));
    b4 = send(TwoCuts, h.LineB, 4, 2);
    h.wait_macs();
    a4 = send(TwoCuts, h.LineA, 4, 4);
    h.wait_macs();
    void'(send(TwoCuts, h.LineB, 3));
    void'(send(TwoCuts, h.LineB, 5));
    wait_packet(TwoCuts, 5, 60, what);
    $display("%s:%s", what, outline(TwoCuts, 3, 5));
    r.server.show_requests(TwoCuts);

    expect_outline(TwoCuts, 4, 4, " 4.0B 4.1B 4.2A 4.3A 4.4R 4.5R", "two cuts released messages");
    expect_frames(TwoCuts, 4,
                  '{b4, b4, a4, a4, answer_source[key(TwoCuts, 4)], answer_source[key(TwoCuts, 4)]},
                  what);
    expect_requests(TwoCuts, '{4, 4}, what);
    expect_counter(TwoCuts, h.ChannelDupA, "DUP_A", 2, what);
    expect_counter(TwoCuts, r.ChannelDupR, "DUP_R", 4, what);
    expect_counter(TwoCuts, h.ChannelLost, "LOST", 0, what);
    compare_model(TwoCuts, StatDupR, 4, "DUP_R", what);
  endtask

  // In mode NONE, A loses 2 to 5 and opens [2, 5], and B's packet 4 of five messages is cut after
  // two, which splits the gap. Both parts are lost, and the held messages of packet 4 come
  // between their GAP records.
  task automatic lost_part();
    longint none[$];
    int b4;
    string what = "lost part";
    counts(LostPart, 1, 6, 3);
    count_of[key(LostPart, 4)] = 5;
    set_up(LostPart, 8, h.RecoverNone);
    void'(send(LostPart, h.LineA, 1));
    void'(send(LostPart, h.LineA, 6));
    h.wait_macs();
    void'(send(LostPart, h.LineB, 1));
    b4 = send(LostPart, h.LineB, 4, 2);
    h.wait_macs();
    wait_packet(LostPart, 6, 40, what);
    $display("%s:%s", what, outline(LostPart, 2, 6));

    expect_outline(LostPart, 2, 6, " GAP[2,3] 4.0B 4.1B GAP[4,5] 6.0A 6.1A 6.2A",
                   "lost part released messages");
    expect_frames(LostPart, 4, '{b4, b4}, what);
    expect_requests(LostPart, none, what);
    expect_counter(LostPart, h.ChannelLost, "LOST", 2, what);
    expect_counter(LostPart, h.ChannelGaps, "GAPS", 1, what);
    compare_model(LostPart, StatLost, 2, "LOST", what);
  endtask

  // A loses 2, 4, 6 and 8 to 10 and opens four gaps. B's packet 9 of five messages is cut after
  // three inside [8, 10], which would need a fifth gap, so its messages are refused and packet 9
  // is recovered whole.
  task automatic fifth_gap();
    int r9;
    string what = "fifth gap";
    counts(FifthGap, 1, 11, 2);
    count_of[key(FifthGap, 9)] = 5;
    set_up(FifthGap, 8, h.RecoverRequest);
    for (longint p = 1; p <= 11; p += 2) if (p != 9) void'(send(FifthGap, h.LineA, p));
    h.wait_macs();
    void'(send(FifthGap, h.LineB, 1));
    void'(send(FifthGap, h.LineB, 9, 3));
    h.wait_macs();
    wait_packet(FifthGap, 11, 60, what);
    $display("%s:%s", what, outline(FifthGap, 8, 11));
    r.server.show_requests(FifthGap);

    expect_counter(FifthGap, h.ChannelRefused, "REFUSED", 3, "fifth gap refused messages");
    expect_outline(FifthGap, 8, 10, " 8.0R 8.1R 9.0R 9.1R 9.2R 9.3R 9.4R 10.0R 10.1R", what);
    r9 = answer_source[key(FifthGap, 9)];
    expect_frames(FifthGap, 9, '{r9, r9, r9, r9, r9}, what);
    expect_requests(FifthGap, '{2, 2, 4, 4, 6, 6, 8, 10}, what);
    expect_counter(FifthGap, h.ChannelGaps, "GAPS", 4, what);
    expect_counter(FifthGap, h.ChannelLost, "LOST", 0, what);
    compare_model(FifthGap, StatRefused, 3, "REFUSED", what);
  endtask

  initial
    if (h.selected("seq_packet_partial_in_gap")) begin
      automatic int seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 600_000;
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

      if (wanted("bottom")) bottom_copy();
      if (wanted("split")) split_copy();
      if (wanted("two_cuts")) two_cuts();
      if (wanted("lost")) lost_part();
      if (wanted("fifth")) fifth_gap();

      for (int p = 0; p < 2; p++) h.check_port(p);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
