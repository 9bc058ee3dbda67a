`timescale 1ns / 1ps

module tb_delivery_write_rate;
  import hfh_pkg::*;

  // 64 four-beat bursts per write latency of 320 cycles, with one cycle of turnaround
  localparam real MaxCyclesPerRound = 321.0;
  localparam real MinBytesPerCycle = 64.0 * 256.0 / 321.0;

  hfh_tb_write_rate #(.CFG(HFH_CFG_FULL)) full ();
  hfh_tb_write_rate #(.CFG(HFH_CFG_PNR)) reduced ();

  string missed_figure[$];
  string missed_run[$];

  // write-limit-rate with WRITE_LIMIT at 64 bursts, held-host-rate with AWREADY held
  function automatic void judge(input string size, input string name, input string figure,
                                input real cycles, input real rate);
    automatic bit met = cycles <= MaxCyclesPerRound && rate >= MinBytesPerCycle;
    $display(
        "%s, %s: %0.2f cycles per round against at most %0.0f, %0.2f bytes per cycle against at least %0.2f: %s",
        size, name, cycles, MaxCyclesPerRound, rate, MinBytesPerCycle, met ? "PASS" : "MISS");
    if (!met) begin
      missed_figure.push_back(figure);
      missed_run.push_back({size, ", ", name});
    end
  endfunction

  initial begin
    int  seed;
    real cycles;
    real rate;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    full.bench.watchdog = 600000;
    reduced.bench.watchdog = 1200000;

    full.bench.start(seed);
    full.run("WRITE_LIMIT 64 bursts", 64, 0, cycles, rate);
    judge("full", "WRITE_LIMIT 64 bursts", "write-limit-rate", cycles, rate);
    full.run("AWREADY held at 64 outstanding", 0, 64, cycles, rate);
    judge("full", "AWREADY held at 64 outstanding", "held-host-rate", cycles, rate);
    // the reduced bench starts the reference model afresh, so the full bench stops here
    full.bench.rst_n = 1'b0;

    reduced.bench.start(seed);
    reduced.run("WRITE_LIMIT 64 bursts", 64, 0, cycles, rate);
    judge("reduced", "WRITE_LIMIT 64 bursts", "write-limit-rate", cycles, rate);
    reduced.run("AWREADY held at 64 outstanding", 0, 64, cycles, rate);
    judge("reduced", "AWREADY held at 64 outstanding", "held-host-rate", cycles, rate);

    // the full bench is in reset by now, so the reduced one reports every miss
    foreach (missed_figure[i])
    reduced.bench.miss(missed_figure[i], {missed_run[i], ": rate missed"});
    reduced.bench.finish();
  end

endmodule
