module tb_recov_session;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Ring = 9;
  localparam int Window = 4;
  localparam int Tick = 320;

  hfh_tb_recov r ();

  recovery_counts_t before_case;
  recovery_counts_t after_case;
  channel_counts_t  counts;

  function automatic longint dropped(input recovery_counts_t a, input recovery_counts_t b);
    return longint'(b.context_id - a.context_id) + longint'(b.generation - a.generation) +
        longint'(b.session - a.session);
  endfunction

  initial
    if (h.selected("recov_session")) begin
      automatic int seed;
      automatic int first_request;
      automatic longint frames;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 2_000_000;
      r.bring_up(1);

      h.set_profile_mold(FeedProfile);
      h.set_ring(Ring, 16, 0, 1, 0, 0);
      r.request_ring();
      r.set_channel(8, 0, h.ArbAb, h.RecoverRequest, Window, 10, 2);
      r.set_channel(9, 0, h.ArbAb, h.RecoverRequest, Window, 50, 3);
      r.set_channel(12, 1, h.ArbAb, h.RecoverRequest, 8, 50, 3);
      for (int c = 8; c <= 12; c += c == 9 ? 3 : 1) begin
        void'(r.feed.open_session(c, 64'h5345_5353_0000_0000 | longint'(c), 16'h0));
        r.subscribe(Ring, c, h.UrgentGap);
      end
      r.monitor.gaps_allowed[9] = 1;
      h.enable_ports(4'b1111);

      // a response that outlived two requests of its context is not taken for the third
      r.recovery_counts(before_case);
      r.send_range(8, 1, 20, 11, 15);
      r.wait_requests(3, 60 * Tick, "late response");
      for (int i = 0; i < 3; i++)
      r.expect_request(i, 8, 11, 15, RequestRetransmit, "late response");
      frames = r.server.frames_sent;
      r.server.answer(0, h.cycle);
      while (!r.server.idle()) @(posedge h.clk);
      h.wait_cycles(200);
      r.recovery_counts(after_case);
      if (after_case.generation - before_case.generation != 32'(r.server.frames_sent - frames))
        fail($sformatf(
             "late response: RESPONSE_GENERATION rose by %0d for %0d stale frames",
             after_case.generation - before_case.generation,
             r.server.frames_sent - frames
             ));
      if (r.monitor.next_position[Ring][8] != 11)
        fail("late response: a stale response moved the channel");
      r.server.answer(2, h.cycle + 50);
      r.wait_position(Ring, 8, 21, 40 * Tick, "late response");

      // the context is reused for the next gap, and the first late answer is dropped again
      first_request = r.server.requests.size();
      r.send_range(8, 21, 40, 26, 30);
      r.wait_requests(first_request + 1, 40 * Tick, "context reused");
      r.expect_request(first_request, 8, 26, 30, RequestRetransmit, "context reused");
      if (r.server.requests[first_request].context_id != r.server.requests[0].context_id)
        fail($sformatf(
             "context reused: the next gap took context %0d, not the free context %0d",
             r.server.requests[first_request].context_id,
             r.server.requests[0].context_id
             ));
      r.recovery_counts(before_case);
      frames = r.server.frames_sent;
      r.server.answer(1, h.cycle);
      while (!r.server.idle()) @(posedge h.clk);
      h.wait_cycles(200);
      r.recovery_counts(after_case);
      if (after_case.generation - before_case.generation != 32'(r.server.frames_sent - frames))
        fail("context reused: the late answer of an older generation was not dropped");
      r.server.answer(first_request, h.cycle + 50);
      r.wait_position(Ring, 8, 41, 40 * Tick, "context reused");
      r.wait_idle();
      r.expect_counts(Ring, 8, 40, 10, 0, "late response");
      r.expect_settled(8, "late response");

      // a session change while a request is outstanding, and its late response
      first_request = r.server.requests.size();
      r.send_range(9, 1, 30, 21, 25);
      r.wait_requests(first_request + 1, 40 * Tick, "session change");
      r.expect_request(first_request, 9, 21, 25, RequestRetransmit, "session change");
      void'(r.feed.open_session(9, 64'h5345_5353_0000_0109, 16'h0));
      r.send_range(9, 1, 10);
      r.wait_sessions(Ring, 9, 2, 40 * Tick, "session change");
      r.wait_position(Ring, 9, 11, 40 * Tick, "session change");
      if (r.monitor.session_records[Ring][9] != 2 || r.monitor.gap_first.size() != 1 ||
          r.monitor.gap_first[0] != 21 || r.monitor.gap_last[0] != 25)
        fail($sformatf(
             "session change: %0d SESSION records and %0d GAP records (the first [%0d, %0d]), expected 2 and one GAP record for [21, 25]",
             r.monitor.session_records[Ring][9],
             r.monitor.gap_first.size(),
             r.monitor.gap_first.size() > 0 ? r.monitor.gap_first[0] : -1,
             r.monitor.gap_last.size() > 0 ? r.monitor.gap_last[0] : -1
             ));
      r.recovery_counts(before_case);
      frames = r.server.frames_sent;
      r.server.answer(first_request, h.cycle);
      r.send_range(9, 11, 20);
      r.wait_position(Ring, 9, 21, 40 * Tick, "session change");
      r.wait_idle();
      r.recovery_counts(after_case);
      if (dropped(before_case, after_case) != r.server.frames_sent - frames)
        fail($sformatf(
             "session change: %0d of %0d late frames dropped",
             dropped(
                 before_case, after_case
             ),
             r.server.frames_sent - frames
             ));
      r.expect_settled(9, "session change");

      // line A leads into the next session after losing the end of this one, and line B's
      // copies of that end are delivered before the change
      r.send_range(12, 1, 20);
      r.wait_position(Ring, 12, 21, 40 * Tick, "lagging line");
      void'(r.feed.open_session(12, 64'h5345_5353_0000_010c, 16'h0));
      r.send(12, 21, 5, 1, 0, 0, 0, 0);
      r.send(12, 26, 5, 1, 0, 0, 0, 0);
      r.send(12, 1, 5, 1, 0);
      h.wait_macs();
      h.wait_cycles(300);
      r.send(12, 21, 5, 0, 1, 0, 0, 0);
      r.send(12, 26, 5, 0, 1, 0, 0, 0);
      r.send(12, 31, 4, 0, 1, 0, 0, 0);
      r.send(12, 1, 5, 0, 1);
      r.send_range(12, 6, 10);
      r.wait_sessions(Ring, 12, 2, 40 * Tick, "lagging line");
      r.wait_position(Ring, 12, 11, 40 * Tick, "lagging line");
      r.wait_idle();
      r.channel_counts(12, counts);
      if (r.monitor.session_records[Ring][12] != 2 || counts.stale != 0 || counts.lost != 0)
        fail($sformatf(
             "lagging line: %0d SESSION records, STALE %0d, LOST %0d",
             r.monitor.session_records[Ring][12],
             counts.stale,
             counts.lost
             ));
      if (counts.messages != 44)
        fail($sformatf(
             "lagging line: MESSAGES %0d, expected 34 of the old session and 10 of the new",
             counts.messages
             ));
      r.finish();
    end

endmodule
