module tb_seq_start_across_session_change;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Ring = 10;
  localparam int Window = 4;
  localparam int Tick = 320;

  hfh_tb_recov r ();

  int older[MaxChannels];
  int newer[MaxChannels];

  // one packet of the given session on the leading line or on the lagging one
  function automatic void send_line(input int channel, input bit on_leading, input bit a_leads,
                                    input longint first, input int count, input int session);
    bit on_a = on_leading == a_leads;
    r.send(channel, first, count, on_a, !on_a, 0, 0, session);
  endfunction

  // The leading line synchronizes the channel on the newer id while the lagging line still
  // sends the older one and a heartbeat of it. The older id must start no hold, so the
  // leading line's next packets are delivered after the hold window would have expired.
  task automatic straddle(input int channel, input bit a_leads, input string what);
    channel_counts_t counts;
    for (longint s = 1; s <= 10; s += 5) send_line(channel, 1, a_leads, s, 5, newer[channel]);
    r.wait_position(Ring, channel, 11, 40 * Tick, what);
    send_line(channel, 0, a_leads, 41, 5, older[channel]);
    send_line(channel, 0, a_leads, 46, 0, older[channel]);
    h.wait_macs();
    h.wait_cycles((Window + 4) * Tick);
    send_line(channel, 1, a_leads, 11, 5, newer[channel]);
    h.wait_macs();
    h.wait_cycles(200);

    // the lagging line joins the newer session, then both lines carry it
    for (longint s = 1; s <= 15; s += 5) send_line(channel, 0, a_leads, s, 5, newer[channel]);
    for (longint s = 16; s <= 25; s += 5) r.send(channel, s, 5, 1, 1, 0, 0, newer[channel]);
    r.wait_position(Ring, channel, 26, 40 * Tick, what);
    r.wait_idle();

    r.channel_counts(channel, counts);
    if (r.monitor.session_records[Ring][channel] != 1 ||
        r.monitor.session[Ring][channel] != newer[channel])
      fail($sformatf(
           "%s: %0d SESSION records, the ring follows session %0d, expected 1 record of session %0d",
           what,
           r.monitor.session_records[Ring][channel],
           r.monitor.session[Ring][channel],
           newer[channel]
           ));
    if (counts.messages != 25 || counts.stale != 5 || counts.lost != 0 || counts.gaps != 0)
      fail($sformatf(
           "%s: MESSAGES %0d STALE %0d LOST %0d GAPS %0d, expected 25, 5, 0 and 0",
           what,
           counts.messages,
           counts.stale,
           counts.lost,
           counts.gaps
           ));
    r.expect_settled(channel, what);
  endtask

  initial
    if (h.selected("seq_start_across_session_change")) begin
      automatic int seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 400_000;
      r.bring_up();

      h.set_profile_mold(FeedProfile);
      h.set_ring(Ring, 16, 0, 1, 0, 0);
      r.set_channel(20, 0, h.ArbAb, h.RecoverNone, Window, 10, 1);
      r.set_channel(21, 1, h.ArbAb, h.RecoverNone, Window, 10, 1);
      for (int c = 20; c <= 21; c++) begin
        older[c] = r.feed.open_session(c, 64'h5354_5241_0000_0000 | longint'(c), 16'h0);
        newer[c] = r.feed.open_session(c, 64'h5354_5241_0100_0000 | longint'(c), 16'h0);
        r.subscribe(Ring, c, h.UrgentGap);
      end
      h.enable_ports(4'b1111);

      straddle(20, 0, "line B leads");
      straddle(21, 1, "line A leads");
      r.finish();
    end

endmodule
