module tb_top_session;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 5;
  localparam int UdpBase = 35000;
  localparam int GapWindow = 1000;
  localparam int Length = 40;
  localparam int Idle = 160;

  // channels, one per case
  localparam int Lagging = 40;
  localparam int GapOpen = 41;
  localparam int SingleLine = 42;
  localparam int Leading = 43;

  localparam longint OldSession = 64'h5345_5353_0000_0001;
  localparam longint NewSession = 64'h5345_5353_0000_0002;

  int port_of[64][2];
  int channels[4] = '{Lagging, GapOpen, SingleLine, Leading};

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.7.%0d.%0d", line, channel));
  endfunction

  // one packet of count messages from first on, in the session given
  task automatic send(input int channel, input int line, input longint session, input longint first,
                      input int count);
    int port = port_of[channel][line];
    hfh_top_session(channel, session, 16'h0);
    h.mac[port].push(h.packet(
                     port,
                     channel,
                     line,
                     Profile,
                     first,
                     count,
                     Length,
                     group_of(
                         channel, line
                     ),
                     UdpBase + channel
                     ), Idle);
  endtask

  task automatic send_range(input int channel, input int line, input longint session,
                            input longint first, input longint last, input int per_packet = 5);
    for (longint s = first; s <= last; s += per_packet)
      send(channel, line, session, s, s + per_packet - 1 > last ? int'(last - s + 1) : per_packet);
  endtask

  task automatic set_up(input int channel, input int port_a, input int port_b,
                        input int arbitration);
    port_of[channel][h.LineA] = port_a;
    port_of[channel][h.LineB] = port_b;
    h.map_group(port_a, group_of(channel, h.LineA), UdpBase + channel, channel, h.LineA);
    h.map_group(port_b, group_of(channel, h.LineB), UdpBase + channel, channel, h.LineB);
    h.set_channel(channel, Profile, arbitration, GapWindow, h.RecoverNone, 3, 16, 128);
    h.subscribe(Ring, channel, 2, 0);
  endtask

  // the scenario must have driven the model through what it is meant to show
  function automatic void expect_model(input int channel, input int selector, input string name,
                                       input longint value);
    if (hfh_top_stat(channel, selector) != value)
      fail($sformatf(
           "the model counts %s %0d on channel %0d, the scenario needs %0d",
           name,
           hfh_top_stat(
               channel, selector
           ),
           channel,
           value
           ));
  endfunction

  initial
    if (h.selected("top_session")) begin
      automatic int seed;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 400_000;
      hfh_top_reset();
      hfh_top_shadow(0);
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16);
      set_up(Lagging, 0, 1, h.ArbAb);
      set_up(SingleLine, 0, 1, h.ArbAOnly);
      set_up(GapOpen, 2, 3, h.ArbAb);
      set_up(Leading, 3, 2, h.ArbAb);
      h.enable_ports(4'b1111);

      // ports 1 and 3 start behind ports 0 and 2
      h.mac[1].wire_free = (h.cycle + 1200) * WireUnitsPerCycle;
      h.mac[3].wire_free = (h.cycle + 400) * WireUnitsPerCycle;

      // the old session on both lines, line A loses its last two packets of it
      send_range(Lagging, h.LineA, OldSession, 1, 40);
      send_range(Lagging, h.LineB, OldSession, 1, 50);
      send_range(SingleLine, h.LineA, OldSession, 1, 10);
      send_range(SingleLine, h.LineA, OldSession, 14, 20);

      // 21 to 23 lost on both lines, so a gap is open at the change
      send_range(GapOpen, h.LineA, OldSession, 1, 20);
      send_range(GapOpen, h.LineA, OldSession, 24, 30);
      send_range(GapOpen, h.LineB, OldSession, 1, 20);
      send_range(GapOpen, h.LineB, OldSession, 24, 30);

      // line A of this channel sits on the lagging port, so line B leads the change
      send_range(Leading, h.LineB, OldSession, 1, 30);
      send_range(Leading, h.LineA, OldSession, 1, 30);

      // the new session, on the leading line first
      send_range(Lagging, h.LineA, NewSession, 1, 30);
      send_range(Lagging, h.LineB, NewSession, 1, 30);
      send_range(SingleLine, h.LineA, NewSession, 1, 15);
      send_range(GapOpen, h.LineA, NewSession, 1, 20);
      send_range(GapOpen, h.LineB, NewSession, 1, 20);
      send_range(Leading, h.LineB, NewSession, 1, 25);
      send_range(Leading, h.LineA, NewSession, 1, 25);
      h.wait_macs();
      h.wait_cycles(2000);

      // a late copy of the old session on each line is stale
      send(Lagging, h.LineB, OldSession, 51, 2);
      send(Leading, h.LineA, OldSession, 31, 2);
      send_range(Lagging, h.LineA, NewSession, 31, 40);
      send_range(Lagging, h.LineB, NewSession, 31, 40);
      h.wait_quiet();

      h.check_records(1);
      foreach (channels[i]) begin
        h.check_stats(channels[i]);
        if (hfh_top_epoch(channels[i]) != 2)
          fail($sformatf(
               "the model left channel %0d at epoch %0d", channels[i], hfh_top_epoch(channels[i])));
      end
      expect_model(Lagging, StatStale, "STALE", 2);
      expect_model(Leading, StatStale, "STALE", 2);
      expect_model(GapOpen, StatLost, "LOST", 1);
      expect_model(SingleLine, StatLost, "LOST", 1);
      expect_model(Lagging, StatMessages, "MESSAGES", 90);
      for (int p = 0; p < Ports; p++) h.check_port(p);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
