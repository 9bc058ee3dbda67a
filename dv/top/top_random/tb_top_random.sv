module tb_top_random;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Channels = 48;
  localparam int Rings = 16;
  localparam int MessageProfile = 2;
  localparam int PacketProfile = 3;
  localparam int UdpBase = 37000;
  localparam int PacedPackets = 300;
  localparam int BurstPackets = 100;
  localparam int LossPercent = 5;
  localparam int ErrorPermille = 15;

  longint next_sequence[Channels];
  bit started[Channels];
  int mac_errors = 0;
  int lost_copies = 0;

  function automatic int arbitration_of(input int channel);
    return channel % 8 == 5 ? h.ArbAOnly : channel % 8 == 6 ? h.ArbBOnly : h.ArbAb;
  endfunction

  function automatic int profile_of(input int channel);
    return channel % 3 == 0 ? PacketProfile : MessageProfile;
  endfunction

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.9.%0d.%0d", line, channel));
  endfunction

  function automatic int length_draw(input bit short_only);
    if (short_only) return 24;
    case ($urandom_range(
        9
    ))
      0: return $urandom_range(200, 600);
      1, 2: return $urandom_range(60, 200);
      default: return $urandom_range(24, 60);
    endcase
  endfunction

  // one packet of a channel of the pair on both lines, each line with its own idle
  task automatic offer(input int pair, input bit back_to_back);
    int c = 2 * $urandom_range(Channels / 2 - 1) + pair;
    int count = $urandom_range(1, 8);
    int lengths[8];
    bit lost[2] = '{0, 0};
    bit mac_error[2] = '{0, 0};
    bit both_lines = arbitration_of(c) == h.ArbAb;
    for (int i = 0; i < 8; i++) lengths[i] = length_draw(back_to_back);

    // loss and errors on one line only, and only where the other line carries the packet
    if (both_lines && started[c]) begin
      automatic int line = $urandom_range(1);
      if ($urandom_range(99) < LossPercent) lost[line] = 1;
      else if ($urandom_range(999) < ErrorPermille) mac_error[line] = 1;
    end

    for (int line = 0; line < 2; line++) begin
      automatic int port = 2 * pair + line;
      automatic int frame;
      hfh_top_build_begin(port, c, line, profile_of(c), next_sequence[c]);
      for (int i = 0; i < count; i++)
      if (hfh_top_build_message(lengths[i]) == 0) fail("message does not fit");
      frame = hfh_top_build_end(group_of(c, line), UdpBase + c, $urandom_range(7) == 0 ? 42 : 0);
      if (lost[line]) begin
        lost_copies++;
        continue;
      end
      if (mac_error[line]) mac_errors++;
      h.mac[port].push(frame, back_to_back ? 0 : $urandom_range(20, 500), mac_error[line]);
    end
    next_sequence[c] += profile_of(c) == PacketProfile ? 1 : count;
    started[c] = 1;
  endtask

  // keeps every MAC queue a few frames deep until each pair has offered its packets
  task automatic run(input int packets, input bit burst_pair0);
    int offered[2] = '{0, 0};
    while (offered[0] < packets || offered[1] < packets) begin
      for (int pair = 0; pair < 2; pair++)
      if (offered[pair] < packets && h.mac[2*pair].queue.size() < 3 &&
          h.mac[2*pair+1].queue.size() < 3) begin
        offer(pair, burst_pair0 && pair == 0);
        offered[pair]++;
      end
      @(posedge h.clk);
    end
    h.wait_macs();
  endtask

  initial
    if (h.selected("top_random")) begin
      automatic int seed;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 2_000_000;
      hfh_top_reset();
      hfh_top_shadow(0);
      h.host.aw_ready_percent = 75;
      h.host.w_ready_percent = 80;
      h.host.jitter = 400;
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(MessageProfile);
      h.set_profile(PacketProfile, 20, 0, 10, 10, 8, 1, 18, 2, 1, 0, 2, 1, 2, 1, 1);
      for (int r = 0; r < Rings; r++) h.set_ring(r, 16, r % 2);

      // even channels on ports 0 and 1, odd channels on ports 2 and 3
      for (int c = 0; c < Channels; c++) begin
        automatic int pair = c % 2;
        h.map_group(2 * pair, group_of(c, 0), UdpBase + c, c, h.LineA);
        h.map_group(2 * pair + 1, group_of(c, 1), UdpBase + c, c, h.LineB);
        h.set_channel(c, profile_of(c), arbitration_of(c), 2000, h.RecoverNone, 3, 16, 128);
        h.subscribe(c % Rings, c, 1 + $urandom_range(7), $urandom_range(1) ? h.UrgentGap : 0);
        if (c % 4 == 1) h.subscribe((5 * c + 7) % Rings, c, 1 + $urandom_range(7), 0);
        hfh_top_session(c, 64'h5241_4e44_0000_0000 | longint'(c), 16'h4142);
        next_sequence[c] = 1 + 100_000 * longint'(c);
        started[c] = 0;
      end
      h.enable_ports(4'b1111);

      // paced traffic, then pair 0 back to back at line rate, then paced again
      run(PacedPackets, 0);
      run(BurstPackets, 1);
      run(PacedPackets, 0);
      h.wait_quiet();

      h.check_records(1);
      for (int c = 0; c < Channels; c++) h.check_stats(c);
      for (int p = 0; p < Ports; p++) h.check_port(p);
      for (int r = 0; r < Rings; r++) begin
        h.check_ring(r);
        if (hfh_top_records_matched(r) == 0) fail($sformatf("ring %0d received nothing", r));
      end
      if (mac_errors == 0 || lost_copies == 0) fail("the traffic holds no loss or no MAC error");
      $display("%0d copies lost on one line, %0d MAC errors, %0d near ties from the other line",
               lost_copies, mac_errors, hfh_top_swaps());
      h.finish();
    end

endmodule
