module tb_gap_exhaust;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int NumCellsTotal = HFH_CFG.num_cells;
  localparam int Profile = 3;
  localparam int Ring = 9;
  localparam int CapChannel = 40;
  localparam int PoolChannels = 4;
  localparam int FirstPool = 41;
  localparam int BigLength = 1024;
  localparam int BigCells = BigLength / 64;
  localparam int EarlyMessages = 300;
  localparam int LateMessages = 200;

  // pool channel k is fed on port k only, lines A and B alternating
  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.6.%0d.%0d", line, channel));
  endfunction

  function automatic int port_of(input int k);
    return k;
  endfunction

  task automatic send(input int port, input int channel, input int line, input longint first,
                      input int count, input int length, input int idle = 12);
    h.mac[port].push(
        h.packet(
        port, channel, line, Profile, first, count, length, group_of(channel, line), 36000 + channel
        ), idle);
  endtask

  task automatic both(input int channel, input longint first, input int count, input int length);
    send(0, channel, h.LineA, first, count, length);
    send(1, channel, h.LineB, first, count, length);
  endtask

  task automatic expect_register(input int address, input int value, input string what);
    logic [31:0] data;
    h.reg_read(address, data);
    if (int'(data) != value) fail($sformatf("%s reads %0d, expected %0d", what, data, value));
    $display("%s: %0d", what, data);
  endtask

  // ingress never waits for the buffer
  bit watch_ready = 0;
  longint ready_low = 0;
  always @(posedge h.clk)
    if (watch_ready)
      for (int p = 0; p < Ports; p++) if (h.mac_tready[p] !== 1'b1) ready_low++;

  initial
    if (h.selected("gap_exhaust")) begin
      automatic int seed;
      automatic int pool_cells;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 900_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      h.set_ring(Ring, 20);
      h.map_group(0, group_of(CapChannel, 0), 36000 + CapChannel, CapChannel, h.LineA);
      h.map_group(1, group_of(CapChannel, 1), 36000 + CapChannel, CapChannel, h.LineB);
      h.set_channel(CapChannel, Profile, h.ArbAb, 40, h.RecoverNone, 3, 1, 1);
      h.subscribe(Ring, CapChannel, 1, h.UrgentGap);
      hfh_top_session(CapChannel, 64'h4341_5000_0000_0028, 16'h0);
      for (int k = 0; k < PoolChannels; k++) begin
        automatic int channel = FirstPool + k;
        automatic int line = k % 2;
        h.map_group(port_of(k), group_of(channel, line), 36000 + channel, channel, line);
        h.set_channel(channel, Profile, h.ArbAb, 250, h.RecoverNone, 3, 0, 1024);
        h.subscribe(Ring, channel, 1, h.UrgentGap);
        hfh_top_session(channel, 64'h504f_4f4c_0000_0000 | longint'(channel), 16'h0);
      end
      h.enable_ports(4'b1111);
      watch_ready = 1;

      // one channel filled to its reserve plus cap, 16 and 16 cells of 40-byte messages, with
      // line B far enough behind that each of its packets meets the closed packet of line A
      both(CapChannel, 1, 4, 40);
      h.wait_macs();
      h.wait_cycles(500);
      h.mac[1].wire_free = (h.cycle + 200) * 625;
      for (longint s = 6; s <= 60; s += 5) both(CapChannel, s, 5, 40);
      h.wait_macs();
      h.wait_cycles(500);
      expect_register(h.channel_base(CapChannel) + h.ChannelCellsUsed, 32,
                      "CELLS_USED at reserve plus cap");
      h.check_records(0);
      $display("model REFUSED of channel %0d: %0d", CapChannel, hfh_top_stat(
               CapChannel, StatRefused));
      expect_register(h.channel_base(CapChannel) + h.ChannelRefused, 2 * (60 - 37),
                      "REFUSED of both lines above reserve plus cap");

      // the refused tail becomes a gap once a later message opens it
      h.wait_cycles(45 * 320);
      both(CapChannel, 61, 5, 40);
      h.wait_cycles(45 * 320);
      both(CapChannel, 66, 5, 40);
      h.wait_quiet();
      expect_register(h.channel_base(CapChannel) + h.ChannelCellsUsed, 0,
                      "CELLS_USED after drains");

      // three channels take most of the pool, one above the other's gap each
      for (int k = 0; k < PoolChannels; k++) send(port_of(k), FirstPool + k, k % 2, 1, 1, 64);
      h.wait_macs();
      h.wait_cycles(500);
      for (int i = 0; i < EarlyMessages; i++)
      for (int k = 0; k < PoolChannels - 1; k++)
      send(port_of(k), FirstPool + k, k % 2, 3 + i, 1, BigLength);
      h.wait_macs();
      h.wait_cycles(500);

      // the fourth channel runs into the total
      pool_cells = NumCellsTotal - 16 - (PoolChannels - 1) * EarlyMessages * BigCells;
      for (int i = 0; i < LateMessages; i++)
      send(port_of(PoolChannels - 1), FirstPool + PoolChannels - 1, 1, 3 + i, 1, BigLength);
      h.wait_macs();
      h.wait_cycles(500);
      expect_register(h.GlobalCommittedCells, NumCellsTotal, "COMMITTED_CELLS at the total");
      expect_register(h.channel_base(FirstPool + PoolChannels - 1) + h.ChannelCellsUsed,
                      pool_cells / BigCells * BigCells, "CELLS_USED of the channel at the total");
      expect_register(h.channel_base(FirstPool + PoolChannels - 1) + h.ChannelRefused,
                      LateMessages - pool_cells / BigCells, "REFUSED at the total");

      // below its cap but above the total, refused
      send(0, FirstPool, 0, 3 + EarlyMessages, 1, BigLength);
      h.wait_macs();
      h.wait_cycles(200);
      expect_register(h.channel_base(FirstPool) + h.ChannelRefused, 1, "REFUSED below the cap");

      // within its reservation a channel is granted even with the pool at the total
      both(CapChannel, 72, 3, 40);
      h.wait_macs();
      h.wait_cycles(200);
      expect_register(h.channel_base(CapChannel) + h.ChannelCellsUsed, 3,
                      "CELLS_USED within the reservation at the total");
      watch_ready = 0;
      if (ready_low != 0) fail($sformatf("MAC ready was low in %0d port cycles", ready_low));

      // every window runs out, the held runs drain and the tails end in GAP records
      h.wait_cycles(260 * 320);
      for (int k = 0; k < PoolChannels; k++)
      send(port_of(k), FirstPool + k, k % 2, 3 + EarlyMessages + 10, 1, 64);
      both(CapChannel, 80, 2, 40);
      h.wait_cycles(260 * 320);
      h.wait_quiet();

      h.check_records(1);
      h.check_stats(CapChannel);
      for (int k = 0; k < PoolChannels; k++) h.check_stats(FirstPool + k);
      for (int p = 0; p < Ports; p++) h.check_port(p);
      h.check_ring(Ring);
      expect_register(h.GlobalCommittedCells, 16, "COMMITTED_CELLS after the drains");
      h.finish();
    end

endmodule
