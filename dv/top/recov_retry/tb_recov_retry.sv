module tb_recov_retry;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Ring = 3;
  localparam int Window = 4;
  localparam int Tick = 320;

  hfh_tb_recov r ();

  recovery_counts_t before_case;
  recovery_counts_t after_case;
  channel_counts_t  counts;

  // made times of two requests, apart by the request timeout within one tick either way
  function automatic void expect_timeout(input int earlier, input int later, input int ticks,
                                         input string what);
    longint apart = r.server.requests[later].made - r.server.requests[earlier].made;
    longint low = time_of((ticks - 1) * Tick) - time_of(0);
    longint high = time_of((ticks + 1) * Tick + 64) - time_of(0);
    if (apart < low || apart > high)
      fail($sformatf(
           "%s: requests %0d and %0d made %0d ns apart, expected %0d to %0d",
           what,
           earlier,
           later,
           apart,
           low,
           high
           ));
    if (r.server.requests[later].context_id != r.server.requests[earlier].context_id)
      fail($sformatf(
           "%s: the retry moved from context %0d to %0d",
           what,
           r.server.requests[earlier].context_id,
           r.server.requests[later].context_id
           ));
  endfunction

  initial
    if (h.selected("recov_retry")) begin
      automatic int seed;
      automatic int first_request;
      automatic longint accepted;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 2_000_000;
      r.bring_up(1);

      h.set_profile_mold(FeedProfile);
      h.set_ring(Ring, 16, 0, 1, 0, 0);
      r.request_ring();
      r.set_channel(1, 0, h.ArbAb, h.RecoverRequest, Window, 20, 2);
      r.set_channel(2, 0, h.ArbAb, h.RecoverRequest, Window, 10, 1);
      r.set_channel(3, 0, h.ArbAb, h.RecoverSnapshot, Window, 30, 1);
      r.set_channel(4, 0, h.ArbAb, h.RecoverRequest, Window, 40, 2);
      r.set_channel(5, 0, h.ArbAb, h.RecoverNone, Window, 10, 1);
      for (int c = 1; c <= 5; c++) begin
        void'(r.feed.open_session(c, 64'h5245_5452_5900_0000 | longint'(c), 16'h0));
        r.subscribe(Ring, c, h.UrgentGap);
      end
      r.monitor.gaps_allowed[2] = 1;
      r.monitor.gaps_allowed[5] = 1;
      h.enable_ports(4'b0011);

      // timeout and retry: the first request goes unanswered, the retry is answered
      r.recovery_counts(before_case);
      r.send_range(1, 1, 60, 41, 50);
      r.wait_requests(1, 40 * Tick, "timeout and retry");
      r.expect_request(0, 1, 41, 50, RequestRetransmit, "timeout and retry");
      if (r.server.requests[0].context_id != 0)
        fail($sformatf(
             "the first request after reset took context %0d", r.server.requests[0].context_id));
      r.wait_requests(2, 40 * Tick, "timeout and retry");
      r.expect_request(1, 1, 41, 50, RequestRetransmit, "timeout and retry");
      expect_timeout(0, 1, 20, "timeout and retry");
      r.server.answer(1, h.cycle + 100);
      r.wait_position(Ring, 1, 61, 40 * Tick, "timeout and retry");
      r.wait_idle();
      r.recovery_counts(after_case);
      if (after_case.timeouts - before_case.timeouts != 1)
        fail($sformatf(
             "timeout and retry: TIMEOUTS rose by %0d, expected 1",
             after_case.timeouts - before_case.timeouts
             ));
      if (r.server.requests.size() != 2)
        fail($sformatf("timeout and retry: %0d requests, expected 2", r.server.requests.size()));
      r.expect_counts(Ring, 1, 60, 10, 0, "timeout and retry");
      r.expect_settled(1, "timeout and retry");

      // retries exhausted: two requests, then a GAP record for the exact range
      r.recovery_counts(before_case);
      first_request = r.server.requests.size();
      r.send_range(2, 1, 40, 21, 30);
      r.wait_requests(first_request + 2, 40 * Tick, "retries exhausted");
      r.expect_request(first_request, 2, 21, 30, RequestRetransmit, "retries exhausted");
      r.expect_request(first_request + 1, 2, 21, 30, RequestRetransmit, "retries exhausted");
      expect_timeout(first_request, first_request + 1, 10, "retries exhausted");
      r.wait_position(Ring, 2, 41, 40 * Tick, "retries exhausted");
      r.wait_idle();
      if (r.monitor.gap_records[Ring][2] != 1 || r.monitor.gap_first[0] != 21 ||
          r.monitor.gap_last[0] != 30)
        fail("retries exhausted: no single GAP record for [21, 30]");
      if (r.server.requests.size() != first_request + 2)
        fail($sformatf(
             "retries exhausted: %0d requests, expected 2", r.server.requests.size() - first_request
             ));
      r.recovery_counts(after_case);
      if (after_case.timeouts - before_case.timeouts != 2)
        fail($sformatf(
             "retries exhausted: TIMEOUTS rose by %0d, expected 2",
             after_case.timeouts - before_case.timeouts
             ));
      r.expect_counts(Ring, 2, 30, 0, 1, "retries exhausted");

      // a heartbeat exposes [21, 30] with no data, and a second one grows the requested gap
      first_request = r.server.requests.size();
      r.send_range(3, 1, 20);
      r.send(3, 21, 10, 0, 0);
      r.send(3, 31, 0, 1, 1);
      r.wait_requests(first_request + 1, 40 * Tick, "grown gap");
      r.expect_request(first_request, 3, 21, 30, RequestRetransmit, "grown gap");
      r.send(3, 31, 10, 0, 0);
      r.send(3, 41, 0, 1, 1);
      h.wait_cycles(2 * Tick);
      r.server.answer(first_request, h.cycle + 100);
      r.wait_requests(first_request + 2, 40 * Tick, "grown gap");
      r.expect_request(first_request + 1, 3, 31, 40, RequestRetransmit, "grown gap");
      r.server.answer(first_request + 1, h.cycle + 100);
      r.wait_position(Ring, 3, 41, 40 * Tick, "grown gap");
      r.wait_idle();
      if (r.server.snapshot_requests[3] != 0) fail("grown gap: the gap fell back to a snapshot");
      r.expect_counts(Ring, 3, 40, 20, 0, "grown gap");
      r.expect_settled(3, "grown gap");

      // An answer reaching below the gap into delivered messages and above it into held and live
      // ones. Frames that arrive after the gap closed find their context free and are dropped.
      first_request = r.server.requests.size();
      r.send_range(4, 1, 45, 31, 40);
      r.wait_requests(first_request + 1, 40 * Tick, "overlap");
      r.expect_request(first_request, 4, 31, 40, RequestRetransmit, "overlap");
      r.recovery_counts(before_case);
      r.server.messages_per_frame = 40;
      r.send_range(4, 46, 80);
      r.server.answer(first_request, h.cycle + 20, 10, 15);
      r.server.messages_per_frame = 12;
      r.wait_position(Ring, 4, 81, 40 * Tick, "overlap");
      r.wait_idle();
      r.recovery_counts(after_case);
      accepted = 0;
      for (int i = 0; i < int'(after_case.responses - before_case.responses); i++)
      if (i < r.server.last_answer.size()) accepted += r.server.last_answer[i];
      r.channel_counts(4, counts);
      if (counts.messages != 80 || counts.lost != 0 || counts.recovered < 10 ||
          longint'(counts.dup_r + counts.recovered) != accepted ||
          longint'(after_case.responses - before_case.responses) +
          longint'(after_case.context_id - before_case.context_id) != r.server.last_answer.size())
        fail($sformatf(
             "overlap: MESSAGES %0d LOST %0d DUP_R %0d RECOVERED %0d, %0d frames sent, %0d taken holding %0d messages, %0d dropped by context",
             counts.messages,
             counts.lost,
             counts.dup_r,
             counts.recovered,
             r.server.last_answer.size(),
             after_case.responses - before_case.responses,
             accepted,
             after_case.context_id - before_case.context_id
             ));
      if (longint'(counts.recovered) != r.monitor.recovered[Ring][4])
        fail("overlap: RECOVERED differs from the line R records in the ring");
      r.expect_settled(4, "overlap");

      // recovery mode NONE asks for nothing, and the gap is lost after its window
      first_request = r.server.requests.size();
      r.send_range(5, 1, 20, 11, 15);
      r.wait_position(Ring, 5, 21, 40 * Tick, "mode NONE");
      r.wait_idle();
      if (r.server.requests.size() != first_request) fail("mode NONE: a request was made");
      r.expect_counts(Ring, 5, 15, 0, 1, "mode NONE");
      r.expect_settled(5, "mode NONE");
      r.finish();
    end

endmodule
