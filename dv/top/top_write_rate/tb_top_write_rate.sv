module tb_top_write_rate;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Rings = HFH_CFG.num_rings;
  localparam int Channels = 8;
  localparam int Profile = 2;
  localparam int SizeLog2 = 20;
  localparam int CombineMode = 1;
  localparam int GlobalWriteLimit = 'h070;
  localparam int BeatLimit = 512;
  localparam int HostBursts = 64;
  localparam int ResponseCycles = 320;
  localparam int RoundBursts = 64;
  localparam int Rounds = 24;
  localparam int SettleCycles = 2500;
  localparam int TargetCyclesPerRound = 321;
  localparam real TargetBytesPerCycle = 51.04;
  localparam real GbpsPerBytePerCycle = 8.0 * 0.32;

  // The full size buffers the whole input, because 16 rings take every message at 51 bytes per
  // cycle between them. The pnr size has 1,024 cells, so its ports are paced to a little above
  // what four rings take and fewer packets are sent, and its buffer is not exhausted.
  localparam bit FullSize = Rings >= 16;
  localparam int Packets = FullSize ? 60 : 22;
  localparam int LoadPercent = FullSize ? 100 : 38;
  localparam int CapKib = HFH_CFG.num_cells / 16 / 4;
  localparam int ReserveKib = HFH_CFG.num_cells / 16 / 32;

  longint next_sequence[Channels];

  // bursts of the run in AW order, with the bytes strobed by their W beats
  longint cycle = 0;
  bit watching = 0;
  longint aw_at[$];
  bit aw_data[$];
  int strobed[$];
  int w_burst = 0;
  longint b_due[MaxIds][$];
  int late_responses = 0;

  function automatic int unsigned group_of(input int channel);
    return h.ip($sformatf("239.7.0.%0d", channel));
  endfunction

  always @(posedge h.clk) begin
    cycle++;
    if (watching) begin
      if (h.m_axi_req.aw_valid && h.m_axi_rsp.aw_ready) begin
        aw_at.push_back(cycle);
        aw_data.push_back(h.host.ring_of_addr(h.m_axi_req.aw.addr) >= 0);
        b_due[h.m_axi_req.aw.id].push_back(cycle + ResponseCycles);
      end
      if (h.m_axi_req.w_valid && h.m_axi_rsp.w_ready) begin
        while (strobed.size() <= w_burst) strobed.push_back(0);
        strobed[w_burst] += $countones(h.m_axi_req.w.strb);
        if (h.m_axi_req.w.last) w_burst++;
      end
      if (h.m_axi_rsp.b_valid && h.m_axi_req.b_ready) begin
        automatic int id = int'(h.m_axi_rsp.b.id);
        if (b_due[id].size() == 0 || b_due[id].pop_front() != cycle) late_responses++;
      end
    end
  end

  task automatic set_timers(input int publish_timer, input int combine_timer);
    for (int r = 0; r < Rings; r++) begin
      h.reg_write(h.ring_base(r) + h.RingPublishTimer, publish_timer);
      h.reg_write(h.ring_base(r) + h.RingCombineTimer, combine_timer);
    end
  endtask

  // one message per packet, the packets of a port's two channels in turn
  task automatic send();
    for (int k = 0; k < Packets; k++)
      for (int port = 0; port < Ports; port++)
        for (int pick = 0; pick < 2; pick++) begin
          automatic int c = 2 * port + pick;
          automatic int length = $urandom_range(900, 1400);
          automatic int wire_bytes = 62 + 20 + length + WireOverheadBytes;
          h.mac[port].push(
              h.packet(
              port, c, h.LineA, Profile, next_sequence[c], 1, length, group_of(c), 35000 + c),
              wire_bytes * (100 - LoadPercent) / LoadPercent);
          next_sequence[c]++;
        end
  endtask

  // one short packet per channel after the window, so every ring names the tail it dropped
  task automatic send_tail();
    for (int port = 0; port < Ports; port++)
      for (int pick = 0; pick < 2; pick++) begin
        automatic int c = 2 * port + pick;
        h.mac[port].push(
            h.packet(port, c, h.LineA, Profile, next_sequence[c], 1, 64, group_of(c), 35000 + c));
        next_sequence[c]++;
      end
    h.wait_macs();
    h.wait_quiet();
  endtask

  task automatic run(input string name, input int write_bursts, input int hold_bursts,
                     output bit met);
    longint start;
    int first;
    int last;
    longint cycles;
    longint bytes = 0;
    longint drops = 0;
    int partial = 0;
    real per_round;
    real rate;

    h.reg_write(GlobalWriteLimit, write_bursts | (BeatLimit << 16));
    h.host.aw_hold_bursts = hold_bursts;
    set_timers(0, 0);
    aw_at.delete();
    aw_data.delete();
    strobed.delete();
    w_burst = 0;
    for (int id = 0; id < MaxIds; id++) b_due[id].delete();
    start = cycle;
    watching = 1;
    send();

    // the window starts at the first AW from the settling time on
    while (aw_at.size() == 0 || aw_at[$] < start + SettleCycles) @(posedge h.clk);
    first = aw_at.size() - 1;
    last  = first + Rounds * RoundBursts;
    while (aw_at.size() <= last || w_burst < last) begin
      if (h.mac[0].idle() && cycle > aw_at[$] + 4 * ResponseCycles)
        fail($sformatf(
             "%s: the traffic ended after %0d of %0d bursts of the window",
             name,
             aw_at.size() - 1 - first,
             Rounds * RoundBursts
             ));
      @(posedge h.clk);
    end
    cycles = aw_at[last] - aw_at[first];
    for (int i = first; i < last; i++)
      if (aw_data[i]) begin
        bytes += strobed[i];
        if (strobed[i] != 256) partial++;
      end
    per_round = real'(cycles) / real'(Rounds);
    rate = real'(bytes) / real'(cycles);
    $display(
        "write rate, %s, %0d rings: %0.1f cycles per round of %0d bursts, %0.2f bytes per cycle (%0.1f Gb/s), %0d bursts below 256 bytes",
        name, Rings, per_round, RoundBursts, rate, rate * GbpsPerBytePerCycle, partial);
    $display(
        "write rate, %s: target at most %0d cycles per round and at least %0.2f bytes per cycle",
        name, TargetCyclesPerRound, TargetBytesPerCycle);
    met = per_round <= real'(TargetCyclesPerRound) && rate >= TargetBytesPerCycle;

    // the timers publish the rest once the window is over
    set_timers(1, 1);
    h.wait_quiet();
    watching = 0;
    if (late_responses > 0)
      fail($sformatf(
           "%0d write responses came other than %0d cycles after their AW",
           late_responses,
           ResponseCycles
           ));
    send_tail();
    h.check_records(1);
    for (int r = 0; r < Rings; r++) begin
      logic [31:0] value;
      h.check_ring(r);
      h.reg_read(h.ring_base(r) + h.RingDrops, value);
      drops += value;
    end
    $display(
        "write rate, %s: most bursts outstanding %0d, most beats %0d, %0d items dropped at the ring queues so far",
        name, h.host.max_bursts, h.host.max_beats, drops);
  endtask

  initial
    if (h.selected("top_write_rate")) begin
      automatic int seed;
      bit limited;
      bit held;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = FullSize ? 500_000 : 150_000;
      h.host.latency = ResponseCycles;
      h.host.jitter = 0;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      // Every ring takes every message, so its queues overflow and delivery drops items behind
      // GAP records, as the ring queues never hold up sequencing.
      for (int r = 0; r < Rings; r++) begin
        h.set_ring(r, SizeLog2, CombineMode, 0, 0, 0, 0);
        h.relax_ring(r);
      end
      for (int c = 0; c < Channels; c++) begin
        automatic int port = c / 2;
        h.map_group(port, group_of(c), 35000 + c, c, h.LineA);
        h.set_channel(c, Profile, h.ArbAOnly, 2000, h.RecoverNone, 3, ReserveKib, CapKib);
        for (int r = 0; r < Rings; r++) h.subscribe(r, c, 1, 0);
        hfh_top_session(c, 64'h5752_5400_0000_0000 | longint'(c), 16'h0);
        next_sequence[c] = 1;
      end
      h.enable_ports(4'b1111);

      run("WRITE_LIMIT 64 bursts", 64, 0, limited);
      run("WRITE_LIMIT 256 bursts, host accepting 64", 256, HostBursts, held);

      for (int p = 0; p < Ports; p++) h.check_port(p);
      for (int c = 0; c < Channels; c++) h.check_stats(c);
      if (!limited) miss("write-limit-rate", "write rate below target with WRITE_LIMIT 64 bursts");
      if (!held)
        miss("held-host-rate", "write rate below target with the host accepting 64 bursts");
      h.finish();
    end

endmodule
