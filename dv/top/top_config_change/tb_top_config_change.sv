module tb_top_config_change;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int BackgroundPerPair = 8;
  localparam int MessageBytes = 24;
  localparam int OldProfile = 2;
  localparam int NewProfile = 3;
  localparam int GapWindow = 8;
  localparam int PacketsPerStep = 6;

  bit feeding = 0;
  longint next_sequence[64];
  int profile_of[64];

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.8.%0d.%0d", line, channel));
  endfunction

  function automatic int test_channel(input int pair);
    return 32 * pair;
  endfunction

  function automatic int ring_of(input int channel);
    return channel % 32 == 0 ? 4 + channel / 32 : channel % 4;
  endfunction

  // background channels of both pairs at about 60% of line rate, both lines sent together
  task automatic feed();
    while (feeding) begin
      for (int pair = 0; pair < 2; pair++)
      if (h.mac[2*pair].queue.size() < 2) begin
        automatic int c = 32 * pair + 1 + $urandom_range(BackgroundPerPair - 1);
        automatic int count = $urandom_range(10, 50);
        automatic int idle = (62 + 20 + count * MessageBytes + WireOverheadBytes) * 2 / 3;
        for (int line = 0; line < 2; line++)
        h.mac[2*pair+line].push(h.packet(
                                2 * pair + line,
                                c,
                                line,
                                OldProfile,
                                next_sequence[c],
                                count,
                                MessageBytes,
                                group_of(
                                    c, line
                                ),
                                36000 + c
                                ), idle);
        next_sequence[c] += count;
      end
      @(posedge h.clk);
    end
  endtask

  task automatic wait_sent(input int port, input int frame);
    bit pending;
    do begin
      @(posedge h.clk);
      pending = h.mac[port].active && h.mac[port].current.frame == frame;
      foreach (h.mac[port].queue[i]) if (h.mac[port].queue[i].frame == frame) pending = 1;
    end while (pending);
  endtask

  // A packet of the test channel goes out on line B first and on line A once B's copy has
  // left the MAC, so B wins while the channel is AB and A only wins under A_ONLY.
  task automatic send(input int pair, input int count, input bit skip = 0);
    automatic int c = test_channel(pair);
    int frame;
    if (!skip) begin
      frame = h.packet(
          2 * pair + 1,
          c,
          h.LineB,
          profile_of[c],
          next_sequence[c],
          count,
          MessageBytes,
          group_of(
              c, h.LineB
          ),
          36000 + c
      );
      h.mac[2*pair+1].push(frame);
      wait_sent(2 * pair + 1, frame);
      h.mac[2*pair].push(h.packet(
                         2 * pair,
                         c,
                         h.LineA,
                         profile_of[c],
                         next_sequence[c],
                         count,
                         MessageBytes,
                         group_of(
                             c, h.LineA
                         ),
                         36000 + c
                         ));
    end
    next_sequence[c] += count;
  endtask

  // Every record of the channel is read before the commit, so every message sent so far was
  // judged with the old settings. The model takes the commit only after PENDING has cleared.
  task automatic settle(input int pair);
    automatic int c = test_channel(pair);
    automatic longint limit = h.cycle + 100_000;
    do begin
      h.wait_cycles(200);
      h.check_records(0);
      if (h.cycle > limit)
        fail($sformatf("channel %0d records were not read before the commit", c));
    end while (hfh_top_unread(
        ring_of(c), c
    ) != 0);
  endtask

  task automatic step(input int pair, input int arbitration, input int recovery, input string what);
    automatic int c = test_channel(pair);
    automatic longint records_before = hfh_top_records_matched(ring_of(c));
    settle(pair);
    h.set_channel(c, profile_of[c], arbitration, GapWindow, recovery, 3, 16, 128);
    $display("top_config_change: channel %0d %s committed at cycle %0d, %0d records before it", c,
             what, h.cycle, hfh_top_records_matched(ring_of(c)) - records_before);
    for (int k = 0; k < PacketsPerStep; k++) send(pair, $urandom_range(1, 20));
  endtask

  initial
    if (h.selected("top_config_change")) begin
      automatic int seed;
      stats_t counters;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 1_500_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      // the second profile differs only in the byte order of the sequence number, so a packet
      // framed with the wrong one names other positions
      h.set_profile_mold(OldProfile);
      h.set_profile(NewProfile, 20, 0, 10, 10, 8, 0, 18, 2, 1, 0, 2, 1, 2, 0, 1);
      for (int r = 0; r < 6; r++) h.set_ring(r, 16);
      for (int pair = 0; pair < 2; pair++)
      for (int k = 0; k <= BackgroundPerPair; k++) begin
        automatic int c = 32 * pair + k;
        h.map_group(2 * pair, group_of(c, 0), 36000 + c, c, h.LineA);
        h.map_group(2 * pair + 1, group_of(c, 1), 36000 + c, c, h.LineB);
        h.set_channel(c, OldProfile, h.ArbAb, GapWindow, k == 0 ? h.RecoverRequest : h.RecoverNone,
                      3, 16, 128);
        h.subscribe(ring_of(c), c, 1, 0);
        hfh_top_session(c, 64'h4346_4700_0000_0000 | longint'(c), 16'h0);
        next_sequence[c] = 1;
        profile_of[c] = OldProfile;
      end
      h.enable_ports(4'b1111);

      feeding = 1;
      fork
        feed();
      join_none

      // each test channel runs with its old settings, then takes one change at a time
      for (int pair = 0; pair < 2; pair++) begin
        automatic int c = test_channel(pair);
        for (int k = 0; k < PacketsPerStep; k++) send(pair, $urandom_range(1, 20));
        profile_of[c] = NewProfile;
        step(pair, h.ArbAb, h.RecoverRequest, "profile 2 to 3");
        step(pair, h.ArbAOnly, h.RecoverRequest, "arbitration AB to A_ONLY");
        step(pair, h.ArbAOnly, h.RecoverNone, "recovery REQUEST to NONE");

        // a packet lost on both lines: only NONE turns it into a GAP record at window expiry
        send(pair, 5, 1);
        send(pair, 5);
        h.wait_cycles((GapWindow + 2) * 320);
        send(pair, 5);
      end

      feeding = 0;
      h.wait_quiet();
      h.check_records(1);
      for (int pair = 0; pair < 2; pair++) begin
        automatic int c = test_channel(pair);
        h.check_stats(c);
        h.stats(c, counters);
        if (counters.gaps == 0) fail($sformatf("channel %0d: GAPS 0 after the lost packet", c));
        $display(
            "top_config_change: channel %0d, %0d records compared, dup_a %0d dup_b %0d gaps %0d lost %0d",
            c, hfh_top_records_matched(ring_of(c)), counters.dup_a, counters.dup_b, counters.gaps,
            counters.lost);
      end
      for (int p = 0; p < Ports; p++) h.check_port(p);
      h.finish();
    end

endmodule
