module tb_top_urgent_overload;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int Rings = 16;
  localparam int HotRings = 2;
  localparam int HotChannels = 2;
  localparam int QuietChannels = Rings - HotRings;
  localparam int MessageBytes = 24;
  localparam int FrameMessages = 59;
  localparam int OverloadCycles = 40_000;
  localparam int TailMessages = 4;
  localparam int MinRate = 640;
  localparam int UrgentRate = 256;
  localparam int WriteLimitBursts = 64;
  localparam int GlobalUrgentRate = 'h020;
  localparam int GlobalRateSum = 'h024;
  localparam int GlobalWriteLimit = 'h070;

  longint next_sequence[HotChannels+QuietChannels];
  longint before_matched[HotRings];
  longint quiet_bytes[QuietChannels];

  function automatic int unsigned group_of(input int channel);
    return h.ip($sformatf("239.10.0.%0d", channel));
  endfunction

  // hot channel 0 on port 0 (lane 0) and 1 on port 2 (lane 1), both in rings 0 and 1
  function automatic int hot_port(input int channel);
    return 2 * channel;
  endfunction

  // quiet channel 2 + q is alone in ring 2 + q, on port 1 or port 3
  function automatic int quiet_port(input int q);
    return q % 2 == 0 ? 1 : 3;
  endfunction

  task automatic send(input int port, input int channel, input int count, input int length,
                      input int idle = 0);
    h.mac[port].push(h.packet(
                     port,
                     channel,
                     h.LineA,
                     Profile,
                     next_sequence[channel],
                     count,
                     length,
                     group_of(
                         channel
                     ),
                     38000 + channel
                     ), idle);
    next_sequence[channel] += count;
  endtask

  initial
    if (h.selected("top_urgent_overload")) begin
      automatic int seed;
      automatic longint start_cycle;
      automatic longint overload_cycles;
      logic [31:0] rate_sum;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 500_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      h.reg_write(GlobalWriteLimit, WriteLimitBursts | (512 << 16));
      h.reg_write(GlobalUrgentRate, UrgentRate);
      for (int r = 0; r < Rings; r++) h.set_ring(r, 16);
      for (int r = HotRings; r < Rings; r++) h.reg_write(h.ring_base(r) + h.RingMinRate, MinRate);
      h.reg_read(GlobalRateSum, rate_sum);
      if (rate_sum != QuietChannels * MinRate + Rings * UrgentRate)
        fail($sformatf(
             "RATE_SUM %0d, expected %0d", rate_sum, QuietChannels * MinRate + Rings * UrgentRate));

      // two lines of minimum messages into two rings that count GAP records as urgent
      for (int c = 0; c < HotChannels; c++) begin
        h.map_group(hot_port(c), group_of(c), 38000 + c, c, h.LineA);
        h.set_channel(c, Profile, h.ArbAOnly, 2000, h.RecoverNone, 3, 16, 128);
        for (int r = 0; r < HotRings; r++) h.subscribe(r, c, 1, h.UrgentGap);
        hfh_top_session(c, 64'h5552_4700_0000_0000 | longint'(c), 16'h0);
        next_sequence[c] = 1;
      end
      for (int r = 0; r < HotRings; r++) h.relax_ring(r);
      for (int q = 0; q < QuietChannels; q++) begin
        automatic int channel = HotChannels + q;
        h.map_group(quiet_port(q), group_of(channel), 38000 + channel, channel, h.LineA);
        h.set_channel(channel, Profile, h.ArbAOnly, 2000, h.RecoverNone, 3, 16, 128);
        h.subscribe(HotRings + q, channel, 1, h.UrgentGap);
        hfh_top_session(channel, 64'h5552_4700_0000_0000 | longint'(channel), 16'h0);
        next_sequence[channel] = 1;
      end
      h.enable_ports(4'b1111);

      // both hot lines and the quiet ports at line rate, the quiet rings below their minimum
      start_cycle = h.cycle;
      while (h.cycle < start_cycle + OverloadCycles) begin
        for (int c = 0; c < HotChannels; c++)
        if (h.mac[hot_port(c)].queue.size() < 3) send(hot_port(c), c, FrameMessages, MessageBytes);
        for (int port = 1; port < 4; port += 2)
        if (h.mac[port].queue.size() < 2) begin
          automatic int q = 2 * $urandom_range(QuietChannels / 2 - 1) + (port == 3);
          automatic int count = $urandom_range(1, 6);
          automatic int length = $urandom_range(60, 200);
          quiet_bytes[q] += count * (RecordHeaderBytes + ((length + 7) & ~7));
          send(port, HotChannels + q, count, length);
        end
        @(posedge h.clk);
      end
      h.wait_quiet();
      overload_cycles = h.cycle - start_cycle;
      h.show_counts(HotChannels + QuietChannels, Ports);
      h.check_records(0);

      // a last packet on each hot line is delivered whole behind the GAP record of any drop
      for (int r = 0; r < HotRings; r++) begin
        before_matched[r] = hfh_top_records_matched(r);
        h.show_ring(r);
      end
      for (int c = 0; c < HotChannels; c++) send(hot_port(c), c, TailMessages, MessageBytes, 200);
      h.wait_macs();
      h.wait_cycles(2000);
      h.wait_quiet();
      h.check_records(0);
      for (int r = 0; r < HotRings; r++) h.show_ring(r);
      for (int r = 0; r < HotRings; r++)
      if (hfh_top_records_matched(r) - before_matched[r] != HotChannels * TailMessages)
        fail($sformatf(
             "ring %0d matched %0d of the %0d last messages",
             r,
             hfh_top_records_matched(
                 r
             ) - before_matched[r],
             HotChannels * TailMessages
             ));

      h.check_records(1);
      for (int c = 0; c < HotChannels + QuietChannels; c++) h.check_stats(c);
      for (int p = 0; p < Ports; p++) h.check_port(p);
      for (int r = 0; r < Rings; r++) begin
        logic [31:0] drops;
        h.check_ring(r);
        h.reg_read(h.ring_base(r) + h.RingDrops, drops);
        if (r < HotRings && (drops == 0 || hfh_top_delivery_gaps(r) == 0))
          fail($sformatf(
               "overloaded ring %0d dropped %0d items with %0d GAP records",
               r,
               drops,
               hfh_top_delivery_gaps(
                   r
               )
               ));
        if (r >= HotRings && drops != 0)
          fail($sformatf("ring %0d below its minimum rate dropped %0d items", r, drops));
        if (r < HotRings)
          $display(
              "ring %0d: %0d records matched, %0d drops, %0d urgent GAP records",
              r,
              hfh_top_records_matched(
                  r
              ),
              drops,
              hfh_top_delivery_gaps(
                  r
              )
          );
        else
          $display(
              "ring %0d: %0d records matched, offered %0d bytes per tick against MIN_RATE %0d",
              r,
              hfh_top_records_matched(
                  r
              ),
              quiet_bytes[r-HotRings] * 320 / overload_cycles,
              MinRate
          );
      end
      h.finish();
    end

endmodule
