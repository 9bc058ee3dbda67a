module tb_gap_review;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Rounds = 2;
  localparam int FirstChannel = 21;
  localparam int FirstRing = 6;
  localparam int Profile = 5;
  localparam int PerPacket = 50;
  localparam int Packets = 120;
  localparam int LostPacket = 4;
  localparam int LagCycles = 3000;
  localparam real LeastShrink = 0.24;

  int unsigned group[Rounds][2];

  // drained positions of lane 0 against the last position that line A has completed. Every
  // message at E joins the drain while the channel drains, so the drain can follow line A to its
  // end, and only the catch-up after the fill measures how fast a held run shrinks.
  bit measuring = 0;
  int a_frames = 0;
  longint a_last = 0;
  longint catch_start = -1;
  longint catch_end = -1;
  longint start_position;
  longint start_arrived;
  longint end_position;
  longint end_arrived;

  always @(posedge h.clk) begin
    if (measuring && h.mac_axis[0].tvalid && h.mac_tready[0] && h.mac_axis[0].tlast) begin
      a_frames++;
      a_last = longint'(a_frames + (a_frames > LostPacket ? 1 : 0)) * PerPacket;
    end
    if (measuring && catch_end < 0 && h.dut.gen_lane[0].u_gap.drain_valid_o &&
        h.dut.gen_lane[0].u_gap.drain_ready_i && h.dut.gen_lane[0].u_gap.drain_flit_o.sop) begin
      automatic longint position = longint'(h.dut.gen_lane[0].u_gap.drain_flit_o.item.position);
      if (catch_start < 0 && position > longint'(LostPacket + 1) * PerPacket) begin
        catch_start = h.cycle;
        start_position = position;
        start_arrived = a_last;
      end else if (catch_start >= 0 && a_last - position <= PerPacket) begin
        catch_end = h.cycle;
        end_position = position;
        end_arrived = a_last;
      end
    end
  end

  // the port pair full of 24-byte messages, A loses one packet early and B trails far enough that
  // a long run is held before its copy fills the gap
  task automatic drain_round(input int round, output real drain_rate, output real shrink_rate);
    int channel = FirstChannel + round;
    longint span;
    a_frames = 0;
    a_last = 0;
    catch_start = -1;
    catch_end = -1;
    h.mac[1].wire_free = (h.cycle + LagCycles) * 625;
    measuring = 1;
    for (int k = 0; k < Packets; k++)
      for (int line = 0; line < 2; line++)
        if (!(line == 0 && k == LostPacket))
          h.mac[line].push(h.packet(
                           line,
                           channel,
                           line,
                           Profile,
                           1 + longint'(k) * PerPacket,
                           PerPacket,
                           24,
                           group[round][line],
                           38000 + channel
                           ), 0);
    h.wait_quiet();
    measuring = 0;

    if (catch_start < 0 || catch_end < 0)
      fail($sformatf("round %0d: the held run never caught up with line A", round));
    span = catch_end - catch_start + 1;
    drain_rate = real'(end_position - start_position + 1) / real'(span);
    shrink_rate = real'((start_arrived - start_position) - (end_arrived - end_position)) /
        real'(span);
    $display("round %0d drain: positions %0d to %0d in %0d cycles, %0.3f items per cycle", round,
             start_position, end_position, span, drain_rate);
    $display("round %0d drain: backlog %0d items at the fill, %0d at the catch-up, %0.3f per cycle",
             round, start_arrived - start_position, end_arrived - end_position, shrink_rate);
  endtask

  initial
    if (h.selected("gap_review")) begin
      automatic int seed;
      real drain_rate[Rounds];
      real shrink_rate[Rounds];

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 900_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      // round 0 delivers to a low-latency ring, round 1 to a write-combining ring
      h.set_profile_mold(Profile);
      for (int round = 0; round < Rounds; round++) begin
        automatic int channel = FirstChannel + round;
        group[round][0] = h.ip($sformatf("239.8.0.%0d", channel));
        group[round][1] = h.ip($sformatf("239.8.1.%0d", channel));
        h.set_ring(FirstRing + round, 20, round);
        h.map_group(0, group[round][0], 38000 + channel, channel, h.LineA);
        h.map_group(1, group[round][1], 38000 + channel, channel, h.LineB);
        h.set_channel(channel, Profile, h.ArbAb, 100, h.RecoverNone, 3, 16, 128);
        h.subscribe(FirstRing + round, channel, 1, h.UrgentGap);
        hfh_top_session(channel, 64'h4452_4149_4e00_0000 | longint'(channel), 16'h0);
      end
      h.enable_ports(4'b0011);

      for (int round = 0; round < Rounds; round++)
      drain_round(round, drain_rate[round], shrink_rate[round]);

      h.check_records(1);
      for (int round = 0; round < Rounds; round++) h.check_stats(FirstChannel + round);
      h.check_port(0);
      h.check_port(1);
      for (int round = 0; round < Rounds; round++) h.check_ring(FirstRing + round);
      for (int round = 0; round < Rounds; round++)
      if (shrink_rate[round] < LeastShrink)
        fail($sformatf(
             "round %0d: the run shrank by %0.3f items per cycle beyond its appends, below %0.2f",
             round,
             shrink_rate[round],
             LeastShrink
             ));
      h.finish();
    end

endmodule
