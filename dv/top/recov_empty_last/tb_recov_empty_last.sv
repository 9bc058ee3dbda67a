module tb_recov_empty_last;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Ring = 3;
  localparam int Channel = 3;
  localparam int Window = 4;
  localparam int Timeout = 50;
  localparam int Tick = 320;
  localparam longint GapFirst = 21;
  localparam longint GapLast = 30;
  localparam longint LastPosition = 40;

  hfh_tb_recov r ();

  initial
    if (h.selected("recov_empty_last")) begin
      automatic int seed;
      automatic longint asked;
      automatic longint asked_again;
      automatic longint earliest_timeout;
      recovery_counts_t totals;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 1_000_000;
      r.bring_up(1);

      h.set_profile_mold(FeedProfile);
      h.set_ring(Ring, 16, 0, 1, 0, 0);
      r.request_ring();
      r.set_channel(Channel, 0, h.ArbAb, h.RecoverRequest, Window, Timeout, 3);
      void'(r.feed.open_session(Channel, 64'h454d_5054_0000_0000, 16'h0));
      r.subscribe(Ring, Channel, h.UrgentGap);
      h.enable_ports(4'b1111);

      // the first answer is a heartbeat alone in a frame flagged LAST
      r.send_range(Channel, 1, LastPosition, GapFirst, GapLast);
      r.wait_requests(1, 20 * Tick, "empty answer");
      r.expect_request(0, Channel, GapFirst, GapLast, RequestRetransmit, "empty answer");
      r.server.answer_empty(0, h.cycle + 100);

      // A timeout of N ticks expires no earlier than N - 1 tick periods after the request was
      // issued, so a second request read before that was not made by the timeout.
      asked = r.server.requests[0].read_cycle;
      earliest_timeout = asked + longint'(Timeout - 1) * Tick;
      r.wait_requests(2, 2 * Timeout * Tick, "empty answer");
      asked_again = r.server.requests[1].read_cycle;
      r.expect_request(1, Channel, GapFirst, GapLast, RequestRetransmit, "empty answer");
      r.recovery_counts(totals);
      $display(
          "recov_empty_last: request read at %0d, asked again at %0d (%0d cycles), TIMEOUTS %0d",
          asked, asked_again, asked_again - asked, totals.timeouts);
      if (asked_again >= earliest_timeout || totals.timeouts != 0)
        fail($sformatf(
             "empty answer: asked again %0d cycles after the request with TIMEOUTS %0d, and a timeout of %0d ticks may act after %0d",
             asked_again - asked,
             totals.timeouts,
             Timeout,
             earliest_timeout - asked
             ));

      r.server.answer(1, h.cycle + 100);
      r.wait_position(Ring, Channel, LastPosition + 1, 20 * Tick, "empty answer");
      r.wait_idle();
      r.expect_counts(Ring, Channel, LastPosition, GapLast - GapFirst + 1, 0, "empty answer");
      r.expect_settled(Channel, "empty answer");
      r.finish();
    end

endmodule
