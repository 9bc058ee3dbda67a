module tb_recov_grown_gap_rerequest;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Ring = 13;
  localparam int Window = 4;
  localparam int Timeout = 20;
  localparam int Tick = 320;

  localparam int Answered = 30;
  localparam int TimedOut = 31;

  hfh_tb_recov r ();

  recovery_counts_t before_case;
  recovery_counts_t after_case;

  // 21 to 30 lost on both lines, a heartbeat at 31 opens the gap and it is requested
  task automatic open_gap(input int channel, input string what);
    int first_request = r.server.requests.size();
    r.send_range(channel, 1, 20);
    r.send(channel, 21, 10, 0, 0);
    r.send(channel, 31, 0, 1, 1);
    r.wait_requests(first_request + 1, 40 * Tick, what);
    r.expect_request(first_request, channel, 21, 30, RequestRetransmit, what);
  endtask

  // the requested gap grows at the tail by a heartbeat at 41
  task automatic grow_gap(input int channel);
    r.send(channel, 31, 10, 0, 0);
    r.send(channel, 41, 0, 1, 1);
    h.wait_macs();
    h.wait_cycles(2 * Tick);
  endtask

  task automatic expect_recovered(input int channel, input int requests, input int timeouts,
                                  input string what);
    r.wait_position(Ring, channel, 41, 40 * Tick, what);
    r.wait_idle();
    r.recovery_counts(after_case);
    if (r.server.snapshot_requests[channel] != 0)
      fail($sformatf("%s: the grown gap fell back to a snapshot", what));
    if (r.server.channel_requests[channel] != requests)
      fail($sformatf(
           "%s: %0d requests, expected %0d", what, r.server.channel_requests[channel], requests));
    if (after_case.timeouts - before_case.timeouts != timeouts)
      fail($sformatf(
           "%s: TIMEOUTS rose by %0d, expected %0d",
           what,
           after_case.timeouts - before_case.timeouts,
           timeouts
           ));
    r.expect_counts(Ring, channel, 40, 20, 0, what);
    r.expect_settled(channel, what);
  endtask

  initial
    if (h.selected("recov_grown_gap_rerequest")) begin
      automatic int seed;
      automatic int first_request;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 1_000_000;
      r.bring_up(1);

      // snapshot mode with one retry, so a fallback would show as a snapshot request
      h.set_profile_mold(FeedProfile);
      h.set_ring(Ring, 16, 0, 1, 0, 0);
      r.request_ring();
      r.set_channel(Answered, 0, h.ArbAb, h.RecoverSnapshot, Window, Timeout, 1);
      r.set_channel(TimedOut, 1, h.ArbAb, h.RecoverSnapshot, Window, Timeout, 1);
      for (int c = Answered; c <= TimedOut; c++) begin
        void'(r.feed.open_session(c, 64'h4752_4f57_0000_0000 | longint'(c), 16'h0));
        r.subscribe(Ring, c, h.UrgentGap);
      end
      h.enable_ports(4'b1111);

      // the stored range is answered inside the timeout, and the grown part is asked for next
      r.recovery_counts(before_case);
      first_request = r.server.requests.size();
      open_gap(Answered, "answered");
      grow_gap(Answered);
      r.server.answer(first_request, h.cycle + 100);
      r.wait_requests(first_request + 2, 40 * Tick, "answered");
      r.expect_request(first_request + 1, Answered, 31, 40, RequestRetransmit, "answered");
      r.server.answer(first_request + 1, h.cycle + 100);
      expect_recovered(Answered, 2, 0, "answered");

      // The first request times out after the gap grew, so the retry names the whole current
      // range with the retries restored. That request times out unchanged and is retried once.
      r.recovery_counts(before_case);
      first_request = r.server.requests.size();
      open_gap(TimedOut, "timed out");
      grow_gap(TimedOut);
      r.wait_requests(first_request + 3, 3 * (Timeout + 4) * Tick, "timed out");
      r.expect_request(first_request + 1, TimedOut, 21, 40, RequestRetransmit, "timed out");
      r.expect_request(first_request + 2, TimedOut, 21, 40, RequestRetransmit, "timed out");
      r.server.answer(first_request + 2, h.cycle + 100);
      expect_recovered(TimedOut, 3, 2, "timed out");
      r.finish();
    end

endmodule
