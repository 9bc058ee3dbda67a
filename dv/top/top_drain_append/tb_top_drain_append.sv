module tb_top_drain_append;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 6;
  localparam int Ring = 12;
  localparam int Channel = 30;
  localparam int Window = 300;
  localparam int PerPacket = 5;
  localparam int HeldPackets = 4;
  localparam int Rounds = 32;
  localparam int Stride = (3 + HeldPackets) * PerPacket;
  localparam int Near = 2;

  int unsigned group[2];

  // on lane 1: when the held run's last item drains, and when the next packet is first held
  longint run_first = 0;
  longint next_first = 0;
  longint last_drain = -1;
  longint first_hold = -1;
  bit watching = 0;

  always @(posedge h.clk)
    if (watching) begin
      automatic hfh_flit_t drained = h.dut.gen_lane[1].u_gap.drain_flit_o;
      automatic hfh_hold_t held = h.dut.gen_lane[1].u_gap.hold_i;
      if (h.dut.gen_lane[1].u_gap.drain_valid_o && h.dut.gen_lane[1].u_gap.drain_ready_i &&
          drained.sop && int'(drained.item.channel) == Channel &&
          longint'(drained.item.position) >= run_first &&
          longint'(drained.item.position) < next_first)
        last_drain = h.cycle;
      if (first_hold < 0 && h.dut.gen_lane[1].u_gap.hold_valid_i && held.flit.sop &&
          int'(held.channel) == Channel && longint'(held.flit.item.position) >= next_first)
        first_hold = h.cycle;
    end

  task automatic send(input int line, input longint first, input longint start_cycle);
    int port = 2 + line;
    if (start_cycle >= 0) h.mac[port].wire_free = start_cycle * WireUnitsPerCycle;
    h.mac[port].push(h.packet(port, Channel, line, Profile, first, PerPacket, 24, group[line], 36600
                     ), 0);
  endtask

  initial
    if (h.selected("top_drain_append")) begin
      automatic int seed;
      automatic int nearest = 1 << 30;
      automatic int hits = 0;
      automatic int appended = 0;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 600_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      h.set_ring(Ring, 20);
      group[0] = h.ip("239.11.0.30");
      group[1] = h.ip("239.11.1.30");
      h.map_group(2, group[0], 36600, Channel, h.LineA);
      h.map_group(3, group[1], 36600, Channel, h.LineB);
      h.set_channel(Channel, Profile, h.ArbAb, Window, h.RecoverNone, 3, 16, 128);
      h.subscribe(Ring, Channel, 1, h.UrgentGap);
      hfh_top_session(Channel, 64'h4452_4150_5045_4e44, 16'h0);
      h.enable_ports(4'b1100);

      // each round: A loses one packet and holds a run of four behind it, B fills the gap, and A's
      // next packet at E follows the fill by a delay that grows two cycles per round
      for (int round = 0; round < Rounds; round++) begin
        automatic longint base = 1 + longint'(round) * Stride;
        automatic longint start;
        send(h.LineA, base, -1);
        for (int k = 2; k < 2 + HeldPackets; k++) send(h.LineA, base + k * PerPacket, -1);
        h.wait_macs();
        h.wait_cycles(200);
        start = h.cycle + 50;
        last_drain = -1;
        first_hold = -1;
        run_first = base + 2 * PerPacket;
        next_first = base + (2 + HeldPackets) * PerPacket;
        watching = 1;
        send(h.LineB, base + PerPacket, start);
        send(h.LineA, base + (2 + HeldPackets) * PerPacket, start + 2 * round);
        h.wait_macs();
        h.wait_cycles(300);
        watching = 0;
        if (last_drain < 0) fail($sformatf("round %0d drained nothing", round));
        if (first_hold >= 0) begin
          automatic int distance = int'(first_hold - last_drain);
          if (distance < 0) distance = -distance;
          if (first_hold - last_drain < -longint'(Near)) appended++;
          if (distance < nearest) nearest = distance;
          if (distance <= Near) hits++;
        end
        $display("round %0d: last drained item at %0d, first hold after it at %0d", round,
                 last_drain, first_hold);
        h.check_records(0);
      end

      h.wait_quiet();
      h.check_records(1);
      h.check_stats(Channel);
      h.check_port(2);
      h.check_port(3);
      h.check_ring(Ring);
      $display(
          "next packet held within %0d cycles of the run's last drained item in %0d rounds, earlier in %0d, nearest %0d",
          Near, hits, appended, nearest);
      if (hits == 0) fail("no round held a message at E near the end of the drain");
      h.finish();
    end

endmodule
