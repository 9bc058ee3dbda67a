module tb_top_packet_mode;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 4;
  localparam int Ring = 10;
  localparam int Channel = 52;
  localparam int Window = 400;
  localparam int CapCells = 20;
  localparam int PerPacket = 4;
  localparam int Length = 100;
  localparam int LagCycles = 4000;
  localparam int Packets = 12;

  function automatic int unsigned group_of(input int line);
    return h.ip($sformatf("239.10.%0d.%0d", line, Channel));
  endfunction

  task automatic send(input int line, input longint packet_number);
    h.mac[line].push(
        h.packet(
        line, Channel, line, Profile, packet_number, PerPacket, Length, group_of(line), 36500), 40);
  endtask

  task automatic expect_register(input int address, input int value, input string what);
    logic [31:0] data;
    h.reg_read(address, data);
    if (int'(data) != value) fail($sformatf("%s reads %0d, expected %0d", what, data, value));
    $display("%s: %0d", what, data);
  endtask

  initial
    if (h.selected("top_packet_mode")) begin
      automatic int seed;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 300_000;
      hfh_top_reset();
      hfh_top_shadow(0);
      h.power_on();
      h.flush_ports();

      // MoldUDP64 layout with positions counting packets, and a cap of 20 cells, so the third
      // held packet of four 2-cell messages is refused at its third message
      h.set_profile(Profile, 20, 0, 10, 10, 8, 1, 18, 2, 1, 0, 2, 1, 2, 1, 1);
      h.set_ring(Ring, 16);
      h.map_group(0, group_of(0), 36500, Channel, h.LineA);
      h.map_group(1, group_of(1), 36500, Channel, h.LineB);
      h.set_channel(Channel, Profile, h.ArbAb, Window, h.RecoverNone, 3, 0, 1);
      h.reg_write(h.channel_base(Channel) + h.ChannelCap, CapCells);
      h.commit_channel(Channel);
      hfh_top_channel(Channel, 1, Profile, h.ArbAb, h.RecoverNone, Window, 0, 0, CapCells);
      h.subscribe(Ring, Channel, 1, h.UrgentGap);
      hfh_top_session(Channel, 64'h504b_544d_4f44_4500, 16'h0);
      h.enable_ports(4'b0011);

      // A loses packet 2 and runs ahead, B follows with every packet
      send(h.LineA, 1);
      send(h.LineB, 1);
      h.wait_macs();
      h.wait_cycles(300);
      h.mac[1].wire_free = (h.cycle + LagCycles) * WireUnitsPerCycle;
      for (int k = 3; k <= 5; k++) send(h.LineA, k);
      for (int k = 2; k <= Packets; k++) send(h.LineB, k);
      h.wait_cycles(LagCycles / 2);
      h.check_records(0);
      if (hfh_top_stat(Channel, StatRefused) != PerPacket)
        fail($sformatf(
             "the model refused %0d messages of packet 5, not %0d",
             hfh_top_stat(
                 Channel, StatRefused
             ),
             PerPacket
             ));
      expect_register(h.channel_base(Channel) + h.ChannelCellsUsed, 2 * PerPacket * 2,
                      "CELLS_USED with packets 3 and 4 held");
      expect_register(h.channel_base(Channel) + h.ChannelRefused, PerPacket,
                      "REFUSED with packet 5 refused at its third message");
      for (int k = 6; k <= Packets; k++) send(h.LineA, k);
      h.wait_quiet();

      // every packet reaches the ring whole, packet 5 from line B
      h.check_records(1);
      h.check_stats(Channel);
      h.check_port(0);
      h.check_port(1);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
