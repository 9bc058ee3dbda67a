`timescale 1ns / 1ps

module tb_delivery_publish_urgent;
  import hfh_pkg::*;
  import hfh_ref_ring_pkg::*;
  import hfh_tb_host_pkg::*;

  localparam int TrafficCycles = 100000;
  localparam int WriteLatency = 320;

  // a trigger is covered by the writeback issued within two write latencies; the margin
  // allows for the stages between a response and the writeback's AW
  localparam int PipelineMargin = 16;
  localparam int CoverLimit = 2 * WriteLatency + PipelineMargin;

  hfh_tb_delivery #(.CFG(HFH_CFG_FULL)) bench ();

  initial begin
    int seed;
    automatic int worst = 0;
    automatic int checked = 0;
    automatic longint total = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    bench.watchdog = TrafficCycles + 40000;
    bench.start(seed);
    bench.host.latency = WriteLatency;
    bench.keep_log = 1;

    // ring 0: every MESSAGE urgent, no timer, no threshold; ring 1: plain traffic
    bench.setup_ring(0, 16, 1, 0, 0);
    bench.enable_ring(0);
    bench.subscribe(0, 0, 8'h02);
    bench.setup_ring(1, 16, 1, 1, 0);
    bench.enable_ring(1);
    bench.subscribe(1, 1, 8'h00);
    bench.wait_cycles(4);

    // an urgent record every 2 to 8 cycles on lane 0, and records of ring 1 on lane 1
    for (int step = 0; step < TrafficCycles; step++) begin
      if (bench.lane_idle(0) && $urandom_range(4) == 0)
        void'(bench.send(0, bench.message(0, $urandom_range(1, 100))));
      if (bench.lane_idle(1) && $urandom_range(3) == 0)
        void'(bench.send(1, bench.message(1, $urandom_range(1, 200))));
      bench.wait_cycles(1);
      while (bench.found_log[0].size() > 0) begin
        automatic found_t entry = bench.found_log[0].pop_front();
        automatic int covering = bench.found_cover[0].pop_front();
        automatic int last_word = int'((entry.end_abs - 8) % longint'(bench.host.size[0]));
        automatic int trigger = int'(bench.host.aw_word_cycle[0][last_word/8]);
        automatic int delay = covering - trigger;
        if (!entry.urgent)
          bench.fail($sformatf("record at %0d lacks its urgent flag", entry.start));
        if (delay > worst) worst = delay;
        total += delay;
        checked++;
        if (delay > CoverLimit)
          bench.fail($sformatf(
                     "urgent record at %0d written by the AW of cycle %0d was first covered by the writeback of cycle %0d, %0d cycles later",
                     entry.start,
                     trigger,
                     covering,
                     delay
                     ));
      end
      bench.found_log[1].delete();
      bench.found_cover[1].delete();
    end

    bench.settle(20000);
    while (bench.found_log[0].size() > 0) begin
      automatic found_t entry = bench.found_log[0].pop_front();
      automatic int covering = bench.found_cover[0].pop_front();
      automatic int last_word = int'((entry.end_abs - 8) % longint'(bench.host.size[0]));
      automatic int delay = covering - int'(bench.host.aw_word_cycle[0][last_word/8]);
      if (delay > worst) worst = delay;
      if (delay > CoverLimit)
        bench.fail($sformatf("urgent record at %0d covered after %0d cycles", entry.start, delay));
      total += delay;
      checked++;
    end
    for (int ring = 0; ring < 2; ring++) bench.check_counts(ring);
    if (checked < TrafficCycles / 10)
      bench.fail($sformatf("only %0d urgent records were read", checked));
    $display(
        "urgent publish: %0d records over %0d cycles, %0d writebacks, trigger to covering writeback mean %0.1f, worst %0d cycles, limit %0d: PASS",
        checked, TrafficCycles, bench.publishes[0], real'(total) / real'(checked), worst,
        CoverLimit);
    bench.finish();
  end

endmodule
