module tb_top_heartbeat_gap;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Channel = 33;
  localparam int Ring = 11;
  localparam int Profile = 1;
  localparam int UdpPort = 33000;
  localparam int GapWindow = 16;

  int unsigned group[2];

  // the same packet on both lines, line B behind line A
  task automatic both(input longint sequence_value, input int count, input int length,
                      input bit on_a = 1, input bit on_b = 1);
    if (on_a)
      h.mac[0].push(h.packet(
                    0, Channel, h.LineA, Profile, sequence_value, count, length, group[0], UdpPort),
                    100);
    if (on_b)
      h.mac[1].push(h.packet(
                    1, Channel, h.LineB, Profile, sequence_value, count, length, group[1], UdpPort),
                    100);
  endtask

  initial
    if (h.selected("top_heartbeat_gap")) begin
      automatic int seed;
      stats_t counters;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 900_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      group[0] = h.ip("239.4.0.33");
      group[1] = h.ip("239.4.1.33");
      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16, 0, 1, 0, 1);
      h.map_group(0, group[0], UdpPort, Channel, h.LineA);
      h.map_group(1, group[1], UdpPort, Channel, h.LineB);
      h.set_channel(Channel, Profile, h.ArbAb, GapWindow, h.RecoverNone, 3, 16, 128);
      h.subscribe(Ring, Channel, 4, h.UrgentHeartbeat | h.UrgentGap);
      h.enable_ports(4'b0011);
      hfh_top_session(Channel, 64'h4741_5048_4254, 16'h0);
      h.mac[1].wire_free = (h.cycle + 200) * 625;

      // 1 to 50 on both lines, a heartbeat at E, then 51 to 60 lost on both lines
      for (int s = 1; s <= 50; s += 5) both(s, 5, 32);
      both(51, 0, 0);
      h.wait_macs();
      h.wait_cycles(3000);

      // a heartbeat at 61 opens [51, 60] with nothing behind it, and the window runs out
      both(61, 0, 0);
      h.wait_macs();
      h.wait_cycles((GapWindow + 4) * 320);
      for (int s = 61; s <= 100; s += 4) both(s, 4, 40);
      h.wait_macs();
      h.wait_cycles(3000);

      // 101 to 110 lost on line A, whose heartbeat at 111 opens the gap; line B fills it
      both(101, 10, 28, 0, 1);
      h.mac[0].push(h.packet(0, Channel, h.LineA, Profile, 111, 0, 0, group[0], UdpPort));
      for (int s = 111; s <= 140; s += 6) both(s, 6, 24);
      both(141, 0, 0);
      h.wait_quiet();

      h.check_records(1);
      h.check_stats(Channel);
      h.stats(Channel, counters);
      if (counters.lost != 1)
        fail($sformatf(
             "stats(ch=%0d).lost is %0d after one gap lost on both lines", Channel, counters.lost));
      $display("stats(ch=%0d): dup_a %0d dup_b %0d gaps %0d recovered %0d lost %0d line_down %0d",
               Channel, counters.dup_a, counters.dup_b, counters.gaps, counters.recovered,
               counters.lost, counters.line_down);
      h.check_port(0);
      h.check_port(1);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
