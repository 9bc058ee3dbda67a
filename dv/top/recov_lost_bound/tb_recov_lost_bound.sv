module tb_recov_lost_bound;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Blocked = 24;
  localparam int Fresh = 2;
  localparam int FreshBase = 40;
  localparam int Rings = 4;
  localparam int Window = 1;
  // The timeout must outlast the wait for an answer. A request record is covered by a writeback
  // within two write latencies and the writeback lands a write latency later, about 1,000 cycles
  // with the host model's 336 at most, and once the heads are released the 24 whole answers
  // share the recovery stream at 16 bytes per cycle, up to 24 x 5,376 bytes of credit or 8,064
  // cycles. A timeout of N ticks can expire N - 1 tick periods after its request, so 30 ticks
  // allow at least 9,280 cycles.
  localparam int Timeout = 30;
  localparam int Tick = 320;
  localparam int LostTimeouts = 40;
  localparam int FreshLimit = 40 * Tick;
  localparam longint HeadFirst = 11;
  localparam longint HeadLast = 70;
  localparam longint LastPosition = 90;
  localparam longint FreshGapFirst = 11;
  localparam longint FreshGapLast = 15;
  localparam longint FreshLast = 20;
  localparam int LostPerChannel = 3;

  hfh_tb_recov r ();

  bit release_heads = 0;

  // positions lost on both lines behind the head gap of a blocked channel
  function automatic bit lost_behind(input longint position);
    return position == 76 || position == 81 || position == 86;
  endfunction

  function automatic bit blocked(input int channel);
    return channel < Blocked;
  endfunction

  // A head gap gets one message per answer, so its range changes and it is asked again without
  // becoming lost. The gaps behind it are never answered and become lost after one timeout.
  task automatic serve();
    int answered = 0;
    forever begin
      @(posedge h.clk);
      while (answered < r.server.requests.size()) begin
        request_t request = r.server.requests[answered];
        if (!blocked(request.channel)) r.server.answer(answered, h.cycle + 100);
        else if (request.first <= HeadLast) begin
          r.server.answer_limit = release_heads ? 0 : 1;
          r.server.answer(answered, h.cycle + 100);
          r.server.answer_limit = 0;
        end
        answered++;
      end
    end
  endtask

  initial
    if (h.selected("recov_lost_bound")) begin
      automatic int seed;
      automatic int fresh_requests = 0;
      automatic longint fresh_sent;
      recovery_counts_t totals;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 3_000_000;
      r.bring_up(1);

      h.set_profile_mold(FeedProfile);
      for (int ring = 0; ring < Rings; ring++) h.set_ring(ring, 16, 0, 1, 0, 0);
      r.request_ring();
      for (int c = 0; c < Blocked; c++) begin
        r.set_channel(c, c % 2, h.ArbAb, h.RecoverRequest, Window, Timeout, 0);
        void'(r.feed.open_session(c, 64'h4c4f_5354_0000_0000 | longint'(c), 16'h0));
        r.subscribe(c % Rings, c, h.UrgentGap);
        r.monitor.gaps_allowed[c] = 1;
      end
      for (int f = 0; f < Fresh; f++) begin
        automatic int c = FreshBase + f;
        r.set_channel(c, f % 2, h.ArbAb, h.RecoverRequest, Window, 20, 3);
        void'(r.feed.open_session(c, 64'h4652_5348_0000_0000 | longint'(c), 16'h0));
        r.subscribe(c % Rings, c, h.UrgentGap);
      end
      h.enable_ports(4'b1111);
      fork
        serve();
      join_none

      // A long head gap and three single lost positions behind it on every blocked channel. The
      // head is lost on both lines but published, so the server has its messages to answer with.
      for (int c = 0; c < Blocked; c++) begin
        r.send_range(c, 1, HeadLast, HeadFirst, HeadLast);
        for (longint s = HeadLast + 1; s <= LastPosition; s++)
        r.send(c, s, 1, !lost_behind(s), !lost_behind(s));
      end
      r.recovery_counts(totals);
      while (totals.timeouts < LostTimeouts) begin
        if (h.cycle > 400 * Tick)
          fail($sformatf(
               "%0d requests timed out by cycle %0d, expected %0d lost gaps behind the heads",
               totals.timeouts,
               h.cycle,
               LostTimeouts
               ));
        h.wait_cycles(Tick);
        r.recovery_counts(totals);
      end
      $display("recov_lost_bound: %0d requests, %0d timed out at cycle %0d", totals.requests,
               totals.timeouts, h.cycle);

      // a new gap on a channel of each lane must still be asked for while the heads wait
      fresh_sent = h.cycle;
      for (int f = 0; f < Fresh; f++)
      r.send_range(FreshBase + f, 1, FreshLast, FreshGapFirst, FreshGapLast);
      while (fresh_requests < Fresh) begin
        fresh_requests = 0;
        foreach (r.server.requests[i]) if (!blocked(r.server.requests[i].channel)) fresh_requests++;
        if (h.cycle > fresh_sent + FreshLimit) begin
          r.recovery_counts(totals);
          fail($sformatf(
               "%0d of %0d new gaps asked for within %0d cycles, with %0d requests of gaps behind the heads timed out",
               fresh_requests,
               Fresh,
               FreshLimit,
               totals.timeouts
               ));
        end
        @(posedge h.clk);
      end
      for (int f = 0; f < Fresh; f++)
      r.wait_position((FreshBase + f) % Rings, FreshBase + f, FreshLast + 1, FreshLimit, "new gap");

      // the heads are then answered whole, and each lost gap is named when it reaches the head
      release_heads = 1;
      for (int c = 0; c < Blocked; c++)
      r.wait_position(c % Rings, c, LastPosition + 1, 400 * Tick, "lost behind the head");
      r.wait_idle();
      for (int c = 0; c < Blocked; c++) begin
        channel_counts_t counts;
        int records;
        r.channel_counts(c, counts);
        records = r.monitor.gap_records[c%Rings][c];
        if (counts.lost != LostPerChannel || records != LostPerChannel) begin
          r.show_channel(c);
          fail($sformatf(
               "channel %0d LOST %0d with %0d GAP records, expected %0d",
               c,
               counts.lost,
               records,
               LostPerChannel
               ));
        end
        r.expect_settled(c, "lost behind the head");
      end
      for (int i = 0; i < r.monitor.gap_first.size(); i++)
      if (r.monitor.gap_first[i] != r.monitor.gap_last[i] || !lost_behind(r.monitor.gap_first[i]))
        fail($sformatf(
             "channel %0d GAP record for [%0d, %0d]",
             r.monitor.gap_channel[i],
             r.monitor.gap_first[i],
             r.monitor.gap_last[i]
             ));
      for (int f = 0; f < Fresh; f++) begin
        r.expect_counts((FreshBase + f) % Rings, FreshBase + f, FreshLast,
                        FreshGapLast - FreshGapFirst + 1, 0, "new gap");
        r.expect_settled(FreshBase + f, "new gap");
      end
      r.finish();
    end

endmodule
