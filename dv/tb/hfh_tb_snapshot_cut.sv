module hfh_tb_snapshot_cut #(
    parameter string Name = "",
    parameter longint Snapshot = 0
);
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Ring = 6;
  localparam int Channel = 6;
  localparam int Window = 4;
  localparam int Tick = 320;
  localparam longint GapFirst = 21;
  localparam longint GapLast = 30;
  localparam longint HeldLast = 50;
  localparam longint LiveLast = 60;

  hfh_tb_recov r ();

  initial
    if (h.selected(Name)) begin
      automatic int seed;
      automatic longint messages;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 1_000_000;
      r.bring_up(1);

      h.set_profile_mold(FeedProfile);
      h.set_ring(Ring, 16, 0, 1, 0, 0);
      r.request_ring();
      r.set_channel(Channel, 0, h.ArbAb, h.RecoverSnapshot, Window, 10, 1);
      void'(r.feed.open_session(Channel, 64'h4355_5400_0000_0000 | longint'(Channel), 16'h0));
      r.subscribe(Ring, Channel, h.UrgentGap);
      h.enable_ports(4'b1111);

      // five messages a packet, so q = 35 ends a packet and q = 33 lies inside one
      r.send_range(Channel, 1, HeldLast, GapFirst, GapLast);
      r.wait_requests(3, 60 * Tick, Name);
      r.expect_request(0, Channel, GapFirst, GapLast, RequestRetransmit, Name);
      r.expect_request(1, Channel, GapFirst, GapLast, RequestRetransmit, Name);
      r.expect_request(2, Channel, GapFirst, GapLast, RequestSnapshot, Name);

      // the snapshot ends at q inside the held run
      r.server.snapshot_extra = int'(Snapshot - GapLast);
      r.server.answer(2, h.cycle + 100);
      r.wait_position(Ring, Channel, HeldLast + 1, 40 * Tick, Name);
      r.send_range(Channel, HeldLast + 1, LiveLast);
      r.wait_position(Ring, Channel, LiveLast + 1, 40 * Tick, Name);
      r.wait_idle();

      if (r.monitor.snapshot_ends[Ring][Channel] != 1 ||
          r.monitor.snapshot_messages[Ring][Channel] != Snapshot - GapFirst + 1)
        fail($sformatf(
             {
               Name, ": %0d SNAP_END and %0d SNAP_MESSAGE records, expected 1 and %0d"
             },
             r.monitor.snapshot_ends[Ring][Channel],
             r.monitor.snapshot_messages[Ring][Channel],
             Snapshot - GapFirst + 1
             ));
      messages = (GapFirst - 1) + (Snapshot - GapFirst + 1) + (LiveLast - Snapshot);
      r.expect_counts(Ring, Channel, messages, Snapshot - GapFirst + 1, 0, Name);
      r.expect_settled(Channel, Name);
      r.finish();
    end

endmodule
