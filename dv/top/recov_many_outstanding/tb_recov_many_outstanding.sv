module tb_recov_many_outstanding;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Channels = 32;
  localparam int Rings = 4;
  localparam int Window = 4;
  localparam int Timeout = 20;
  localparam int Tick = 320;
  localparam int ServerLatency = 3 * Tick;
  localparam int MostOutstandingFloor = 16;
  localparam longint GapFirst = 21;
  localparam longint GapLast = 30;
  localparam longint LastPosition = 60;
  localparam int PacketMessages = 5;

  hfh_tb_recov r ();

  initial
    if (h.selected("recov_many_outstanding")) begin
      automatic int seed;
      recovery_counts_t totals;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 2_000_000;
      r.bring_up();
      r.server.delay_min = ServerLatency;
      r.server.delay_max = ServerLatency;

      h.set_profile_mold(FeedProfile);
      for (int ring = 0; ring < Rings; ring++) h.set_ring(ring, 16, 0, 1, 0, 0);
      r.request_ring();
      for (int c = 0; c < Channels; c++) begin
        r.set_channel(c, c / (Channels / 2), h.ArbAb, h.RecoverRequest, Window, Timeout, 3);
        void'(r.feed.open_session(c, 64'h4d41_4e59_0000_0000 | longint'(c), 16'h0));
        r.subscribe(c % Rings, c, h.UrgentGap);
      end
      h.enable_ports(4'b1111);

      // every channel loses the same packet on both lines
      for (longint s = 1; s <= LastPosition; s += PacketMessages)
      for (int c = 0; c < Channels; c++) begin
        automatic bit lost = s >= GapFirst && s <= GapLast;
        r.send(c, s, PacketMessages, !lost, !lost);
      end

      for (int c = 0; c < Channels; c++)
      r.wait_position(c % Rings, c, LastPosition + 1, 200 * Tick, "many outstanding");
      r.wait_idle();
      for (int c = 0; c < Channels; c++) begin
        r.expect_counts(c % Rings, c, LastPosition, GapLast - GapFirst + 1, 0, "many outstanding");
        r.expect_settled(c, "many outstanding");
      end
      r.recovery_counts(totals);
      $display(
          "recov_many_outstanding: %0d requests, most outstanding %0d, REQUESTS %0d TIMEOUTS %0d",
          r.server.requests.size(), r.server.most_outstanding, totals.requests, totals.timeouts);
      if (r.server.most_outstanding < MostOutstandingFloor)
        fail($sformatf(
             "at most %0d requests were outstanding at once, expected at least %0d",
             r.server.most_outstanding,
             MostOutstandingFloor
             ));
      r.finish();
    end

endmodule
