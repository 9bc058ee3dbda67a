module tb_top_isolation;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Channels = 24;
  localparam int Rings = 16;
  localparam int GapChannel = 0;
  localparam int StoppedRing = 5;
  localparam int GapAfter = 200;
  localparam longint GapMessages = 20_000;
  localparam int Growth = 8;
  localparam int TargetCycles = 48;

  hfh_tb_recov r ();

  int packets;
  longint last_position[Channels];

  function automatic int ring_a(input int channel);
    return channel % Rings;
  endfunction

  function automatic int ring_b(input int channel);
    return (channel + 3) % Rings;
  endfunction

  task automatic set_up(input bit fault);
    h.set_profile_mold(FeedProfile);
    for (int ring = 0; ring < Rings; ring++) h.set_ring(ring, 16, 0, 1, 0, 0);
    r.request_ring();
    // latency is compared over the pairs that neither fault touches, in both runs
    for (int c = 0; c < Channels; c++) begin
      r.set_channel(c, c % 2, h.ArbAb, h.RecoverRequest, 8, 1000, 3);
      if (r.feed.current[c] < 0)
        void'(r.feed.open_session(c, 64'h4953_4f00_0000_0000 | longint'(c), 16'h0));
      r.subscribe(ring_a(c), c, h.UrgentGap, c != GapChannel && ring_a(c) != StoppedRing);
      r.subscribe(ring_b(c), c, h.UrgentGap, c != GapChannel && ring_b(c) != StoppedRing);
      if (fault && (c == GapChannel || ring_a(c) == StoppedRing))
        r.monitor.watched[ring_a(c)][c] = 0;
      if (fault && (c == GapChannel || ring_b(c) == StoppedRing))
        r.monitor.watched[ring_b(c)][c] = 0;
    end
    h.host.consumer_stopped[StoppedRing] = fault;
    h.enable_ports(4'b1111);
  endtask

  // the same packets in both runs, except that the gap channel skips 20,000 positions
  task automatic traffic(input bit fault);
    longint position[Channels];
    for (int c = 0; c < Channels; c++) position[c] = FirstSequence;
    for (int k = 0; k < packets; k++)
      for (int c = 0; c < Channels; c++) begin
        if (fault && c == GapChannel && position[c] == FirstSequence + GapAfter)
          position[c] += GapMessages;
        r.send(c, position[c], 4, 1, 1, 160, 160);
        position[c] += 4;
      end
    h.wait_macs();
    for (int c = 0; c < Channels; c++) begin
      r.send(c, position[c], 0, 1, 1);
      last_position[c] = position[c];
    end
  endtask

  task automatic wait_measured(input bit fault);
    for (int c = 0; c < Channels; c++) begin
      if (fault && c == GapChannel) continue;
      if (!(fault && ring_a(c) == StoppedRing))
        r.wait_position(ring_a(c), c, last_position[c], 400_000, "top_isolation");
      if (!(fault && ring_b(c) == StoppedRing))
        r.wait_position(ring_b(c), c, last_position[c], 400_000, "top_isolation");
    end
  endtask

  initial
    if (h.selected("top_isolation")) begin
      automatic int seed;
      automatic longint base_p50;
      automatic longint base_p999;
      automatic longint fault_p50;
      automatic longint fault_p999;
      automatic int base_count;
      logic [31:0] state;
      channel_counts_t counts;
      hfh_tb_stage_pkg::spread_t base_stage[hfh_tb_stage_pkg::Stages+2];
      int trace_faults = 0;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("packets=%d", packets)) packets = 300;
      void'($urandom(seed));
      h.watchdog_limit = 6_000_000;
      r.bring_up(1);

      // baseline without either fault
      hfh_tb_stage_pkg::start();
      set_up(0);
      traffic(0);
      wait_measured(0);
      base_p50   = r.monitor.percentile(500);
      base_p999  = r.monitor.percentile(999);
      base_count = r.monitor.latency.size();
      hfh_tb_stage_pkg::report("top_isolation baseline");
      for (int i = 0; i <= hfh_tb_stage_pkg::Stages + 1; i++)
      base_stage[i] = hfh_tb_stage_pkg::spread[i];
      trace_faults += hfh_tb_stage_pkg::errors + hfh_tb_stage_pkg::untraced;
      hfh_tb_stage_pkg::enabled = 0;
      $display("top_isolation: baseline of %0d records, p50 %0d p99.9 %0d cycles", base_count,
               base_p50, base_p999);

      // the same run with the gap and the stopped ring, after the host has returned every
      // read pointer, because the register block refuses them once the rings are disabled
      r.wait_idle();
      h.block_reset(16);
      h.flush_ports();
      r.monitor.restart();
      r.server.reset_contexts();
      r.server.flush(h.cycle);
      hfh_tb_stage_pkg::start();
      set_up(1);
      traffic(1);
      wait_measured(1);
      fault_p50  = r.monitor.percentile(500);
      fault_p999 = r.monitor.percentile(999);
      hfh_tb_stage_pkg::report("top_isolation with the faults");
      trace_faults += hfh_tb_stage_pkg::errors + hfh_tb_stage_pkg::untraced;
      hfh_tb_stage_pkg::enabled = 0;
      for (int i = 0; i <= hfh_tb_stage_pkg::Stages + 1; i++)
      $display(
          "top_isolation: %-18s p99.9 %0d without the faults, %0d with them",
          hfh_tb_stage_pkg::stage_name(
              i
          ),
          base_stage[i].p999,
          hfh_tb_stage_pkg::spread[i].p999
      );

      // the gap is still open and the channel holds what came after it
      h.reg_read(h.channel_base(GapChannel) + h.ChannelState, state);
      if (state[6:4] == 0) fail("the gap channel has no open gap");
      r.channel_counts(GapChannel, counts);
      for (int c = 0; c < Channels; c++) begin
        automatic channel_counts_t other;
        if (c == GapChannel) continue;
        r.channel_counts(c, other);
        if (other.refused != 0 || other.lost != 0 || other.gaps != 0)
          fail($sformatf(
               "channel %0d REFUSED %0d LOST %0d GAPS %0d beside the fault",
               c,
               other.refused,
               other.lost,
               other.gaps
               ));
      end
      $display(
          "top_isolation: %0d messages per channel, latency of %0d records without the fault p50 %0d p99.9 %0d, of %0d records with it p50 %0d p99.9 %0d cycles",
          4 * packets, base_count, base_p50, base_p999, r.monitor.latency.size(), fault_p50,
          fault_p999);
      $display("top_isolation: gap channel REFUSED %0d, %0d requests withheld", counts.refused,
               r.server.requests.size());
      if (trace_faults > 0) fail("the stage monitor could not trace every measured record");
      if (base_count == 0 || r.monitor.latency.size() == 0) fail("no record was measured");
      if (base_p999 > TargetCycles)
        miss("latency", $sformatf(
             "p99.9 latency of the baseline is %0d cycles, above %0d", base_p999, TargetCycles));
      if (fault_p999 > base_p999 + Growth)
        miss("latency-growth", $sformatf(
             "p99.9 latency grew from %0d to %0d cycles, more than %0d",
             base_p999,
             fault_p999,
             Growth
             ));
      r.finish();
    end

endmodule
