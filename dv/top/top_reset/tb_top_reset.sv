module tb_top_reset;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Port = 1;
  localparam int Channels = 2;
  localparam int FirstChannel = 12;
  localparam int FirstRing = 5;
  localparam int Profile = 2;
  localparam int UdpPort = 31012;

  int unsigned group[Channels];
  longint next_sequence[Channels];

  task automatic configure();
    h.set_profile_mold(Profile);
    for (int i = 0; i < Channels; i++) begin
      h.set_ring(FirstRing + i, 14, i, 1, 0, i == 0);
      h.map_group(Port, group[i], UdpPort, FirstChannel + i, h.LineB);
      h.set_channel(FirstChannel + i, Profile, h.ArbBOnly, 2000, h.RecoverNone, 3, 16, 128);
      h.subscribe(FirstRing + i, FirstChannel + i, 4, h.UrgentHeartbeat | h.UrgentGap);
      hfh_top_session(FirstChannel + i, 64'h5453_4552_0000_0000 | longint'(h.cycle), 16'h0);
      next_sequence[i] = 1;
    end
    h.enable_ports(1 << Port);
  endtask

  task automatic traffic(input int packets);
    repeat (packets) begin
      automatic int i = $urandom_range(Channels - 1);
      automatic int count = $urandom_range(1, 10);
      h.mac[Port].push(h.packet(
                       Port,
                       FirstChannel + i,
                       h.LineB,
                       Profile,
                       next_sequence[i],
                       count,
                       $urandom_range(
                           24, 160
                       ),
                       group[i],
                       UdpPort
                       ));
      next_sequence[i] += count;
    end
  endtask

  // every register read here holds its reset value
  task automatic check_reset_values();
    logic [31:0] status;
    h.reg_expect('h000, 32'h4846_0100, "ID");
    h.reg_expect('h004, 32'h0840_1040, "CONFIG");
    h.reg_expect('h008, 32'd16384, "CELLS");
    h.reg_expect(h.GlobalControl, 0, "GLOBAL.CONTROL");
    h.reg_expect(h.GlobalTickPeriod, 320, "TICK_PERIOD");
    h.reg_expect(h.GlobalCommittedCells, 0, "COMMITTED_CELLS");
    h.reg_expect(h.port_base(Port) + h.PortFrames, 0, "PORT.FRAMES");
    h.reg_expect(h.profile_base(Profile), 0, "PROFILE.HEADER");
    for (int i = 0; i < Channels; i++) begin
      h.reg_expect(h.channel_base(FirstChannel + i) + h.ChannelControl, 0, "CHANNEL.CONTROL");
      h.reg_expect(h.channel_base(FirstChannel + i) + h.ChannelState, 0, "CHANNEL.STATE");
      h.reg_expect(h.channel_base(FirstChannel + i) + h.ChannelCellsUsed, 0, "CELLS_USED");
      h.reg_expect(h.channel_base(FirstChannel + i) + h.ChannelMessages, 0, "MESSAGES");
      h.reg_expect(h.channel_base(FirstChannel + i) + h.ChannelRingMask, 0, "RING_MASK");
      h.reg_expect(h.ring_base(FirstRing + i) + h.RingControl, 0, "RING.CONTROL");
      h.reg_expect(h.ring_base(FirstRing + i) + h.RingStatus, 0, "RING.STATUS");
      h.reg_expect(h.ring_base(FirstRing + i) + h.RingSizeLog2, 12, "SIZE_LOG2");
      h.reg_expect(h.ring_base(FirstRing + i) + h.RingWeight, 1, "WEIGHT");
      h.reg_expect(h.ring_base(FirstRing + i) + h.RingPublishTimer, 1, "PUBLISH_TIMER");
      h.reg_expect(h.ring_base(FirstRing + i) + h.RingWritePointer, 0, "WRITE_POINTER");
      h.reg_expect(h.ring_base(FirstRing + i) + h.RingRecords, 0, "RING.RECORDS");
      h.reg_expect(h.ring_base(FirstRing + i) + h.RingPublishes, 0, "RING.PUBLISHES");
    end
    h.reg_expect(h.ring_base(RequestRing) + h.RingMinRate, 512, "request ring MIN_RATE");

    // the group table is empty again
    h.reg_write(h.port_base(Port) + h.GroupAddress, group[0]);
    h.reg_write(h.port_base(Port) + h.GroupUdpPort, UdpPort);
    h.reg_write(h.port_base(Port) + h.GroupCommand, 3);
    do h.reg_read(h.port_base(Port) + h.GroupStatus, status); while (status[31]);
    if (status[2:0] != 3) fail($sformatf("lookup after reset has status %0d", status[2:0]));
  endtask

  initial
    if (h.selected("top_reset")) begin
      automatic int seed;
      logic [31:0] value;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 900_000;
      group[0] = h.ip("239.5.0.12");
      group[1] = h.ip("239.5.0.13");
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      // reset in mid-traffic: what the host read before it is checked, the rest is cut
      configure();
      traffic(120);
      h.wait_cycles(3000);
      while (h.host.outstanding_bursts == 0) @(posedge h.clk);
      if (h.mac[Port].idle()) fail("the port was idle when the block was reset");
      $display("block reset at cycle %0d with %0d frames queued and %0d bursts outstanding",
               h.cycle, h.mac[Port].queue.size(), h.host.outstanding_bursts);
      h.check_records(0);
      h.block_reset(5);
      h.wait_macs();
      check_reset_values();
      h.check_port(Port);

      // traffic to the end, QUIESCE and IDLE, then a reset with an access in its first cycle
      configure();
      traffic(80);
      h.wait_quiet();
      h.check_records(1);
      h.check_port(Port);
      h.reg_write(h.GlobalControl, 3);
      do h.reg_read(h.GlobalStatus, value); while (!value[0]);
      if (!h.host.quiet()) fail("STATUS.IDLE with writes outstanding");
      h.block_reset(3, 1);
      h.reg_expect(h.GlobalQuantum, 1024, "QUANTUM written in the first cycle after reset");
      h.reg_write(h.GlobalQuantum, 512);
      check_reset_values();

      // and the block runs again
      configure();
      traffic(80);
      h.wait_quiet();
      h.check_records(1);
      for (int i = 0; i < Channels; i++) begin
        h.check_stats(FirstChannel + i);
        h.check_ring(FirstRing + i);
      end
      h.check_port(Port);
      h.finish();
    end

endmodule
