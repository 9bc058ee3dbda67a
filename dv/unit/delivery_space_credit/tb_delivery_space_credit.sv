`timescale 1ns / 1ps

module tb_delivery_space_credit;
  import hfh_pkg::*;
  import hfh_ref_ring_pkg::*;
  import hfh_tb_host_pkg::*;

  localparam int Lanes = HFH_CFG_FULL.num_lanes;
  localparam int BaselineCycles = 30000;
  localparam int PressureCycles = 60000;
  localparam int FreePeriod = 40;
  localparam int BurstRecords = 24;
  localparam int PrefillRecords = 100;
  localparam int IsolationLimit = 8;
  localparam int BackgroundPerMille = 200;

  hfh_tb_delivery #(.CFG(HFH_CFG_FULL)) bench ();

  // channels 1 to 6 feed rings 1 to 3 from both lanes
  function automatic int background_ring(input int channel);
    return (channel + 1) / 2;
  endfunction

  function automatic int ring0_length();
    case ($urandom_range(
        15
    ))
      0: return 200;
      1, 2: return 100;
      default: return 24;
    endcase
  endfunction

  int burst_left = 0;

  task automatic run(input int cycles, input int burst_period);
    for (int step = 0; step < cycles; step++) begin
      if (burst_period > 0 && step % burst_period == 0) burst_left += BurstRecords;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (!bench.lane_idle(lane)) continue;
        if (lane == 0 && burst_left > 0) begin
          void'(bench.send(0, bench.message(0, ring0_length())));
          burst_left--;
        end else if ($urandom_range(999) < BackgroundPerMille) begin
          automatic int channel = 2 * $urandom_range(2) + (lane == 0 ? 2 : 1);
          void'(bench.send(lane, bench.message(channel, 24)));
        end
      end
      bench.wait_cycles(1);
    end
  endtask

  task automatic background_latency(input string name, output int p999);
    int values[$];
    int p50;
    int worst;
    values.delete();
    for (int ring = 1; ring < 4; ring++) values = {values, bench.latency[ring]};
    if (values.size() == 0)
      bench.fail($sformatf("%s: no record of rings 1 to 3 was measured", name));
    bench.percentiles(values, p50, p999, worst);
    $display("%s: rings 1 to 3, %0d records, latency p50 %0d, p99.9 %0d, max %0d cycles", name,
             values.size(), p50, p999, worst);
  endtask

  initial begin
    int seed;
    int baseline;
    int pressured;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    bench.watchdog = BaselineCycles + PressureCycles + 120000;
    bench.start(seed);

    // ring 0 is 4 KiB, and its host returns one record's space every 41 cycles
    bench.setup_ring(0, 12, 1, 1, 0);
    bench.enable_ring(0);
    bench.subscribe(0, 0, 8'h00);
    bench.consume[0] = ConsumeSlowly;
    bench.slow_period[0] = 1_000_000;
    for (int ring = 1; ring < 4; ring++) begin
      bench.setup_ring(ring, 16, 1, 1, 0);
      bench.enable_ring(ring);
    end
    for (int channel = 1; channel <= 6; channel++)
    bench.subscribe(channel, background_ring(channel), 8'h00);
    bench.measure_ring_mask = 'b1110;
    bench.wait_cycles(4);

    bench.measure = 1;
    run(BaselineCycles, 0);
    bench.measure = 0;
    background_latency("baseline", baseline);

    // fill ring 0 to its end, then feed it in back-to-back bursts at the rate its host
    // frees space, so it stays nearly full
    for (int ring = 1; ring < 4; ring++) bench.latency[ring].delete();
    burst_left = PrefillRecords;
    run(4000, 0);
    $display("ring 0 after the fill: write pointer %0d, host pointer %0d, %0d records read",
             bench.write_pointer[0], bench.host.host_pointer[0], bench.host.records_read[0]);
    bench.slow_period[0] = FreePeriod;
    bench.slow_wait[0] = 0;
    bench.measure = 1;
    run(PressureCycles, BurstRecords * (FreePeriod + 1));
    bench.measure = 0;
    background_latency("ring 0 nearly full", pressured);

    bench.slow_period[0] = 0;
    bench.slow_wait[0]   = 0;
    bench.settle(40000);
    for (int ring = 0; ring < 4; ring++) bench.check_counts(ring);
    for (int ring = 0; ring < 4; ring++)
    if (bench.drops[ring] != 0)
      bench.fail($sformatf("ring %0d dropped %0d items", ring, bench.drops[ring]));
    $display("ring 0: %0d records through a nearly full ring, no drop", bench.host.records_read[0]);
    if (pressured > baseline + IsolationLimit)
      bench.fail($sformatf(
                 "p99.9 latency of rings 1 to 3 rose from %0d to %0d cycles with ring 0 nearly full",
                 baseline,
                 pressured
                 ));
    $display("rings 1 to 3: p99.9 latency %0d cycles against %0d without ring 0, limit +%0d: PASS",
             pressured, baseline, IsolationLimit);
    bench.finish();
  end

endmodule
