module tb_recov_server_faults;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Ring = 15;
  localparam int Window = 4;
  localparam int Timeout = 10;
  localparam int Tick = 320;

  localparam int Faults = 34;
  localparam longint FaultsLast = 1_000;
  localparam int LossPercent = 10;

  hfh_tb_recov r ();

  channel_counts_t counts;

  initial
    if (h.selected("recov_server_faults")) begin
      automatic int seed;
      automatic longint lost_positions = 0;
      automatic longint sent_lost = 0;
      automatic longint stop;
      automatic int heartbeats = 0;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 2_000_000;
      r.bring_up();

      h.set_profile_mold(FeedProfile);
      h.set_ring(Ring, 18, 0, 1, 0, 0);
      r.request_ring();
      r.set_channel(Faults, 1, h.ArbAb, h.RecoverRequest, Window, Timeout, 3);
      void'(r.feed.open_session(Faults, 64'h4641_554c_0000_0000 | longint'(Faults), 16'h0));
      r.subscribe(Ring, Faults, h.UrgentGap);
      r.monitor.gaps_allowed[Faults] = 1;
      h.enable_ports(4'b1111);

      // The server drops answers, sends some past the timeout, repeats some after up to 2,000
      // cycles and spreads the rest over 200 to 2,500 cycles, so answers of different gaps
      // overtake each other. A gap may run out of retries, and then its GAP record must name
      // the exact range and LOST must count it.
      r.server.drop_percent = 20;
      r.server.late_percent = 30;
      r.server.late_cycles = (Timeout + 2) * Tick;
      r.server.duplicate_percent = 30;
      r.server.delay_min = 200;
      r.server.delay_max = 2500;
      for (longint s = 1; s <= FaultsLast; s += 5) begin
        automatic bit lost = s > 5 && $urandom_range(99) < LossPercent;
        if (lost) sent_lost += 5;
        r.send(Faults, s, 5, !lost, !lost, 40, 40);
      end

      // The feed repeats its heartbeat while idle. Positions refused for want of a fifth gap
      // stay uncovered above H until a heartbeat finds a free slot, so a single one may be
      // dropped and leave the end of the feed unnamed.
      h.wait_macs();
      stop = h.cycle + 400_000;
      while (r.monitor.next_position[Ring][Faults] <= FaultsLast && h.cycle < stop) begin
        r.send(Faults, FaultsLast + 1, 0, 1, 1);
        heartbeats++;
        h.wait_cycles(4 * Tick);
      end
      r.wait_position(Ring, Faults, FaultsLast + 1, 4 * Tick, "server faults");
      r.wait_idle(4 * (Timeout + 4) * Tick);
      r.channel_counts(Faults, counts);
      foreach (r.monitor.gap_first[i])
      if (r.monitor.gap_channel[i] == Faults)
        lost_positions += r.monitor.gap_last[i] - r.monitor.gap_first[i] + 1;
      $display(
          "server faults: %0d positions lost on both lines, %0d requests, %0d answers dropped, %0d late, %0d repeated, %0d positions in %0d GAP records, %0d closing heartbeats",
          sent_lost, r.server.channel_requests[Faults], r.server.dropped, r.server.late,
          r.server.duplicated, lost_positions, r.monitor.gap_records[Ring][Faults], heartbeats);
      if (sent_lost == 0 || r.server.dropped == 0 || r.server.late == 0 || r.server.duplicated == 0)
        fail("server faults: the run holds no loss, or the server used not every fault");

      // a position refused for want of a fifth gap is recovered or lost like one lost on both
      // lines, so the two sides are equal only when nothing was refused
      if (longint'(counts.lost) != r.monitor.gap_records[Ring][Faults] ||
          longint'(counts.messages) + lost_positions != FaultsLast ||
          longint'(counts.recovered) + lost_positions < sent_lost ||
          (counts.refused == 0 && longint'(counts.recovered) + lost_positions != sent_lost))
        fail($sformatf(
             "server faults: MESSAGES %0d RECOVERED %0d LOST %0d REFUSED %0d with %0d GAP records of %0d positions, %0d positions lost on both lines",
             counts.messages,
             counts.recovered,
             counts.lost,
             counts.refused,
             r.monitor.gap_records[Ring][Faults],
             lost_positions,
             sent_lost
             ));
      r.expect_counts(Ring, Faults, counts.messages, r.monitor.recovered[Ring][Faults], counts.lost,
                      "server faults");
      r.expect_settled(Faults, "server faults");
      r.finish();
    end

endmodule
