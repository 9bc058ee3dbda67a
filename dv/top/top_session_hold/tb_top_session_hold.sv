module tb_top_session_hold;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 6;
  localparam int UdpBase = 38000;
  localparam int Length = 40;
  localparam int Idle = 160;

  localparam int Timed = 44;
  localparam int LongHold = 45;
  localparam int Neighbour = 46;
  localparam int HeartbeatEnd = 47;

  localparam int ShortWindow = 8;
  localparam int LongWindow = 1000;
  localparam int LagCycles = 6000;

  localparam longint OldSession = 64'h484f_4c44_0000_0001;
  localparam longint NewSession = 64'h484f_4c44_0000_0002;

  int port_of[64][2];
  int channels[4] = '{Timed, LongHold, Neighbour, HeartbeatEnd};

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.10.%0d.%0d", line, channel));
  endfunction

  // count 0 sends a heartbeat at first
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
                            input longint first, input longint last);
    for (longint s = first; s <= last; s += 5)
      send(channel, line, session, s, s + 4 > last ? int'(last - s + 1) : 5);
  endtask

  task automatic set_up(input int channel, input int port_a, input int port_b,
                        input int arbitration, input int window);
    port_of[channel][h.LineA] = port_a;
    port_of[channel][h.LineB] = port_b;
    h.map_group(port_a, group_of(channel, h.LineA), UdpBase + channel, channel, h.LineA);
    h.map_group(port_b, group_of(channel, h.LineB), UdpBase + channel, channel, h.LineB);
    h.set_channel(channel, Profile, arbitration, window, h.RecoverNone, 3, 16, 128);
    h.subscribe(Ring, channel, 2, 0);
  endtask

  initial
    if (h.selected("top_session_hold")) begin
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
      set_up(Timed, 0, 1, h.ArbAb, ShortWindow);
      set_up(HeartbeatEnd, 0, 1, h.ArbAb, LongWindow);
      set_up(LongHold, 2, 3, h.ArbAb, LongWindow);
      set_up(Neighbour, 2, 3, h.ArbAOnly, LongWindow);
      h.enable_ports(4'b1111);

      // the old session on both lines of every channel
      send_range(Timed, h.LineA, OldSession, 1, 20);
      send_range(Timed, h.LineB, OldSession, 1, 20);
      send_range(HeartbeatEnd, h.LineA, OldSession, 1, 10);
      send_range(HeartbeatEnd, h.LineB, OldSession, 1, 10);
      h.wait_macs();

      // the window ends the hold of a channel whose line B stays silent
      send_range(Timed, h.LineA, NewSession, 1, 10);

      // a heartbeat of the new id on line B ends the hold
      send_range(HeartbeatEnd, h.LineA, NewSession, 1, 10);
      h.wait_macs();
      h.wait_cycles(400);
      send(HeartbeatEnd, h.LineB, NewSession, 11, 0);

      // a hold of several thousand cycles while another channel keeps its port busy
      h.mac[3].wire_free = (h.cycle + LagCycles) * WireUnitsPerCycle;
      send_range(LongHold, h.LineA, OldSession, 1, 100);
      send_range(LongHold, h.LineB, OldSession, 1, 100);
      send_range(LongHold, h.LineA, NewSession, 1, 50);
      for (longint s = 1; s <= 400; s += 5) send(Neighbour, h.LineA, OldSession, s, 5);
      send_range(LongHold, h.LineA, NewSession, 51, 150);
      send_range(LongHold, h.LineB, NewSession, 1, 150);
      h.wait_macs();
      h.wait_cycles((ShortWindow + 2) * 320);

      // both lines on the new session, and a late old copy is stale
      send_range(Timed, h.LineA, NewSession, 11, 15);
      send_range(Timed, h.LineB, NewSession, 11, 15);
      send(Timed, h.LineB, OldSession, 21, 1);
      h.wait_quiet();

      h.check_records(1);
      foreach (channels[i]) begin
        h.check_stats(channels[i]);
        $display("channel %0d: messages %0d stale %0d epoch %0d", channels[i], hfh_top_stat(
                 channels[i], StatMessages), hfh_top_stat(channels[i], StatStale), hfh_top_epoch(
                 channels[i]));
      end
      if (hfh_top_epoch(
              Timed
          ) != 2 || hfh_top_epoch(
              LongHold
          ) != 2 || hfh_top_epoch(
              HeartbeatEnd
          ) != 2)
        fail("the model did not change the session of every channel");
      if (hfh_top_stat(Neighbour, StatMessages) != 400)
        fail("the model lost messages of the channel beside the hold");
      for (int p = 0; p < Ports; p++) h.check_port(p);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
