module tb_top_smoke;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Port = 0;
  localparam int Channel = 12;
  // The pnr size, at which make gate runs this test, has four rings and 1,024 cells of 64 bytes,
  // and CAP_CELLS takes at most the cell count.
  localparam int Ring = HFH_CFG.num_rings > 5 ? 5 : HFH_CFG.num_rings - 1;
  localparam int CapKib = HFH_CFG.num_cells / 16 < 128 ? HFH_CFG.num_cells / 16 : 128;
  localparam int Profile = 2;
  localparam int UdpPort = 31012;
  localparam int Packets = 240;

  initial
    if (h.selected("top_smoke")) begin
      automatic int unsigned group = h.ip("239.10.4.12");
      automatic longint sequence_value = 1000;
      automatic int seed;
      stats_t counters;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 600_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      // the customer's calls
      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16, 0, 1, 0, 1);
      h.map_group(Port, group, UdpPort, Channel, h.LineA);
      h.set_channel(Channel, Profile, h.ArbAb, 2000, h.RecoverNone, 3, 16, CapKib);
      h.subscribe(Ring, Channel, 4, h.UrgentHeartbeat | h.UrgentGap);
      h.enable_ports(1 << Port);
      hfh_top_session(Channel, 64'h3130_3030_3030_4654, 16'h3132);

      // one line at line rate, then two heartbeats at the next position
      for (int k = 0; k < Packets; k++) begin
        automatic int count = $urandom_range(1, 12);
        automatic
        int
        length = k < 8 ? 24 : $urandom_range(
            3
        ) == 0 ? $urandom_range(
            100, 400
        ) : $urandom_range(
            24, 64
        );
        h.mac[Port].push(
            h.packet(Port, Channel, h.LineA, Profile, sequence_value, count, length, group, UdpPort
            ));
        sequence_value += count;
      end
      h.wait_macs();
      h.wait_cycles(2000);
      h.mac[Port].push(h.packet(
                       Port, Channel, h.LineA, Profile, sequence_value, 0, 0, group, UdpPort));
      h.mac[Port].push(h.packet(
                       Port, Channel, h.LineA, Profile, sequence_value, 0, 0, group, UdpPort));
      h.wait_quiet();

      h.check_records(1);
      h.check_stats(Channel);
      h.check_port(Port);
      h.check_ring(Ring);
      h.stats(Channel, counters);
      if (hfh_top_records_matched(Ring) < Packets)
        fail($sformatf("only %0d records were compared", hfh_top_records_matched(Ring)));
      if (h.host.markers_read[Ring] == 0) fail("the ring never wrapped");
      $display("stats(ch=%0d): dup_a %0d dup_b %0d gaps %0d recovered %0d lost %0d line_down %0d",
               Channel, counters.dup_a, counters.dup_b, counters.gaps, counters.recovered,
               counters.lost, counters.line_down);
      h.finish();
    end

endmodule
