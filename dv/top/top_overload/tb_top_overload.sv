module tb_top_overload;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int HotChannel = 0;
  localparam int HotRings = 4;
  localparam int QuietChannels = 4;
  localparam int MessageBytes = 24;
  localparam int FrameMessages = 59;
  localparam int OverloadCycles = 40_000;
  localparam int TailMessages = 4;
  localparam int MinRate = 1024;
  localparam int WriteLimitBursts = 64;
  localparam int GlobalWriteLimit = 'h070;
  localparam int RateErrorBit = 5;
  localparam logic [1:0] RespSlverr = 2'b10;

  longint next_sequence[1+QuietChannels];
  longint before_matched[HotRings];

  function automatic int unsigned group_of(input int channel);
    return h.ip($sformatf("239.9.0.%0d", channel));
  endfunction

  // quiet channel q is on port 1 (lane 0) or port 2 (lane 1) and alone in ring 4 + q
  function automatic int quiet_port(input int q);
    return q % 2 == 0 ? 1 : 2;
  endfunction

  function automatic int quiet_channel(input int q);
    return HotChannel + 1 + q;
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
                     37000 + channel
                     ), idle);
    next_sequence[channel] += count;
  endtask

  // a MIN_RATE that would break the rate rule is refused and changes nothing
  task automatic refused_rate();
    logic [31:0] data;
    logic [ 1:0] resp;
    h.reg_access(1, h.ring_base(HotRings) + h.RingMinRate, 32'd16384, data, resp);
    if (resp != RespSlverr) fail($sformatf("MIN_RATE beyond the rate rule answered %0d", resp));
    h.reg_read(h.GlobalErrorStatus, data);
    if (!data[RateErrorBit]) fail($sformatf("ERROR_STATUS %h without RATE", data));
    h.reg_expect(h.ring_base(HotRings) + h.RingMinRate, MinRate, "refused MIN_RATE");
    h.reg_write(h.GlobalErrorStatus, data);
  endtask

  initial
    if (h.selected("top_overload")) begin
      automatic int seed;
      automatic longint start_cycle;
      automatic longint overload_cycles;
      automatic longint bytes_written = 0;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 500_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      h.reg_write(GlobalWriteLimit, WriteLimitBursts | (512 << 16));
      for (int r = 0; r < HotRings + QuietChannels; r++) h.set_ring(r, 16);
      for (int r = HotRings; r < HotRings + QuietChannels; r++)
      h.reg_write(h.ring_base(r) + h.RingMinRate, MinRate);
      refused_rate();

      // one line of minimum messages multicast to four rings that may shed load
      h.map_group(0, group_of(HotChannel), 37000 + HotChannel, HotChannel, h.LineA);
      h.set_channel(HotChannel, Profile, h.ArbAOnly, 2000, h.RecoverNone, 3, 16, 128);
      for (int r = 0; r < HotRings; r++) begin
        h.subscribe(r, HotChannel, 1, 0);
        h.relax_ring(r);
      end
      hfh_top_session(HotChannel, 64'h4f56_4552_0000_0000, 16'h0);
      next_sequence[HotChannel] = 1;
      for (int q = 0; q < QuietChannels; q++) begin
        automatic int channel = quiet_channel(q);
        h.map_group(quiet_port(q), group_of(channel), 37000 + channel, channel, h.LineA);
        h.set_channel(channel, Profile, h.ArbAOnly, 2000, h.RecoverNone, 3, 16, 128);
        h.subscribe(HotRings + q, channel, 1, h.UrgentGap);
        hfh_top_session(channel, 64'h4f56_4552_0000_0000 | longint'(channel), 16'h0);
        next_sequence[channel] = 1;
      end
      h.enable_ports(4'b0111);

      // the hot line at line rate, each quiet channel well inside its guaranteed rate
      start_cycle = h.cycle;
      while (h.cycle < start_cycle + OverloadCycles) begin
        if (h.mac[0].queue.size() < 3) send(0, HotChannel, FrameMessages, MessageBytes);
        if (h.cycle % 260 == 0)
          for (int q = 0; q < QuietChannels; q++)
          send(quiet_port(q), quiet_channel(q), $urandom_range(1, 4), $urandom_range(40, 100));
        @(posedge h.clk);
      end
      h.wait_quiet();
      overload_cycles = h.cycle - start_cycle;
      h.show_counts(1 + QuietChannels, 3);
      h.check_records(0);

      // a last packet after the overload is delivered whole behind the GAP record of any drop
      for (int r = 0; r < HotRings; r++) begin
        before_matched[r] = hfh_top_records_matched(r);
        h.show_ring(r);
      end
      send(0, HotChannel, TailMessages, MessageBytes, 200);
      h.wait_macs();
      h.wait_cycles(2000);
      h.wait_quiet();
      h.check_records(0);
      for (int r = 0; r < HotRings; r++) h.show_ring(r);
      for (int r = 0; r < HotRings; r++)
      if (hfh_top_records_matched(r) - before_matched[r] != TailMessages)
        fail($sformatf(
             "ring %0d matched %0d of the %0d last messages",
             r,
             hfh_top_records_matched(
                 r
             ) - before_matched[r],
             TailMessages
             ));

      h.check_records(1);
      h.check_stats(HotChannel);
      for (int q = 0; q < QuietChannels; q++) h.check_stats(quiet_channel(q));
      for (int p = 0; p < 3; p++) h.check_port(p);
      for (int r = 0; r < HotRings + QuietChannels; r++) begin
        logic [31:0] drops;
        logic [31:0] bytes;
        h.check_ring(r);
        h.reg_read(h.ring_base(r) + h.RingDrops, drops);
        h.reg_read(h.ring_base(r) + h.RingBytes, bytes);
        bytes_written += bytes;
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
          fail($sformatf("ring %0d beside the overload dropped %0d items", r, drops));
        $display("ring %0d: %0d records matched, %0d drops, %0d delivery GAP records", r,
                 hfh_top_records_matched(r), drops, hfh_top_delivery_gaps(r));
      end
      $display(
          "top_overload: %0d record bytes in %0d cycles (%0.2f per cycle) with WRITE_LIMIT at %0d bursts",
          bytes_written, overload_cycles, real'(bytes_written) / real'(overload_cycles),
          WriteLimitBursts);
      h.finish();
    end

endmodule
