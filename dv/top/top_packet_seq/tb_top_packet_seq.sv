module tb_top_packet_seq;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 3;
  localparam int Ring = 9;
  localparam int Channels = 3;
  localparam int FirstChannel = 50;
  localparam int Packets = 150;
  localparam int UdpBase = 36000;
  localparam int LossPercent = 10;
  localparam int ErrorPercent = 4;

  typedef struct {
    int count;
    int length[8];
    bit lost[2];
    bit mac_error;
  } packet_t;

  packet_t plan[Channels][Packets];
  int port_of[Channels][2];

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.8.%0d.%0d", line, channel));
  endfunction

  // loss on one line at a time, and a MAC error only where the other line is whole
  function automatic void draw(input int c);
    for (int k = 0; k < Packets; k++) begin
      packet_t p;
      p.count = $urandom_range(1, 8);
      for (int i = 0; i < 8; i++)
      p.length[i] = $urandom_range(3) == 0 ? $urandom_range(60, 180) : $urandom_range(24, 48);
      p.lost[0]   = 0;
      p.lost[1]   = 0;
      p.mac_error = 0;
      if (k > 0 && $urandom_range(99) < LossPercent) p.lost[$urandom_range(1)] = 1;
      else if (k > 0 && $urandom_range(99) < ErrorPercent) p.mac_error = 1;
      plan[c][k] = p;
    end
  endfunction

  task automatic send(input int c, input int line, input int k);
    int channel = FirstChannel + c;
    int port = port_of[c][line];
    int frame;
    bit mac_error = plan[c][k].mac_error && line == h.LineA;
    if (plan[c][k].lost[line]) return;
    hfh_top_build_begin(port, channel, line, Profile, 64'd1 + longint'(k));
    for (int i = 0; i < plan[c][k].count; i++)
      if (hfh_top_build_message(plan[c][k].length[i]) == 0) fail("message does not fit");
    frame = hfh_top_build_end(group_of(c, line), UdpBase + c, 0);
    h.mac[port].push(frame, $urandom_range(40, 300), mac_error);
  endtask

  initial
    if (h.selected("top_packet_seq")) begin
      automatic int seed;
      automatic int errors = 0;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 600_000;
      hfh_top_reset();
      hfh_top_shadow(0);
      h.host.aw_ready_percent = 90;
      h.host.w_ready_percent  = 90;
      h.power_on();
      h.flush_ports();

      // MoldUDP64 layout with positions counting packets
      h.set_profile(Profile, 20, 0, 10, 10, 8, 1, 18, 2, 1, 0, 2, 1, 2, 1, 1);
      h.set_ring(Ring, 16);

      // channels 50 and 51 on ports 0 and 1, channel 52 with line A on the lagging port 3
      port_of[0] = '{0, 1};
      port_of[1] = '{0, 1};
      port_of[2] = '{3, 2};
      for (int c = 0; c < Channels; c++) begin
        h.map_group(port_of[c][0], group_of(c, 0), UdpBase + c, FirstChannel + c, h.LineA);
        h.map_group(port_of[c][1], group_of(c, 1), UdpBase + c, FirstChannel + c, h.LineB);
        h.set_channel(FirstChannel + c, Profile, h.ArbAb, 2000, h.RecoverNone, 3, 16, 128);
        h.subscribe(Ring, FirstChannel + c, 2, 0);
        hfh_top_session(FirstChannel + c, 64'h5041_434b_4554_0000 | longint'(c), 16'h5053);
        draw(c);
      end
      h.enable_ports(4'b1111);
      h.mac[1].wire_free = (h.cycle + 300) * WireUnitsPerCycle;
      h.mac[3].wire_free = (h.cycle + 150) * WireUnitsPerCycle;

      for (int k = 0; k < Packets; k++)
      for (int c = 0; c < Channels; c++) begin
        send(c, h.LineA, k);
        send(c, h.LineB, k);
      end
      h.wait_quiet();

      h.check_records(1);
      for (int c = 0; c < Channels; c++) begin
        automatic int channel = FirstChannel + c;
        h.check_stats(channel);
        if (hfh_top_stat(channel, StatLost) != 0 || hfh_top_stat(channel, StatGaps) == 0)
          fail($sformatf("the model saw no filled gap or a lost one on channel %0d", channel));
        $display("channel %0d: messages %0d dup_a %0d dup_b %0d gaps %0d", channel, hfh_top_stat(
                 channel, StatMessages), hfh_top_stat(channel, StatDupA), hfh_top_stat(
                 channel, StatDupB), hfh_top_stat(channel, StatGaps));
      end
      for (int p = 0; p < Ports; p++) h.check_port(p);
      for (int p = 0; p < Ports; p++) errors += int'(hfh_top_port_drops(p, 7));
      if (errors == 0) fail("the traffic holds no MAC error");
      h.check_ring(Ring);
      h.finish();
    end

endmodule
