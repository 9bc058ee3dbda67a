module tb_top_ab_split;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Channels = 3;
  localparam int FirstChannel = 20;
  localparam int Ring = 7;
  localparam int Profile = 2;
  localparam int Messages = 500;
  localparam int LossPercent = 8;

  typedef struct {
    int channel;
    int first;
    int count;
    bit dropped;
  } chunk_t;

  int length_of[Channels][Messages];
  bit lost_on_a[Channels][Messages];

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.2.%0d.%0d", line, channel));
  endfunction

  // one line's packets of every channel, each channel in order, the channels interleaved
  function automatic void split(input int line, output chunk_t packets[$]);
    chunk_t per_channel[Channels][$];
    int taken[Channels];
    packets.delete();
    for (int c = 0; c < Channels; c++) begin
      int position = 0;
      taken[c] = 0;
      while (position < Messages) begin
        chunk_t chunk;
        chunk.channel = c;
        chunk.first   = position;
        chunk.count   = $urandom_range(1, 8);
        if (position + chunk.count > Messages) chunk.count = Messages - position;
        chunk.dropped = 0;
        per_channel[c].push_back(chunk);
        position += chunk.count;
      end
    end
    forever begin
      int left[$];
      for (int c = 0; c < Channels; c++) if (taken[c] < per_channel[c].size()) left.push_back(c);
      if (left.size() == 0) break;
      begin
        int c = left[$urandom_range(left.size()-1)];
        packets.push_back(per_channel[c][taken[c]]);
        taken[c]++;
      end
    end
  endfunction

  initial
    if (h.selected("top_ab_split")) begin
      automatic int seed;
      chunk_t line_packets[2][$];
      stats_t counters;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 600_000;
      hfh_top_reset();
      h.host.aw_ready_percent = 85;
      h.host.w_ready_percent  = 85;
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16, 0, 1, 0, 1);
      for (int c = 0; c < Channels; c++) begin
        h.map_group(0, group_of(c, 0), 31000 + c, FirstChannel + c, h.LineA);
        h.map_group(1, group_of(c, 1), 31000 + c, FirstChannel + c, h.LineB);
        h.set_channel(FirstChannel + c, Profile, h.ArbAb, 2000, h.RecoverNone, 3, 16, 128);
        h.subscribe(Ring, FirstChannel + c, 2, h.UrgentHeartbeat | h.UrgentGap);
        hfh_top_session(FirstChannel + c, 64'h5350_4c49_5400_0000 | longint'(c), 16'h4142);
        for (int i = 0; i < Messages; i++) begin
          length_of[c][i] = $urandom_range(3) == 0 ? $urandom_range(60, 200) :
              $urandom_range(24, 40);
          lost_on_a[c][i] = 0;
        end
      end
      h.enable_ports(4'b0011);

      // the same messages in other packet boundaries on each line, with losses on one line only
      split(0, line_packets[0]);
      split(1, line_packets[1]);
      foreach (line_packets[0][k])
      if (line_packets[0][k].first > 0 && $urandom_range(99) < LossPercent) begin
        line_packets[0][k].dropped = 1;
        for (int i = 0; i < line_packets[0][k].count; i++)
        lost_on_a[line_packets[0][k].channel][line_packets[0][k].first+i] = 1;
      end
      foreach (line_packets[1][k])
      if (line_packets[1][k].first > 0 && $urandom_range(99) < LossPercent) begin
        automatic bit covered = 1;
        for (int i = 0; i < line_packets[1][k].count; i++)
        if (lost_on_a[line_packets[1][k].channel][line_packets[1][k].first+i]) covered = 0;
        line_packets[1][k].dropped = covered;
      end

      // random idle on each line, so the skew drifts and either line leads at times
      for (int line = 0; line < 2; line++)
      foreach (line_packets[line][k]) begin
        automatic chunk_t chunk = line_packets[line][k];
        automatic int c = chunk.channel;
        automatic int frame;
        hfh_top_build_begin(line, FirstChannel + c, line, Profile, 64'd1 + longint'(chunk.first));
        for (int i = 0; i < chunk.count; i++)
        if (hfh_top_build_message(length_of[c][chunk.first+i]) == 0) fail("message does not fit");
        frame = hfh_top_build_end(group_of(c, line), 31000 + c, line == 1 && k % 5 == 0 ? 17 : 0);
        if (!chunk.dropped) h.mac[line].push(frame, $urandom_range(0, 400));
      end
      h.wait_quiet();

      h.check_records(1);
      for (int c = 0; c < Channels; c++) begin
        h.check_stats(FirstChannel + c);
        h.stats(FirstChannel + c, counters);
        if (counters.dup_a == 0 || counters.dup_b == 0)
          fail($sformatf("channel %0d saw no duplicate on one line", FirstChannel + c));
        if (counters.lost != 0)
          fail($sformatf("channel %0d lost %0d gaps", FirstChannel + c, counters.lost));
        $display("stats(ch=%0d): dup_a %0d dup_b %0d gaps %0d recovered %0d lost %0d line_down %0d",
                 FirstChannel + c, counters.dup_a, counters.dup_b, counters.gaps,
                 counters.recovered, counters.lost, counters.line_down);
      end
      h.check_port(0);
      h.check_port(1);
      h.check_ring(Ring);
      $display("near ties delivered from the other line: %0d", hfh_top_swaps());
      h.finish();
    end

endmodule
