`timescale 1ns / 1ps

module tb_delivery_perf;
  import hfh_pkg::*;
  import hfh_ref_ring_pkg::*;
  import hfh_tb_host_pkg::*;

  localparam int DataRings = HFH_CFG_FULL.num_rings;
  localparam int Lanes = HFH_CFG_FULL.num_lanes;
  localparam int RateWarmup = 8000;
  localparam int RateCycles = 40000;
  localparam int LatencyWarmup = 5000;
  localparam int LatencyCycles = 30000;
  localparam int Channels = 32;
  localparam real TargetGbps = 131.0;
  localparam real GbpsPerBytePerCycle = 8.0 * 0.32;

  // with WRITE_LIMIT at 64 bursts and one cycle of turnaround, 64 bursts of 256 bytes take 321
  // cycles a turn, 51.04 bytes per cycle or 130.7 Gb/s
  localparam real LimitedBytesPerCycle = 64.0 * 256.0 / 321.0;

  // delivery rows of the latency budget: hfh_fanout 3, hfh_sched 2, hfh_ring to the AW
  // handshake 4, and up to 10 cycles of write slot wait
  localparam int PathBudget = 9;
  localparam int SlotWaitBudget = 10;

  // 80% load of 24-byte messages on all four ports is about 0.56 records per cycle,
  // 0.28 per lane
  localparam int LoadPerMille = 280;

  hfh_tb_delivery #(.CFG(HFH_CFG_FULL)) bench ();

  function automatic int ring_of(input int channel, input int rings);
    return (channel / Lanes) % rings;
  endfunction

  task automatic use_rings(input int rings, input int channels, input int size_log2,
                           input int publish_timer, input int threshold);
    bench.reset_rings();
    for (int ring = 0; ring < rings; ring++) begin
      bench.setup_ring(ring, size_log2, 1, publish_timer, threshold);
      bench.enable_ring(ring);
    end
    for (int c = 0; c < channels; c++) bench.subscribe(c, ring_of(c, rings), 8'h00);
    bench.generator_channels = channels;
    bench.wait_cycles(4);
  endtask

  function automatic longint written_bytes();
    automatic longint total = 0;
    for (int ring = 0; ring < DataRings; ring++) total += bench.host.ring_data_bytes[ring];
    return total;
  endfunction

  // bytes per cycle written while full load of 1,024-byte records runs on four rings
  task automatic measure_rate(input string name, input int accept_limit, input int write_bursts,
                              output real rate);
    longint start_bytes;
    int start_cycle;
    bench.host.max_bursts = 0;
    bench.host.max_beats  = 0;
    // 1 MiB rings published at half full, so writebacks take few of the slots
    use_rings(4, 8, 20, 0, 1 << 19);
    bench.host.accept_limit = accept_limit;
    bench.host.burst_limit = write_bursts > 0 ? write_bursts : SlotLimit;
    bench.ring_cfg[DataRings].write_bursts = 9'(write_bursts);
    bench.message_length = 1000;
    bench.throttle = 1;
    for (int lane = 0; lane < Lanes; lane++) bench.load_per_mille[lane] = 1000;
    bench.generate_on = 1;
    bench.wait_cycles(RateWarmup);
    start_bytes = written_bytes();
    start_cycle = bench.cycle;
    bench.wait_cycles(RateCycles);
    rate = real'(written_bytes() - start_bytes) / real'(bench.cycle - start_cycle);
    for (int ring = 0; ring < 4; ring++) bench.ring_cfg[ring].publish_timer = 16'd1;
    $display("%s: %0.2f bytes per cycle (%0.1f Gb/s), at most %0d bursts and %0d beats outstanding",
             name, rate, rate * GbpsPerBytePerCycle, bench.host.max_bursts, bench.host.max_beats);
    bench.settle(20000);
    for (int ring = 0; ring < 4; ring++) bench.check_counts(ring);
    bench.host.accept_limit = 0;
    bench.host.burst_limit  = SlotLimit;
  endtask

  task automatic measure_latency(input int rings);
    int values[$];
    int p50;
    int p999;
    int worst;
    longint start_drops;
    longint start_bytes;
    longint start_bursts;
    longint start_beats;
    use_rings(rings, Channels, 16, 1, 0);
    bench.message_length = 24;
    bench.throttle = 0;
    for (int lane = 0; lane < Lanes; lane++) bench.load_per_mille[lane] = LoadPerMille;
    bench.generate_on = 1;
    bench.wait_cycles(LatencyWarmup);
    for (int ring = 0; ring < DataRings; ring++) bench.latency[ring].delete();
    start_drops   = bench.all_drops;
    start_bytes   = written_bytes();
    start_bursts  = bench.host.bursts_issued;
    start_beats   = bench.host.beats_issued;
    bench.measure = 1;
    bench.wait_cycles(LatencyCycles);
    bench.generate_on = 0;
    bench.settle(20000);
    bench.measure = 0;
    bench.all_latency(values);
    if (values.size() == 0) bench.fail($sformatf("%0d rings: no record was measured", rings));
    bench.percentiles(values, p50, p999, worst);
    $display(
        "latency %0d rings: %0d records, %0.2f bytes per cycle in bursts of %0.2f beats", rings,
        values.size(), real'(written_bytes() - start_bytes) / real'(LatencyCycles),
        real'(bench.host.beats_issued - start_beats) / real'(bench.host.bursts_issued - start_bursts));
    $display("latency %0d rings: p50 %0d cycles against %0d without queueing", rings, p50,
             PathBudget);
    $display("latency %0d rings: p99.9 %0d cycles, max %0d, against %0d with the slot wait: %s",
             rings, p999, worst, PathBudget + SlotWaitBudget,
             p999 <= PathBudget + SlotWaitBudget ? "PASS" : "MISS");
    $display("latency %0d rings: %0d items dropped", rings, bench.all_drops - start_drops);
    if (bench.all_drops != start_drops)
      bench.fail($sformatf("%0d rings: items were dropped at 80%% load", rings));
    if (p999 > PathBudget + SlotWaitBudget)
      bench.miss($sformatf("latency-%0d-rings", rings), $sformatf(
                 "p99.9 %0d cycles above %0d", p999, PathBudget + SlotWaitBudget));
    for (int ring = 0; ring < rings; ring++) bench.check_counts(ring);
  endtask

  initial begin
    int  seed;
    real limited;
    real accepting;
    real unconstrained;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    bench.watchdog = 400000;
    bench.start(seed);

    // WRITE_LIMIT.BURSTS at 64 for a host that accepts 64 bursts
    measure_rate("write rate, WRITE_LIMIT 64 bursts", 64, 64, limited);
    $display(
        "write rate, WRITE_LIMIT 64 bursts: %0.2f bytes per cycle against %0.2f (%0.1f Gb/s): %s",
        limited, LimitedBytesPerCycle, LimitedBytesPerCycle * GbpsPerBytePerCycle,
        limited >= LimitedBytesPerCycle ? "PASS" : "MISS");
    if (limited < LimitedBytesPerCycle)
      bench.miss("write-limit-rate", $sformatf(
                 "%0.2f bytes per cycle, below %0.2f", limited, LimitedBytesPerCycle));

    // the host accepts 64 bursts and takes a new AW in the cycle of a response
    measure_rate("write rate, host accepting 64 bursts", 64, 0, accepting);
    $display("write rate, host accepting 64 bursts: %0.1f Gb/s against %0.0f Gb/s: %s",
             accepting * GbpsPerBytePerCycle, TargetGbps,
             accepting * GbpsPerBytePerCycle >= TargetGbps ? "PASS" : "MISS");
    if (accepting * GbpsPerBytePerCycle < TargetGbps)
      bench.fail($sformatf(
                 "host accepting 64 bursts: %0.1f Gb/s, below %0.0f",
                 accepting * GbpsPerBytePerCycle,
                 TargetGbps
                 ));

    // the block's own limits only
    measure_rate("write rate, unconstrained host", 0, 0, unconstrained);

    measure_latency(4);
    measure_latency(16);

    $display("%0d items dropped in all", bench.all_drops);
    bench.finish();
  end

endmodule
