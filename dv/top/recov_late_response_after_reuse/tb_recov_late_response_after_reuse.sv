module tb_recov_late_response_after_reuse;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Ring = 14;
  localparam int Window = 4;
  localparam int Timeout = 10;
  localparam int Tick = 320;

  localparam int Reused = 33;
  localparam int FirstReordered = 34;
  localparam int SecondReordered = 35;

  hfh_tb_recov r ();

  recovery_counts_t before_case;
  recovery_counts_t after_case;

  // every frame of a stale answer must be dropped for its generation, with the channel unmoved
  task automatic answer_stale(input int index, input int channel, input longint position,
                              input string what);
    longint frames = r.server.frames_sent;
    r.recovery_counts(before_case);
    r.server.answer(index, h.cycle);
    while (!r.server.idle()) @(posedge h.clk);
    h.wait_cycles(200);
    r.recovery_counts(after_case);
    if (after_case.generation - before_case.generation != 32'(r.server.frames_sent - frames))
      fail($sformatf(
           "%s: RESPONSE_GENERATION rose by %0d for %0d frames of request %0d",
           what,
           after_case.generation - before_case.generation,
           r.server.frames_sent - frames,
           index
           ));
    if (r.monitor.next_position[Ring][channel] != position)
      fail($sformatf(
           "%s: a stale answer moved the channel to %0d",
           what,
           r.monitor.next_position[Ring][channel]
           ));
  endtask

  initial
    if (h.selected("recov_late_response_after_reuse")) begin
      automatic int seed;
      automatic int first_request;
      automatic int second_request;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 1_000_000;
      r.bring_up(1);

      h.set_profile_mold(FeedProfile);
      h.set_ring(Ring, 18, 0, 1, 0, 0);
      r.request_ring();
      r.set_channel(Reused, 0, h.ArbAb, h.RecoverRequest, Window, Timeout, 2);
      r.set_channel(FirstReordered, 0, h.ArbAb, h.RecoverRequest, Window, 40, 1);
      r.set_channel(SecondReordered, 1, h.ArbAb, h.RecoverRequest, Window, 40, 1);
      for (int c = Reused; c <= SecondReordered; c++) begin
        void'(r.feed.open_session(c, 64'h5245_5553_0000_0000 | longint'(c), 16'h0));
        r.subscribe(Ring, c, h.UrgentGap);
      end
      h.enable_ports(4'b1111);

      // The first answer comes after its context issued two more requests, the generations of
      // a model that counts modulo 2. Both older answers are dropped, the current one fills.
      first_request = r.server.requests.size();
      r.send_range(Reused, 1, 20, 11, 15);
      r.wait_requests(first_request + 3, 3 * (Timeout + 4) * Tick, "outlived");
      for (int i = 0; i < 3; i++)
      r.expect_request(first_request + i, Reused, 11, 15, RequestRetransmit, "outlived");
      answer_stale(first_request, Reused, 11, "outlived");
      answer_stale(first_request + 1, Reused, 11, "outlived");
      r.server.answer(first_request + 2, h.cycle + 50);
      r.wait_position(Ring, Reused, 21, 40 * Tick, "outlived");

      // the context is reused for the next gap, and every earlier answer is dropped again
      second_request = r.server.requests.size();
      r.send_range(Reused, 21, 40, 26, 30);
      r.wait_requests(second_request + 1, 40 * Tick, "reused");
      r.expect_request(second_request, Reused, 26, 30, RequestRetransmit, "reused");
      if (r.server.requests[second_request].context_id != r.server.requests[first_request].context_id)
        fail($sformatf(
             "reused: the next gap took context %0d, not the free context %0d",
             r.server.requests[second_request].context_id,
             r.server.requests[first_request].context_id
             ));
      for (int i = 0; i < 3; i++) answer_stale(first_request + i, Reused, 26, "reused");
      r.server.answer(second_request, h.cycle + 50);
      r.wait_position(Ring, Reused, 41, 40 * Tick, "reused");
      r.wait_idle();
      r.expect_counts(Ring, Reused, 40, 10, 0, "reused");
      r.expect_settled(Reused, "reused");

      // answers of two lanes leave in the opposite order of their requests
      first_request = r.server.requests.size();
      r.send_range(FirstReordered, 1, 20, 11, 15);
      r.wait_requests(first_request + 1, 40 * Tick, "reordered");
      r.send_range(SecondReordered, 1, 20, 6, 10);
      r.wait_requests(first_request + 2, 40 * Tick, "reordered");
      r.expect_request(first_request, FirstReordered, 11, 15, RequestRetransmit, "reordered");
      r.expect_request(first_request + 1, SecondReordered, 6, 10, RequestRetransmit, "reordered");
      r.server.answer(first_request + 1, h.cycle + 20);
      r.server.answer(first_request, h.cycle + 400);
      r.wait_position(Ring, SecondReordered, 21, 40 * Tick, "reordered");
      r.wait_position(Ring, FirstReordered, 21, 40 * Tick, "reordered");
      r.wait_idle();
      r.expect_counts(Ring, FirstReordered, 20, 5, 0, "reordered");
      r.expect_counts(Ring, SecondReordered, 20, 5, 0, "reordered");

      r.finish();
    end

endmodule
