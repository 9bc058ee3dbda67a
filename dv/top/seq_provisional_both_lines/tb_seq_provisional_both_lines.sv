module tb_seq_provisional_both_lines;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 4;
  localparam int UdpBase = 36400;
  localparam int Tick = 256;
  localparam int Window = 2;
  localparam int ReserveKib = 4;
  localparam int Packets = 6;
  localparam int PerPacket = 60;
  localparam int Spacing = 1500;
  localparam longint Session = 64'h4254_484c_494e_0000;

  hfh_tb_recov r ();
  hfh_tb_model_tap tap;

  int length_of[longint];
  int answered = 0;
  int answer_channel = -1;

  always @(posedge h.clk) if (tap != null) tap.cycle = h.cycle;

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.20.%0d.%0d", line, channel));
  endfunction

  function automatic int build(input int channel, input int line, input int port,
                               input longint first, input int count, input int unsigned address,
                               input int udp_port);
    hfh_top_session(channel, Session | longint'(channel), 16'h0);
    hfh_top_build_begin(port, channel, line, Profile, first);
    for (int i = 0; i < count; i++)
    if (hfh_top_build_message(length_of[first+i]) == 0) fail("message does not fit");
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
    if (r.active && answered < r.server.requests.size()) begin
      answer(answered);
      answered++;
    end

  // six packets of sixty one-cell messages, each on both ports from the same cycle
  task automatic run(input int channel, input int recovery, input string what);
    longint start;
    logic [31:0] refused;
    logic [31:0] lost;
    longint next = 1;
    int gaps = 0;
    int requests = r.server.requests.size();

    for (int line = 0; line < 2; line++)
      h.map_group(line, group_of(channel, line), UdpBase + channel, channel, line);
    h.set_channel(channel, Profile, h.ArbAb, Window, recovery, 3, ReserveKib, 0);
    h.subscribe(Ring, channel, 2, 0);
    void'(r.feed.open_session(channel, Session | longint'(channel), 16'h0));

    length_of.delete();
    for (longint s = 1; s <= Packets * PerPacket; s++) length_of[s] = $urandom_range(24, 64);
    h.wait_cycles(100);
    start = h.cycle;
    for (int k = 0; k < Packets; k++) begin
      longint first = 1 + longint'(k) * PerPacket;
      int frame_a = build(
          channel, h.LineA, 0, first, PerPacket, group_of(channel, 0), UdpBase + channel
      );
      int frame_b = build(
          channel, h.LineB, 1, first, PerPacket, group_of(channel, 1), UdpBase + channel
      );
      while (h.cycle < start + longint'(k) * Spacing) @(posedge h.clk);
      if (!h.mac[0].idle() || !h.mac[1].idle())
        fail($sformatf("%s: packet %0d found a port still busy", what, k));
      h.mac[0].push(frame_a);
      h.mac[1].push(frame_b);
    end
    r.wait_idle();

    // the outcome the rule gives, read from the ring
    foreach (tap.seen[i])
      if (tap.seen[i].channel == channel) begin
        if (tap.seen[i].kind == KindGap) begin
          $display("%s: GAP record [%0d, %0d]", what, tap.seen[i].position,
                   tap.seen[i].last_position);
          gaps++;
        end else if (tap.seen[i].kind == KindMessage) begin
          if (tap.seen[i].position != next)
            fail($sformatf(
                 "%s: message record at %0d, expected %0d", what, tap.seen[i].position, next));
          next++;
        end
      end
    h.reg_read(h.channel_base(channel) + h.ChannelRefused, refused);
    h.reg_read(h.channel_base(channel) + h.ChannelLost, lost);
    $display("%s: %0d message records, %0d GAP records, REFUSED %0d LOST %0d, %0d requests", what,
             next - 1, gaps, refused, lost, r.server.requests.size() - requests);
    if (gaps != 0) fail($sformatf("%s: %0d GAP records", what, gaps));
    if (next != Packets * PerPacket + 1)
      fail(
          $sformatf(
          "%s: positions 1 to %0d delivered, expected 1 to %0d", what, next - 1, Packets * PerPacket
          ));
    if (refused != 0 || lost != 0) fail($sformatf("%s: REFUSED %0d LOST %0d", what, refused, lost));
    if (r.server.requests.size() != requests)
      fail($sformatf("%s: %0d request records", what, r.server.requests.size() - requests));

    // the model runs up to the current cycle in the record check, so it must come first
    h.check_records(0);

    // the model must agree on the outcome it predicts
    if (hfh_top_stat(
            channel, StatMessages
        ) != Packets * PerPacket || hfh_top_stat(
            channel, StatRefused
        ) != 0 || hfh_top_stat(
            channel, StatLost
        ) != 0 || hfh_top_stat(
            channel, StatGaps
        ) != 0)
      fail($sformatf(
           "%s: the model predicts MESSAGES %0d REFUSED %0d GAPS %0d LOST %0d",
           what,
           hfh_top_stat(
               channel, StatMessages
           ),
           hfh_top_stat(
               channel, StatRefused
           ),
           hfh_top_stat(
               channel, StatGaps
           ),
           hfh_top_stat(
               channel, StatLost
           )
           ));
    h.check_stats(channel);
  endtask

  initial
    if (h.selected("seq_provisional_both_lines")) begin
      automatic int seed;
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
      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16);
      r.request_ring();
      h.enable_ports(4'b0011);

      run(20, h.RecoverNone, "recovery NONE");
      run(21, h.RecoverRequest, "recovery REQUEST");

      for (int p = 0; p < 2; p++) h.check_port(p);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
