module tb_recov_lanes;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int BusyChannel = 10;
  localparam int BusyRing = 1;
  localparam int QuietChannel = 11;
  localparam int QuietRing = 2;
  localparam int Tick = 320;
  localparam longint BusyLast = 10_000;
  localparam longint LostFirst = 1_001;
  localparam longint LostLast = 4_000;
  localparam longint QuietLast = 4_000;
  localparam int LossPermille = 20;

  hfh_tb_recov r ();

  // quiet-lane requests read between the first and the last request of the busy lane
  function automatic int quiet_requests_during_busy();
    longint first_busy = -1;
    longint last_busy = -1;
    int count = 0;
    foreach (r.server.requests[i])
    if (r.server.requests[i].channel == BusyChannel) begin
      if (first_busy < 0) first_busy = r.server.requests[i].read_cycle;
      last_busy = r.server.requests[i].read_cycle;
    end
    foreach (r.server.requests[i])
    if (r.server.requests[i].channel == QuietChannel &&
        r.server.requests[i].read_cycle > first_busy && r.server.requests[i].read_cycle < last_busy)
      count++;
    return count;
  endfunction

  initial
    if (h.selected("recov_lanes")) begin
      automatic int seed;
      automatic longint quiet_position = 1;
      automatic longint busy_position = 1;
      automatic longint lost_quiet = 0;
      channel_counts_t counts;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 3_000_000;
      r.bring_up();
      r.server.delay_min = 100;
      r.server.delay_max = 400;

      // lane 0 recovers a 3,000-message gap under full line traffic, lane 1 small losses
      h.set_profile_mold(FeedProfile);
      h.set_ring(BusyRing, 18, 0, 1, 0, 0);
      h.set_ring(QuietRing, 16, 0, 1, 0, 0);
      r.request_ring();
      r.set_channel(BusyChannel, 0, h.ArbAb, h.RecoverRequest, 4, 200, 3, 16, 512);
      r.set_channel(QuietChannel, 1, h.ArbAOnly, h.RecoverRequest, 4, 40, 3);
      void'(r.feed.open_session(BusyChannel, 64'h4c41_4e45_3000, 16'h0));
      void'(r.feed.open_session(QuietChannel, 64'h4c41_4e45_3100, 16'h0));
      r.subscribe(BusyRing, BusyChannel, h.UrgentGap);
      r.subscribe(QuietRing, QuietChannel, h.UrgentGap);
      h.enable_ports(4'b1111);

      while (busy_position <= BusyLast || quiet_position <= QuietLast) begin
        if (busy_position <= BusyLast) begin
          automatic bit lost = busy_position >= LostFirst && busy_position <= LostLast;
          r.send(BusyChannel, busy_position, 20, !lost, !lost);
          busy_position += 20;
        end
        if (quiet_position <= QuietLast) begin
          automatic bit on_a = quiet_position == 1 || $urandom_range(999) >= LossPermille;
          if (!on_a) lost_quiet++;
          r.send(QuietChannel, quiet_position, 4, on_a, 1, 24, 24);
          quiet_position += 4;
        end
      end
      h.wait_macs();
      r.send(BusyChannel, busy_position, 0, 1, 1);
      r.send(QuietChannel, quiet_position, 0, 1, 1);
      r.wait_position(QuietRing, QuietChannel, quiet_position, 400_000, "quiet lane");
      r.wait_position(BusyRing, BusyChannel, busy_position, 1_000_000, "busy lane");
      r.wait_idle();

      r.channel_counts(QuietChannel, counts);
      if (counts.refused != 0 || counts.lost != 0)
        fail($sformatf("quiet lane: REFUSED %0d LOST %0d", counts.refused, counts.lost));
      r.expect_counts(QuietRing, QuietChannel, quiet_position - 1,
                      r.monitor.recovered[QuietRing][QuietChannel], 0, "quiet lane");
      r.expect_counts(BusyRing, BusyChannel, busy_position - 1,
                      r.monitor.recovered[BusyRing][BusyChannel], 0, "busy lane");
      if (r.monitor.recovered[BusyRing][BusyChannel] < LostLast - LostFirst + 1)
        fail("busy lane: the gap was not recovered from line R");
      if (lost_quiet > 0 && r.monitor.recovered[QuietRing][QuietChannel] == 0)
        fail("quiet lane: nothing recovered");
      r.expect_settled(QuietChannel, "quiet lane");
      r.expect_settled(BusyChannel, "busy lane");

      // The busy gap is larger than one credit, so its lane asks again and again. The quiet
      // lane must be served in between, because its response buffer is its own.
      if (r.server.channel_requests[BusyChannel] < 2)
        fail($sformatf(
             "busy lane: %0d requests for a gap of %0d messages, expected several",
             r.server.channel_requests[BusyChannel],
             LostLast - LostFirst + 1
             ));
      if (lost_quiet > 0 && quiet_requests_during_busy() == 0)
        fail("quiet lane: no request was read while the busy lane was recovering");
      $display(
          "recov_lanes: %0d busy-lane requests, %0d quiet-lane requests (%0d of them while the busy lane recovered), %0d packets lost on the quiet lane",
          r.server.channel_requests[BusyChannel], r.server.channel_requests[QuietChannel],
          quiet_requests_during_busy(), lost_quiet);
      r.finish();
    end

endmodule
