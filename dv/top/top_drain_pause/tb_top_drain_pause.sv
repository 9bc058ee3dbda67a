module tb_top_drain_pause;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 7;
  localparam int Ring = 11;
  localparam int Drained = 24;
  localparam int Live = 25;
  localparam int PerPacket = 20;
  localparam int Packets = 400;
  localparam int LivePackets = 400;
  localparam int LiveIdle = 1500;
  localparam int LagCycles = 30000;
  localparam int Window = 1000;

  int unsigned group[2][2];

  // the ring's backlog flag as lane 0's hfh_gap sees it, and the drained channel's items
  longint backlog_cycles = 0;
  longint drain_first = -1;
  longint drain_last = -1;
  longint drained_items = 0;
  bit watching = 0;

  always @(posedge h.clk)
    if (watching) begin
      automatic hfh_flit_t drained = h.dut.gen_lane[0].u_gap.drain_flit_o;
      if (h.dut.gen_lane[0].u_gap.ring_backlog_i[Ring]) backlog_cycles++;
      if (h.dut.gen_lane[0].u_gap.drain_valid_o && h.dut.gen_lane[0].u_gap.drain_ready_i &&
          drained.sop && int'(drained.item.channel) == Drained) begin
        if (drain_first < 0) drain_first = h.cycle;
        drain_last = h.cycle;
        drained_items++;
      end
    end

  function automatic int packet_of(input int channel, input int line, input longint first,
                                   input int count);
    return h.packet(
        line,
        channel,
        line,
        Profile,
        first,
        count,
        24,
        group[channel-Drained][line],
        36700 + channel
    );
  endfunction

  initial
    if (h.selected("top_drain_pause")) begin
      automatic int seed;
      automatic int live_next[2] = '{1, 1};

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 900_000;
      hfh_top_reset();
      h.host.aw_ready_percent = 10;
      h.host.w_ready_percent  = 50;
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      h.set_ring(Ring, 20);
      for (int c = 0; c < 2; c++) begin
        automatic int channel = Drained + c;
        group[c][0] = h.ip($sformatf("239.12.0.%0d", channel));
        group[c][1] = h.ip($sformatf("239.12.1.%0d", channel));
        h.map_group(0, group[c][0], 36700 + channel, channel, h.LineA);
        h.map_group(1, group[c][1], 36700 + channel, channel, h.LineB);
        h.set_channel(channel, Profile, h.ArbAb, Window, h.RecoverNone, 3, 0, 1024);
        h.subscribe(Ring, channel, 1, h.UrgentGap);
        hfh_top_session(channel, 64'h5041_5553_4500_0000 | longint'(channel), 16'h0);
      end
      h.enable_ports(4'b0011);
      watching = 1;

      // A loses packet 2 of the drained channel, so the rest waits for B, which trails by
      // LagCycles; the live channel sends on both lines all along
      h.mac[1].wire_free = (h.cycle + LagCycles) * WireUnitsPerCycle;
      for (int k = 0; k < Packets; k++) begin
        for (int line = 0; line < 2; line++) begin
          if (!(line == 0 && k == 1))
            h.mac[line].push(packet_of(Drained, line, 1 + longint'(k) * PerPacket, PerPacket), 0);
          if (k % 4 == 0) begin
            h.mac[line].push(packet_of(Live, line, live_next[line], 2), 0);
            live_next[line] += 2;
          end
        end
      end
      for (int k = 0; k < LivePackets; k++)
      for (int line = 0; line < 2; line++) begin
        h.mac[line].push(packet_of(Live, line, live_next[line], 2), LiveIdle);
        live_next[line] += 2;
      end
      h.wait_quiet();
      watching = 0;

      $display(
          "drain: %0d items of channel %0d from cycle %0d to %0d, ring %0d backlogged in %0d cycles",
          drained_items, Drained, drain_first, drain_last, Ring, backlog_cycles);
      if (drained_items < (Packets - 2) * PerPacket)
        fail($sformatf("only %0d items drained", drained_items));
      if (backlog_cycles == 0) fail("the shared ring never backlogged, so no drain paused");
      h.check_records(1);
      h.check_stats(Drained);
      h.check_stats(Live);
      h.check_port(0);
      h.check_port(1);
      h.check_ring(Ring);
      h.reg_expect(h.ring_base(Ring) + h.RingDrops, 0, "RING.DROPS of the shared ring");
      h.finish();
    end

endmodule
