module tb_top_long_short;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Channels = 4;
  localparam int FirstChannel = 8;
  localparam int Ring = 3;
  localparam int Profile = 2;
  localparam int Pairs = 160;
  localparam int ShortBytes = 24;
  // beyond this the reference model names the first copy to complete as the winner
  localparam int NearTie = 2;

  longint next_sequence[Channels];
  int decided = 0;
  int spread_max = 0;

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.7.%0d.%0d", line, channel));
  endfunction

  // the cycle whose edge accepts the last beat of a frame that starts at start_units
  function automatic longint last_beat_cycle(input longint start_units, input int bytes);
    longint ready = start_units + WireUnitsPerByte * longint'(bytes);
    return (ready + WireUnitsPerCycle - 1) / WireUnitsPerCycle;
  endfunction

  // A sends a long and a short message in one frame, B the same two in two frames, so B's
  // short copy completes a few cycles after A's while A's copy still follows the long one
  task automatic long_then_short(input int index, input int spread);
    int c = index % Channels;
    int channel = FirstChannel + c;
    int long_bytes = $urandom_range(400, 1400);
    int frame_a;
    int frame_b_long;
    int frame_b_short;
    int length_a;
    int length_b_long;
    int length_b_short;
    longint start_a;
    longint start_b;
    longint end_a;
    longint end_b;

    hfh_top_build_begin(0, channel, h.LineA, Profile, next_sequence[c]);
    if (hfh_top_build_message(long_bytes) == 0 || hfh_top_build_message(ShortBytes) == 0)
      fail("message does not fit");
    frame_a = hfh_top_build_end(group_of(channel, 0), 35000 + channel, 0);
    hfh_top_build_begin(1, channel, h.LineB, Profile, next_sequence[c]);
    if (hfh_top_build_message(long_bytes) == 0) fail("message does not fit");
    frame_b_long = hfh_top_build_end(group_of(channel, 1), 35000 + channel, 0);
    hfh_top_build_begin(1, channel, h.LineB, Profile, next_sequence[c] + 1);
    if (hfh_top_build_message(ShortBytes) == 0) fail("message does not fit");
    frame_b_short = hfh_top_build_end(group_of(channel, 1), 35000 + channel, 0);
    next_sequence[c] += 2;

    length_a = hfh_top_frame_length(frame_a);
    length_b_long = hfh_top_frame_length(frame_b_long);
    length_b_short = hfh_top_frame_length(frame_b_short);

    // B starts so that its short frame ends spread cycles after A's frame
    start_a = (h.cycle + 40) * WireUnitsPerCycle;
    start_b = start_a + longint'(spread) * WireUnitsPerCycle - WireUnitsPerByte * longint'(
        length_b_long + WireOverheadBytes + length_b_short - length_a);
    end_a = last_beat_cycle(start_a, length_a);
    end_b = last_beat_cycle(
        start_b + WireUnitsPerByte * longint'(length_b_long + WireOverheadBytes), length_b_short);
    if (end_b - end_a > NearTie) decided++;
    if (end_b - end_a > spread_max) spread_max = int'(end_b - end_a);

    h.mac[0].wire_free = start_a;
    h.mac[1].wire_free = start_b;
    h.mac[0].push(frame_a);
    h.mac[1].push(frame_b_long);
    h.mac[1].push(frame_b_short);
    h.wait_macs();
    h.wait_cycles($urandom_range(0, 60));
  endtask

  initial
    if (h.selected("top_long_short")) begin
      automatic int seed;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 400_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16);
      for (int c = 0; c < Channels; c++) begin
        automatic int channel = FirstChannel + c;
        h.map_group(0, group_of(channel, 0), 35000 + channel, channel, h.LineA);
        h.map_group(1, group_of(channel, 1), 35000 + channel, channel, h.LineB);
        h.set_channel(channel, Profile, h.ArbAb, 2000, h.RecoverNone, 3, 16, 128);
        h.subscribe(Ring, channel, 1, h.UrgentGap);
        hfh_top_session(channel, 64'h4c4f_4e47_0000_0000 | longint'(channel), 16'h5348);
        next_sequence[c] = 1;
      end
      h.enable_ports(4'b0011);

      for (int k = 0; k < Pairs; k++) long_then_short(k, $urandom_range(NearTie + 1, 12));
      h.wait_quiet();

      h.show_counts(FirstChannel + Channels, 2);
      h.check_records(1);
      for (int c = 0; c < Channels; c++) h.check_stats(FirstChannel + c);
      h.check_port(0);
      h.check_port(1);
      h.check_ring(Ring);
      // one SESSION record per channel, then the two messages of each pair
      if (hfh_top_records_matched(Ring) != 2 * Pairs + Channels)
        fail($sformatf(
             "ring %0d matched %0d records, expected %0d",
             Ring,
             hfh_top_records_matched(
                 Ring
             ),
             2 * Pairs + Channels
             ));
      if (decided < Pairs / 2)
        fail($sformatf("only %0d of %0d short copies on B ended beyond the near tie", decided, Pairs
             ));
      $display("top_long_short: %0d pairs, %0d with B's short copy %0d to %0d cycles behind A's",
               Pairs, decided, NearTie + 1, spread_max);
      $display("near ties delivered from the other line: %0d", hfh_top_swaps());
      h.finish();
    end

endmodule
