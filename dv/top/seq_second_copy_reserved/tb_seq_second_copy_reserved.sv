module tb_seq_second_copy_reserved;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 9;
  localparam int UdpBase = 36900;
  localparam int Tick = 256;
  localparam int Window = 2;
  localparam int LineSpacing = 300;
  localparam int CutLead = 4;
  localparam int ShortBytes = 5;
  localparam int ReserveKib = 16;
  localparam int CapKib = 0;
  localparam longint Session = 64'h5245_5345_5256_0000;

  // recovery NONE on channel 48, recovery REQUEST with RETRIES 1 on channel 49
  localparam int NoRecovery = 48;
  localparam int Requested = 49;

  hfh_tb_recov r ();
  hfh_tb_model_tap tap;

  int length_of[longint];
  int answered = 0;

  always @(posedge h.clk) if (tap != null) tap.cycle = h.cycle;

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.25.%0d.%0d", line, channel));
  endfunction

  // one packet of count messages from first, optionally ending short bytes into its last message
  function automatic int build(input int channel, input int line, input int port,
                               input longint first, input int count, input int unsigned address,
                               input int udp_port, input int short_bytes = 0);
    hfh_top_session(channel, Session | longint'(channel), 16'h0);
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
    if (r.active && answered < r.server.requests.size()) begin
      answer(answered);
      answered++;
    end

  function automatic string line_name(input int line);
    return line == LineA ? "A" : line == LineB ? "B" : line == LineR ? "R" : "-";
  endfunction

  function automatic int line_of(input longint position);
    if (position >= 17 && position <= 24) return LineB;
    if (position >= 9 && position <= 16) return LineR;
    return LineA;
  endfunction

  task automatic send(input int channel, input int line, input longint first, input int count,
                      input int short_bytes = 0);
    int frame = build(
        channel, line, line, first, count, group_of(channel, line), UdpBase + channel, short_bytes
    );
    h.mac[line].push(frame, 0, short_bytes > 0);
  endtask

  task automatic expect_counter(input int channel, input int offset, input string name,
                                input longint value, input string what);
    logic [31:0] seen;
    h.reg_read(h.channel_base(channel) + offset, seen);
    if (seen != 32'(value)) fail($sformatf("%s: %s %0d, expected %0d", what, name, seen, value));
  endtask

  // Positions 1 to 8 and 25 to 32 on both lines, 9 to 16 lost on both. Line A's copy of 17 to 24
  // ends five bytes short with a MAC error, and line B's whole copy starts four cycles later. The
  // channel has 256 reserved cells and no cap, so line B's copies fit beside the rest of line A's
  // packet within the reservation.
  task automatic run(input int channel, input int recovery, input string what);
    int requests = r.server.requests.size();
    int gaps = 0;
    int sessions = 0;
    longint next = 1;
    logic [31:0] drops;

    for (int line = 0; line < 2; line++)
      h.map_group(line, group_of(channel, line), UdpBase + channel, channel, line);
    h.set_channel(channel, Profile, h.ArbAb, Window, recovery, 1, ReserveKib, CapKib);
    h.subscribe(Ring, channel, 2, 0);
    void'(r.feed.open_session(channel, Session | longint'(channel), 16'h0));

    length_of.delete();
    for (longint s = 1; s <= 32; s++) length_of[s] = $urandom_range(24, 60);
    h.wait_cycles(100);

    send(channel, h.LineA, 1, 8);
    h.wait_cycles(LineSpacing);
    send(channel, h.LineB, 1, 8);
    h.wait_macs();
    h.wait_cycles(LineSpacing);

    send(channel, h.LineA, 17, 8, ShortBytes);
    h.wait_cycles(CutLead);
    send(channel, h.LineB, 17, 8);
    h.wait_macs();
    h.wait_cycles(LineSpacing);

    send(channel, h.LineA, 25, 8);
    h.wait_cycles(LineSpacing);
    send(channel, h.LineB, 25, 8);
    r.wait_idle();

    // GAP [9, 16] without recovery, every position once with it, and 17 to 24 from line B
    foreach (tap.seen[i])
      if (tap.seen[i].channel == channel) begin
        case (tap.seen[i].kind)
          KindSession: sessions++;
          KindGap: begin
            $display("%s: GAP record [%0d, %0d]", what, tap.seen[i].position,
                     tap.seen[i].last_position);
            if (recovery != h.RecoverNone || gaps > 0 || tap.seen[i].position != 9 ||
                tap.seen[i].last_position != 16 || next != 9)
              fail($sformatf(
                   "%s: GAP record [%0d, %0d] after position %0d",
                   what,
                   tap.seen[i].position,
                   tap.seen[i].last_position,
                   next - 1
                   ));
            gaps++;
            next = 17;
          end
          KindMessage: begin
            automatic int want_line = line_of(next);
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
    $display("%s: up to position %0d, %0d GAP records, %0d requests", what, next - 1, gaps,
             r.server.requests.size() - requests);
    if (sessions != 1 || next != 33 || gaps != (recovery == h.RecoverNone ? 1 : 0))
      fail($sformatf(
           "%s: %0d SESSION records, %0d GAP records, positions up to %0d",
           what,
           sessions,
           gaps,
           next - 1
           ));

    if (recovery == h.RecoverNone) begin
      if (r.server.requests.size() != requests)
        fail($sformatf("%s: %0d request records", what, r.server.requests.size() - requests));
    end else begin
      if (r.server.requests.size() != requests + 1)
        fail($sformatf(
             "%s: %0d request records, expected 1", what, r.server.requests.size() - requests));
      r.expect_request(requests, channel, 9, 16, RequestRetransmit, what);
    end

    // line B's copies of 1 to 8 and 25 to 32 are the only duplicates
    expect_counter(channel, h.ChannelDupA, "DUP_A", 0, what);
    expect_counter(channel, h.ChannelDupB, "DUP_B", 16, what);
    expect_counter(channel, h.ChannelRefused, "REFUSED", 0, what);
    expect_counter(channel, h.ChannelGaps, "GAPS", 1, what);
    expect_counter(channel, h.ChannelLost, "LOST", recovery == h.RecoverNone ? 1 : 0, what);
    expect_counter(channel, h.ChannelRecovered, "RECOVERED", recovery == h.RecoverNone ? 0 : 8,
                   what);
    h.reg_read(h.ring_base(Ring) + h.RingDrops, drops);
    if (drops != 0) fail($sformatf("%s: ring %0d DROPS %0d", what, Ring, drops));

    // the model runs up to the current cycle in the record check, so it must come first
    h.check_records(0);
    if (hfh_top_stat(
            channel, StatDupA
        ) != 0 || hfh_top_stat(
            channel, StatDupB
        ) != 16 || hfh_top_stat(
            channel, StatRefused
        ) != 0 || hfh_top_stat(
            channel, StatGaps
        ) != 1)
      fail($sformatf(
           "%s: the model predicts DUP_A %0d DUP_B %0d REFUSED %0d GAPS %0d",
           what,
           hfh_top_stat(
               channel, StatDupA
           ),
           hfh_top_stat(
               channel, StatDupB
           ),
           hfh_top_stat(
               channel, StatRefused
           ),
           hfh_top_stat(
               channel, StatGaps
           )
           ));
    h.check_stats(channel);
  endtask

  initial
    if (h.selected("seq_second_copy_reserved")) begin
      automatic int seed;
      automatic logic [31:0] mac_errors;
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
      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16);
      r.request_ring();
      h.enable_ports(4'b0011);

      run(NoRecovery, h.RecoverNone, "recovery NONE");
      run(Requested, h.RecoverRequest, "recovery REQUEST");

      // each cut copy is a MAC error of port 0
      h.reg_read(h.port_base(0) + 'h40 + 4 * 7, mac_errors);
      if (mac_errors != 2) fail($sformatf("port 0 MAC_ERROR %0d, expected 2", mac_errors));
      for (int p = 0; p < 2; p++) h.check_port(p);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
