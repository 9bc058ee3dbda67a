module tb_recov_snapshot;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Ring = 6;
  localparam int Window = 4;
  localparam int Tick = 320;

  hfh_tb_recov r ();

  initial
    if (h.selected("recov_snapshot")) begin
      automatic int seed;
      automatic int first_request;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 2_000_000;
      r.bring_up(1);

      h.set_profile_mold(FeedProfile);
      h.set_ring(Ring, 16, 0, 1, 0, 0);
      r.request_ring();
      r.set_channel(6, 0, h.ArbAb, h.RecoverSnapshot, Window, 10, 1);
      r.set_channel(7, 1, h.ArbAb, h.RecoverSnapshot, Window, 10, 1);
      for (int c = 6; c <= 7; c++) begin
        void'(r.feed.open_session(c, 64'h534e_4150_0000_0000 | longint'(c), 16'h0));
        r.subscribe(Ring, c, h.UrgentGap);
      end
      h.enable_ports(4'b1111);

      // two unanswered retransmissions, then a snapshot of the head gap
      r.send_range(6, 1, 40, 21, 30);
      r.wait_requests(3, 60 * Tick, "snapshot");
      r.expect_request(0, 6, 21, 30, RequestRetransmit, "snapshot");
      r.expect_request(1, 6, 21, 30, RequestRetransmit, "snapshot");
      r.expect_request(2, 6, 21, 30, RequestSnapshot, "snapshot");
      r.server.answer(2, h.cycle + 100);
      r.wait_position(Ring, 6, 41, 40 * Tick, "snapshot");
      r.wait_idle();
      if (r.monitor.snapshot_ends[Ring][6] != 1 || r.monitor.snapshot_messages[Ring][6] != 10)
        fail($sformatf(
             "snapshot: %0d SNAP_END and %0d SNAP_MESSAGE records, expected 1 and 10",
             r.monitor.snapshot_ends[Ring][6],
             r.monitor.snapshot_messages[Ring][6]
             ));
      r.expect_counts(Ring, 6, 40, 10, 0, "snapshot");
      r.expect_settled(6, "snapshot");

      // a snapshot cut before SNAP_END is continued
      first_request = r.server.requests.size();
      r.server.messages_per_frame = 4;
      r.send_range(7, 1, 40, 21, 30);
      r.wait_requests(first_request + 3, 60 * Tick, "snapshot continue");
      r.expect_request(first_request + 2, 7, 21, 30, RequestSnapshot, "snapshot continue");
      r.server.cut_snapshot = 1;
      r.server.answer(first_request + 2, h.cycle + 100);
      r.wait_requests(first_request + 4, 60 * Tick, "snapshot continue");
      if (r.server.requests[first_request+3].kind != RequestContinue ||
          r.server.requests[first_request+3].channel != 7)
        fail($sformatf(
             "snapshot continue: request of kind %0d for channel %0d after a cut snapshot",
             r.server.requests[first_request+3].kind,
             r.server.requests[first_request+3].channel
             ));
      r.server.cut_snapshot = 0;
      r.server.answer(first_request + 3, h.cycle + 100);
      r.wait_position(Ring, 7, 41, 40 * Tick, "snapshot continue");
      r.wait_idle();
      if (r.monitor.snapshot_ends[Ring][7] != 1) fail("snapshot continue: no SNAP_END record");
      r.expect_settled(7, "snapshot continue");
      r.finish();
    end

endmodule
