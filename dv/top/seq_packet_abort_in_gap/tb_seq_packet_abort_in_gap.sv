module tb_seq_packet_abort_in_gap;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Profile = 3;
  localparam int Ring = 6;
  localparam int UdpBase = 36600;
  localparam int Tick = 256;
  localparam int Length = 40;
  localparam longint Session = 64'h4741_5041_4254_0000;

  // line copy on channel 40, recovery copy on 41 and with RETRIES 0 on 42
  localparam int LineCopy = 40;
  localparam int RecoveryCopy = 41;
  localparam int NoRetry = 42;
  localparam longint LinePacket = 6;
  localparam longint CutPacket = 8;
  localparam int CutBytes = 30;

  hfh_tb_recov r ();
  hfh_tb_model_tap tap;

  int count_of[longint];
  int answered = 0;
  int cut_frames = 0;
  int frame_of_b = -1;
  int cut_source = -1;
  int retry_source = -1;
  int answer_source[longint];

  always @(posedge h.clk) if (tap != null) tap.cycle = h.cycle;

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.22.%0d.%0d", line, channel));
  endfunction

  // message 6 of a packet is 64 bytes, so a frame 30 bytes short cuts it in an earlier beat
  function automatic int length_at(input int index);
    return index == 6 ? 64 : Length + 4 * index;
  endfunction

  function automatic int build(input int channel, input int line, input int port,
                               input longint packet, input int count, input int split = -1);
    hfh_top_session(channel, Session | longint'(channel), 16'h0);
    hfh_top_build_begin(port, channel, line, Profile, packet);
    for (int i = 0; i < count; i++)
    if (hfh_top_build_message(length_at(i)) == 0) fail("message does not fit");
    if (split >= 0) hfh_top_build_split(split, 5);
    if (line == LineR) return hfh_top_build_end(32'hef00_0000, 1, 0);
    return hfh_top_build_end(group_of(channel, line), UdpBase + channel, 0);
  endfunction

  function automatic int send(input int channel, input int line, input longint packet,
                              input int split = -1);
    int frame = build(channel, line, line, packet, count_of[packet], split);
    h.mac[line].push(frame, 40);
    return frame;
  endfunction

  // One frame per packet of the range, each packet whole and the last flagged LAST. In the
  // recovery copy the first answer for packet 8 is cut and the answer for packet 5 waits.
  always @(posedge h.clk)
    if (r.active && answered < r.server.requests.size()) begin
      automatic request_t request = r.server.requests[answered];
      automatic longint   due = h.cycle + 200;
      if (request.channel != LineCopy && request.first == 5) due = h.cycle + 2000;
      for (longint p = request.first; p <= request.last; p++) begin
        automatic int source = build(request.channel, LineR, 0, p, count_of[p]);
        automatic hfh_tb_response frame = r.server.wrap(answered, source, p == request.last, due);
        if (request.channel != LineCopy && p == CutPacket && cut_frames == request.channel - 41)
        begin
          repeat (CutBytes) void'(frame.bytes.pop_back());
          frame.error = 1;
          cut_frames++;
          cut_source = source;
        end else if (p == CutPacket) begin
          retry_source = source;
        end
        answer_source[longint'(request.channel)*64+p] = source;
        r.server.insert(frame);
      end
      answered++;
    end

  task automatic set_up(input int channel, input int window, input int timeout, input int retries);
    for (int line = 0; line < 2; line++)
      h.map_group(line, group_of(channel, line), UdpBase + channel, channel, line);
    h.set_channel(channel, Profile, h.ArbAb, window, h.RecoverRequest, retries, 8, 8);
    h.reg_write(h.channel_base(channel) + h.ChannelRequestTimeout, timeout);
    h.commit_channel(channel);
    h.subscribe(Ring, channel, 2, 0);
    void'(r.feed.open_session(channel, Session | longint'(channel), 16'h0));
  endtask

  function automatic string line_name(input int line);
    return line == LineA ? "A" : line == LineB ? "B" : line == LineR ? "R" : "-";
  endfunction

  function automatic string outline(input int channel, input longint packet);
    string text = "";
    foreach (tap.seen[i])
    if (tap.seen[i].channel == channel && tap.seen[i].position <= packet &&
        tap.seen[i].last_position >= packet)
      text = {
        text,
        tap.seen[i].kind == KindGap ? $sformatf(
            " GAP[%0d,%0d]", tap.seen[i].position, tap.seen[i].last_position
        ) : $sformatf(
            " %0d.%0d%s", tap.seen[i].position, tap.seen[i].index, line_name(tap.seen[i].line)
        )
      };
    return text;
  endfunction

  // each message record of the packet comes from the line and frame given for its index
  function automatic void expect_packet(input int channel, input longint packet, input int lines[$],
                                        input int frames[$], input bit gap_after,
                                        input string what);
    int at = 0;
    bit gap_seen = 0;
    foreach (tap.seen[i])
    if (tap.seen[i].channel == channel && tap.seen[i].kind == KindGap &&
        tap.seen[i].position <= packet && tap.seen[i].last_position >= packet) begin
      if (!gap_after || at != lines.size() || tap.seen[i].position != packet ||
          tap.seen[i].last_position != packet)
        fail($sformatf("%s: packet %0d delivered as%s", what, packet, outline(channel, packet)));
      gap_seen = 1;
    end else if (tap.seen[i].channel == channel && tap.seen[i].kind == KindMessage &&
                 tap.seen[i].position == packet) begin
      if (at >= lines.size() || tap.seen[i].index != at || tap.seen[i].line != lines[at] ||
          !r.feed.sof_time.exists(
              frames[at]
          ) || tap.seen[i].stamp != r.feed.sof_time[frames[at]])
        fail($sformatf(
             "%s: packet %0d index %0d from line %s with time %0d, expected index %0d from line %s with time %0d (%s)",
             what,
             packet,
             tap.seen[i].index,
             line_name(
                 tap.seen[i].line
             ),
             tap.seen[i].stamp,
             at,
             at < lines.size() ? line_name(
                 lines[at]
             ) : "-",
             at < lines.size() && r.feed.sof_time.exists(
                 frames[at]
             ) ? r.feed.sof_time[frames[at]] : -1,
             outline(
                 channel, packet
             )
             ));
      at++;
    end
    if (at != lines.size() || gap_seen != gap_after)
      fail($sformatf("%s: packet %0d delivered as%s", what, packet, outline(channel, packet)));
  endfunction

  task automatic expect_counter(input int channel, input int offset, input string name,
                                input longint value, input string what);
    logic [31:0] seen;
    h.reg_read(h.channel_base(channel) + offset, seen);
    if (seen != 32'(value)) fail($sformatf("%s: %s %0d, expected %0d", what, name, seen, value));
  endtask

  function automatic bit cut_pending();
    if (r.server.busy && r.server.active.frame == cut_source) return 1;
    foreach (r.server.queue[i]) if (r.server.queue[i].frame == cut_source) return 1;
    return 0;
  endfunction

  // recovery copy: packets 5 and 8 lost on both lines
  task automatic recovery_copy(input int channel, input int retries, input string what);
    int first_request = r.server.requests.size();
    int counts[10] = '{2, 3, 4, 5, 2, 3, 4, 7, 5, 2};
    int lost = retries == 0 ? 1 : 0;
    set_up(channel, 1, 12, retries);
    for (int p = 1; p <= 10; p++) count_of[p] = counts[p-1];
    for (longint p = 1; p <= 10; p++)
      if (p != 5 && p != CutPacket) begin
        void'(send(channel, h.LineA, p));
        void'(send(channel, h.LineB, p));
      end
    h.wait_macs();

    // the cut frame is the only answer before the wait for packet 5 ends
    r.wait_requests(first_request + 2, 8 * Tick, what);
    while (cut_frames < channel - 40 || cut_pending()) @(posedge h.clk);
    if (retries == 0) begin
      h.wait_cycles(200);
      if (hfh_top_gap_lose(channel, CutPacket, CutPacket, h.cycle) != 1)
        fail($sformatf("%s: the model holds no gap [%0d, %0d]", what, CutPacket, CutPacket));
    end
    wait_settled(channel, what);
    $display("%s:%s", what, outline(channel, CutPacket));
    r.server.show_requests(channel);

    if (retries == 0) begin
      expect_packet(channel, CutPacket, '{LineR, LineR, LineR, LineR, LineR, LineR},
                    '{cut_source, cut_source, cut_source, cut_source, cut_source, cut_source}, 1,
                    what);
      expect_counter(channel, r.ChannelDupR, "DUP_R", 0, what);
    end else begin
      expect_packet(
          channel, CutPacket, '{LineR, LineR, LineR, LineR, LineR, LineR, LineR},
          '{cut_source, cut_source, cut_source, cut_source, cut_source, cut_source, retry_source},
          0, what);
      expect_counter(channel, r.ChannelDupR, "DUP_R", 6, what);
    end
    expect_counter(channel, h.ChannelLost, "LOST", lost, what);
    h.check_records(0);
    if (hfh_top_stat(
            channel, StatDupR
        ) != (retries == 0 ? 0 : 6) || hfh_top_stat(
            channel, StatLost
        ) != lost)
      fail($sformatf(
           "%s: the model predicts DUP_R %0d LOST %0d",
           what,
           hfh_top_stat(
               channel, StatDupR
           ),
           hfh_top_stat(
               channel, StatLost
           )
           ));
    h.check_stats(channel);
  endtask

  // every position of the channel up to packet 10 is delivered or named, within a cycle limit
  task automatic wait_settled(input int channel, input string what);
    longint stop = h.cycle + 80 * Tick;
    bit done = 0;
    while (!done) begin
      foreach (tap.seen[i])
      if (tap.seen[i].channel == channel && tap.seen[i].kind == KindMessage &&
          tap.seen[i].position == 10 && tap.seen[i].last)
        done = 1;
      if (!done && h.cycle > stop) begin
        r.show_channel(channel);
        fail($sformatf("%s: packet 10 not delivered within 80 ticks", what));
      end
      if (!done) @(posedge h.clk);
    end
    r.wait_idle();
  endtask

  initial
    if (h.selected("seq_packet_abort_in_gap")) begin
      automatic int seed;
      automatic int first_request;
      automatic int frame_r;
      automatic int low_request;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 400_000;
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

      // Line copy: A loses 5 and 6 and opens [5, 6] with packet 7, then B loses 5 and releases
      // three messages of packet 6 inside the gap before its payload ends, which splits the gap
      // into [5, 5] and [6, 6] before its window expires.
      set_up(LineCopy, 8, 20, 3);
      first_request = r.server.requests.size();
      for (longint p = 1; p <= 7; p++) count_of[p] = p == LinePacket ? 6 : 3;
      for (longint p = 1; p <= 4; p++) begin
        void'(send(LineCopy, h.LineA, p));
        void'(send(LineCopy, h.LineB, p));
      end
      h.wait_macs();
      void'(send(LineCopy, h.LineA, 7));
      h.wait_macs();
      frame_of_b = send(LineCopy, h.LineB, LinePacket, 3);
      void'(send(LineCopy, h.LineB, 7));
      h.wait_macs();
      r.wait_requests(first_request + 1, 16 * Tick, "line copy");
      begin
        longint stop = h.cycle + 40 * Tick;
        bit done = 0;
        while (!done) begin
          foreach (tap.seen[i])
          if (tap.seen[i].channel == LineCopy && tap.seen[i].kind == KindMessage &&
              tap.seen[i].position == 7 && tap.seen[i].last)
            done = 1;
          if (!done && h.cycle > stop) begin
            r.show_channel(LineCopy);
            fail($sformatf(
                 "line copy: packet 7 not delivered within 40 ticks of the request:%s",
                 outline(
                     LineCopy, LinePacket
                 )
                 ));
          end
          if (!done) @(posedge h.clk);
        end
      end
      r.wait_idle();
      $display("line copy:%s", outline(LineCopy, LinePacket));
      frame_r = answer_source[longint'(LineCopy)*64+LinePacket];
      expect_packet(LineCopy, LinePacket, '{LineB, LineB, LineB, LineR, LineR, LineR},
                    '{frame_of_b, frame_of_b, frame_of_b, frame_r, frame_r, frame_r}, 0,
                    "line copy released messages");
      // the two parts may be requested in either order
      if (r.server.requests.size() != first_request + 2)
        fail($sformatf(
             "line copy: %0d request records, expected 2", r.server.requests.size() - first_request
             ));
      low_request = r.server.requests[first_request].first == 5 ? first_request : first_request + 1;
      r.expect_request(low_request, LineCopy, 5, 5, RequestRetransmit, "line copy");
      r.expect_request(2 * first_request + 1 - low_request, LineCopy, LinePacket, LinePacket,
                       RequestRetransmit, "line copy");
      expect_counter(LineCopy, r.ChannelDupR, "DUP_R", 3, "line copy");
      expect_counter(LineCopy, h.ChannelLost, "LOST", 0, "line copy");
      h.check_records(0);
      if (hfh_top_stat(LineCopy, StatDupR) != 3)
        fail($sformatf("line copy: the model predicts DUP_R %0d", hfh_top_stat(LineCopy, StatDupR)
             ));
      h.check_stats(LineCopy);

      recovery_copy(RecoveryCopy, 3, "recovery copy");
      recovery_copy(NoRetry, 0, "recovery copy, RETRIES 0");

      for (int p = 0; p < 2; p++) h.check_port(p);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
