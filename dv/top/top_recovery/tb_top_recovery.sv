module tb_top_recovery;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Rings = 16;
  localparam int LossPermille = 10;

  hfh_tb_recov r ();

  int channels;
  longint target;
  longint next_position[MaxChannels];
  int second_ring[MaxChannels];

  function automatic int ring_of(input int channel);
    return channel % Rings;
  endfunction

  initial
    if (h.selected("top_recovery")) begin
      automatic int seed;
      automatic longint sent = 0;
      automatic longint lost_a = 0;
      automatic longint lost_b = 0;
      automatic longint delivered = 0;
      automatic longint recovered = 0;
      automatic int channel_index = 0;
      recovery_counts_t totals;
      channel_counts_t counts;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("messages=%d", target)) target = 100_000;
      if (!$value$plusargs("channels=%d", channels)) channels = 32;
      void'($urandom(seed));
      h.watchdog_limit = 4_000_000 + 40 * target;
      r.bring_up();

      // every channel in REQUEST mode, one in four on line A alone
      h.set_profile_mold(FeedProfile);
      for (int ring = 0; ring < Rings; ring++) h.set_ring(ring, 18, 0, 1, 0, 0);
      r.request_ring();
      for (int c = 0; c < channels; c++) begin
        r.set_channel(c, c % 2, c % 4 == 3 ? h.ArbAOnly : h.ArbAb, h.RecoverRequest, 8, 40, 3);
        void'(r.feed.open_session(c, 64'h5245_434f_5600_0000 | longint'(c), 16'h3031));
        r.subscribe(ring_of(c), c, h.UrgentGap);
        second_ring[c] = -1;
        if (c % 5 == 0) begin
          second_ring[c] = (c + 5) % Rings;
          r.subscribe(second_ring[c], c, h.UrgentGap);
        end
        next_position[c] = FirstSequence;
      end
      h.enable_ports(4'b1111);

      // packets round robin over the channels, each line losing 1% of them on its own
      while (sent < target) begin
        automatic int c = channel_index;
        automatic int count = $urandom_range(8, 1);
        automatic bit first_packet = next_position[c] == FirstSequence;
        automatic bit on_a = first_packet || $urandom_range(999) >= LossPermille;
        automatic bit on_b = first_packet || $urandom_range(999) >= LossPermille;
        if (longint'(count) > target - sent) count = int'(target - sent);
        if (!on_a) lost_a++;
        if (!on_b) lost_b++;
        r.send(c, next_position[c], count, on_a, on_b, 48, 48);
        next_position[c] += count;
        sent += count;
        channel_index = (channel_index + 1) % channels;
        if (channel_index == 0) h.wait_cycles(20);
      end

      // a heartbeat on both lines exposes a loss at the tail
      h.wait_macs();
      for (int c = 0; c < channels; c++) r.send(c, next_position[c], 0, 1, 1);
      for (int c = 0; c < channels; c++) begin
        r.wait_position(ring_of(c), c, next_position[c], 400_000, "top_recovery");
        if (second_ring[c] >= 0)
          r.wait_position(second_ring[c], c, next_position[c], 400_000, "top_recovery");
      end
      r.wait_idle();

      // every message once and in order is checked per record, the counters here
      r.recovery_counts(totals);
      for (int c = 0; c < channels; c++) begin
        r.channel_counts(c, counts);
        r.expect_settled(c, "top_recovery");
        if (counts.lost != 0 || counts.refused != 0 || counts.stale != 0)
          fail($sformatf(
               "channel %0d LOST %0d REFUSED %0d STALE %0d",
               c,
               counts.lost,
               counts.refused,
               counts.stale
               ));
        if (longint'(counts.messages) != next_position[c] - FirstSequence)
          fail($sformatf(
               "channel %0d MESSAGES %0d, the publisher sent %0d",
               c,
               counts.messages,
               next_position[c] - FirstSequence
               ));
        if (longint'(counts.recovered) != r.monitor.recovered[ring_of(c)][c])
          fail($sformatf(
               "channel %0d RECOVERED %0d, ring %0d holds %0d line R records",
               c,
               counts.recovered,
               ring_of(
                   c
               ),
               r.monitor.recovered[ring_of(
                   c
               )][c]
               ));
        delivered += r.monitor.messages[ring_of(c)][c];
        recovered += r.monitor.recovered[ring_of(c)][c];
      end
      if (longint'(totals.requests) != longint'(r.server.requests.size()))
        fail($sformatf(
             "REQUESTS %0d, the host read %0d request records",
             totals.requests,
             r.server.requests.size()
             ));
      if (totals.context_id != 0 || totals.generation != 0 || totals.session != 0 ||
          totals.credit != 0 || totals.format != 0)
        fail($sformatf(
             "responses dropped: context_id %0d generation %0d session %0d credit %0d",
             totals.context_id,
             totals.generation,
             totals.session,
             totals.credit
             ));
      if (recovered == 0) fail("no message was recovered");
      $display("top_recovery: %0d messages over %0d channels, %0d delivered once and in order",
               sent, channels, delivered);
      $display(
          "top_recovery: packets lost %0d on line A and %0d on line B, %0d requests, %0d timeouts, %0d response frames, %0d messages recovered, no GAP record",
          lost_a, lost_b, totals.requests, totals.timeouts, totals.responses, recovered);
      r.finish();
    end

endmodule
