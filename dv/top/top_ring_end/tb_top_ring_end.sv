module tb_top_ring_end;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Port = 2;
  localparam int Channel = 40;
  localparam int LowLatencyRing = 0;
  localparam int CombineRing = 9;
  localparam int Profile = 3;
  localparam int UdpPort = 32000;
  localparam int SizeLog2 = 12;

  int unsigned group;
  longint sequence_value = 1;

  // one message per packet, spaced so that the consumer keeps up with the small ring
  task automatic send(input int length);
    h.mac[Port].push(
        h.packet(Port, Channel, h.LineA, Profile, sequence_value, 1, length, group, UdpPort), 600);
    sequence_value++;
  endtask

  initial
    if (h.selected("top_ring_end")) begin
      automatic int seed;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 900_000;
      hfh_top_reset();
      h.host.aw_ready_percent = 80;
      h.host.w_ready_percent  = 70;
      h.power_on();
      h.flush_ports();

      group = h.ip("239.3.0.40");
      h.set_profile_mold(Profile);
      h.set_ring(LowLatencyRing, SizeLog2, 0);
      h.set_ring(CombineRing, SizeLog2, 1);
      h.map_group(Port, group, UdpPort, Channel, h.LineA);
      h.set_channel(Channel, Profile, h.ArbAOnly, 2000, h.RecoverNone, 3, 16, 128);
      h.subscribe(LowLatencyRing, Channel, 1, h.UrgentGap);
      h.subscribe(CombineRing, Channel, 1, h.UrgentGap);
      h.enable_ports(1 << Port);
      hfh_top_session(Channel, 64'h454e_4447_4e49_52, 16'h0);

      // SESSION (40 bytes), then 40, 48 and 62 x 64 record bytes end exactly at 4,096
      send(16);
      send(24);
      repeat (62) send(40);

      // 60 x 64 bytes and 128 bytes reach 3,968, and a record of 176 bytes then needs a marker
      repeat (60) send(40);
      send(100);
      send(150);

      // random lengths from there on
      repeat (200) send($urandom_range(1) ? $urandom_range(24, 120) : $urandom_range(200, 900));
      h.wait_quiet();

      h.check_records(1);
      h.check_stats(Channel);
      h.check_port(Port);
      h.check_ring(LowLatencyRing);
      h.check_ring(CombineRing);
      for (int i = 0; i < 2; i++) begin
        automatic int ring = i == 0 ? LowLatencyRing : CombineRing;
        if (h.host.exact_ends[ring] == 0)
          fail($sformatf("no record ended at the end of ring %0d", ring));
        if (h.host.markers_read[ring] == 0)
          fail($sformatf("ring %0d never wrote a wrap marker", ring));
      end
      h.finish();
    end

endmodule
