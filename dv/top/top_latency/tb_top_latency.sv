module tb_top_latency;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Channels = 64;
  localparam int Profile = 2;
  localparam int MessageBytes = 24;
  localparam int WarmupCycles = 8000;
  localparam int MeasureCycles = 30000;
  localparam int TargetCycles = 48;

  longint next_sequence[Channels];

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.6.%0d.%0d", line, channel));
  endfunction

  // 80% of line rate on every port: each packet on both lines of its pair, B behind A
  task automatic load(input int cycles);
    longint stop = h.cycle + cycles;
    for (int pair = 0; pair < 2; pair++) h.mac[2*pair+1].wire_free = (h.cycle + 40) * 625;
    while (h.cycle < stop) begin
      for (int pair = 0; pair < 2; pair++)
      if (h.mac[2*pair].queue.size() < 4) begin
        automatic int c = 32 * pair + $urandom_range(31);
        automatic int count = $urandom_range(10, 60);
        automatic int frame_bytes = 62 + 20 + count * MessageBytes;
        automatic int idle = (frame_bytes + WireOverheadBytes) / 4;
        for (int line = 0; line < 2; line++)
        h.mac[2*pair+line].push(h.packet(
                                2 * pair + line,
                                c,
                                line,
                                Profile,
                                next_sequence[c],
                                count,
                                MessageBytes,
                                group_of(
                                    c, line
                                ),
                                34000 + c
                                ), idle);
        next_sequence[c] += count;
      end
      @(posedge h.clk);
    end
  endtask

  task automatic measure(input int rings);
    longint drops = 0;
    longint above;
    hfh_tb_stage_pkg::start();
    hfh_top_warmup(h.cycle + WarmupCycles);
    load(WarmupCycles + MeasureCycles);
    h.wait_quiet();
    h.check_records(1);
    for (int r = 0; r < rings; r++) begin
      logic [31:0] value;
      h.reg_read(h.ring_base(r) + h.RingDrops, value);
      drops += value;
    end
    above = hfh_top_latency_above(TargetCycles);
    $display("latency, %0d low-latency rings, 80%% load of %0d-byte messages: %0d messages", rings,
             MessageBytes, hfh_top_latency_count());
    $display("latency p50 %0d, p99 %0d, p99.9 %0d, max %0d cycles, %0d above %0d, %0d ring drops",
             hfh_top_latency_at(500), hfh_top_latency_at(990), hfh_top_latency_at(999),
             hfh_top_latency_at(1000), above, TargetCycles, drops);
    $display("write slots: most bursts outstanding %0d, most beats %0d, mean at AW %0d",
             h.host.max_bursts, h.host.max_beats,
             h.host.bursts_issued ? h.host.outstanding_sum / h.host.bursts_issued : 0);
    hfh_tb_stage_pkg::take_model();
    hfh_tb_stage_pkg::report($sformatf("%0d rings", rings));
    if (hfh_tb_stage_pkg::errors > 0 || hfh_tb_stage_pkg::untraced > 0)
      fail($sformatf("%0d rings: the stage monitor could not trace every measured record", rings));
    hfh_tb_stage_pkg::enabled = 0;
    hfh_tb_stage_pkg::clear();
    if (hfh_top_latency_count() < 1000) fail("too few messages measured");
    if (drops > 0) fail($sformatf("%0d rings: %0d ring drops at 80%% load", rings, drops));
    if (above > 0)
      miss("latency", $sformatf(
           "%0d rings: %0d messages above %0d cycles", rings, above, TargetCycles));
  endtask

  initial
    if (h.selected("top_latency")) begin
      automatic int seed;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 400_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      for (int r = 0; r < 16; r++) begin
        h.set_ring(r, 18);
        h.relax_ring(r);
      end
      for (int c = 0; c < Channels; c++) begin
        automatic int pair = c / 32;
        h.map_group(2 * pair, group_of(c, 0), 34000 + c, c, h.LineA);
        h.map_group(2 * pair + 1, group_of(c, 1), 34000 + c, c, h.LineB);
        h.set_channel(c, Profile, h.ArbAb, 2000, h.RecoverNone, 3, 16, 128);
        h.subscribe(c % 16, c, 1, 0);
        hfh_top_session(c, 64'h4c41_5400_0000_0000 | longint'(c), 16'h0);
        next_sequence[c] = 1;
      end
      h.enable_ports(4'b1111);
      measure(16);

      // the same channels over 4 rings
      for (int c = 0; c < Channels; c++) h.resubscribe(c % 4, c, 0);
      measure(4);

      for (int p = 0; p < Ports; p++) h.check_port(p);
      for (int c = 0; c < Channels; c++) h.check_stats(c);
      h.finish();
    end

endmodule
