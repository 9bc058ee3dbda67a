module tb_recov_close_reuse;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Ring = 5;
  localparam int Rounds = 8;
  localparam int FirstChannel = 8;
  localparam int Window = 4;
  localparam int Timeout = 10;
  localparam int Tick = 320;
  localparam int SnapshotDelay = 100;
  localparam int OffsetStep = 16;
  localparam longint GapFirst = 21;
  localparam longint GapLast = 30;
  localparam longint Snapshot = 35;
  localparam longint HeldLast = 50;
  localparam longint NewGapFirst = 51;
  localparam longint NewGapLast = 55;
  localparam longint LastPosition = 70;

  hfh_tb_recov r ();

  longint snapshot_due[MaxChannels];

  // The first gap of each round goes unanswered until its snapshot, and every other request is
  // answered in full.
  task automatic serve();
    int answered = 0;
    forever begin
      @(posedge h.clk);
      while (answered < r.server.requests.size()) begin
        request_t request = r.server.requests[answered];
        if (request.kind == RequestSnapshot) begin
          r.server.snapshot_extra = int'(Snapshot - request.last);
          r.server.answer(answered, h.cycle + SnapshotDelay);
          snapshot_due[request.channel] = h.cycle + SnapshotDelay;
        end else if (request.first != GapFirst || request.last != GapLast)
          r.server.answer(answered, h.cycle + 200);
        answered++;
      end
    end
  endtask

  initial
    if (h.selected("recov_close_reuse")) begin
      automatic int seed;
      recovery_counts_t totals;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 2_000_000;
      r.bring_up(1);

      h.set_profile_mold(FeedProfile);
      h.set_ring(Ring, 16, 0, 1, 0, 0);
      r.request_ring();
      for (int k = 0; k < Rounds; k++) begin
        automatic int c = FirstChannel + k;
        r.set_channel(c, k % 2, h.ArbAb, h.RecoverSnapshot, Window, Timeout, 1);
        void'(r.feed.open_session(c, 64'h5245_5553_0000_0000 | longint'(c), 16'h0));
        r.subscribe(Ring, c, h.UrgentGap);
        // the straddle itself is checked by recov_snapshot_cut_*, here only its range may be named
        r.monitor.gaps_allowed[c] = 1;
        snapshot_due[c] = -1;
      end
      h.enable_ports(4'b1111);
      fork
        serve();
      join_none

      // each round opens the new gap a little later against the snapshot's end
      for (int k = 0; k < Rounds; k++) begin
        automatic int c = FirstChannel + k;
        r.send_range(c, 1, HeldLast, GapFirst, GapLast);
        while (snapshot_due[c] < 0) @(posedge h.clk);
        while (h.cycle < snapshot_due[c] + longint'(k * OffsetStep)) @(posedge h.clk);
        r.send_range(c, HeldLast + 1, LastPosition, NewGapFirst, NewGapLast);
        r.wait_position(Ring, c, LastPosition + 1, 80 * Tick, "close reuse");
      end
      r.wait_idle();

      for (int i = 0; i < r.monitor.gap_first.size(); i++)
      if ((r.monitor.gap_first[i] <= NewGapLast && r.monitor.gap_last[i] >= NewGapFirst) ||
          r.monitor.gap_first[i] <= Snapshot)
        fail($sformatf(
             "channel %0d GAP record for [%0d, %0d] beyond the straddled run",
             r.monitor.gap_channel[i],
             r.monitor.gap_first[i],
             r.monitor.gap_last[i]
             ));
      for (int k = 0; k < Rounds; k++) begin
        automatic int c = FirstChannel + k;
        channel_counts_t counts;
        r.channel_counts(c, counts);
        if (r.monitor.recovered[Ring][c] != NewGapLast - NewGapFirst + 1 ||
            longint'(counts.lost) != r.monitor.gap_records[Ring][c])
          fail($sformatf(
               "channel %0d: %0d line R message records and LOST %0d with %0d GAP records, expected %0d line R records",
               c,
               r.monitor.recovered[Ring][c],
               counts.lost,
               r.monitor.gap_records[Ring][c],
               NewGapLast - NewGapFirst + 1
               ));
        r.expect_settled(c, "close reuse");
      end
      r.recovery_counts(totals);
      if (totals.context_id != 0 || totals.generation != 0)
        fail($sformatf(
             "RESPONSE_CONTEXT %0d RESPONSE_GENERATION %0d, every answer was sent to a live request",
             totals.context_id,
             totals.generation
             ));
      r.finish();
    end

endmodule
