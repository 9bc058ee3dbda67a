`timescale 1ns / 1ps

module tb_delivery_fairness;
  import hfh_pkg::*;
  import hfh_ref_ring_pkg::*;
  import hfh_tb_host_pkg::*;

  localparam int DataRings = HFH_CFG_FULL.num_rings;
  localparam int Lanes = HFH_CFG_FULL.num_lanes;
  localparam int Channels = 32;
  localparam int Warmup = 20000;
  localparam int Window = 200000;
  localparam int Windows = 2;
  localparam real Limit = 0.03;

  hfh_tb_delivery #(.CFG(HFH_CFG_FULL)) bench ();

  function automatic int weight_of(input int ring);
    return ring % 8 + 1;
  endfunction

  initial begin
    int seed;
    automatic int weight_sum = 0;
    automatic real worst = 0.0;
    automatic int worst_ring = -1;
    automatic int worst_window = -1;
    longint start[DataRings];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    bench.watchdog = Warmup + Windows * Window + 60000;
    bench.start(seed);

    // sixteen rings weighted 1 to 8 twice, each fed by two channels of each lane
    for (int ring = 0; ring < DataRings; ring++) begin
      bench.setup_ring(ring, 16, weight_of(ring), 1, 0);
      bench.enable_ring(ring);
      weight_sum += weight_of(ring);
    end
    for (int c = 0; c < Channels; c++) bench.subscribe(c, (c / Lanes) % DataRings, 8'h00);
    bench.generator_channels = Channels;
    bench.message_length = 300;
    bench.throttle = 0;
    for (int lane = 0; lane < Lanes; lane++) bench.load_per_mille[lane] = 1000;
    bench.generate_on = 1;
    bench.wait_cycles(Warmup);

    // record bytes written to host memory in each window, from the write strobes
    for (int window = 0; window < Windows; window++) begin
      automatic longint total = 0;
      longint got[DataRings];
      for (int ring = 0; ring < DataRings; ring++) start[ring] = bench.host.ring_data_bytes[ring];
      bench.wait_cycles(Window);
      for (int ring = 0; ring < DataRings; ring++) begin
        got[ring] = bench.host.ring_data_bytes[ring] - start[ring];
        total += got[ring];
      end
      if (total == 0) bench.fail($sformatf("window %0d delivered nothing", window));
      for (int ring = 0; ring < DataRings; ring++) begin
        automatic real share = real'(total) * real'(weight_of(ring)) / real'(weight_sum);
        automatic real deviation = (real'(got[ring]) - share) / share;
        if (deviation < 0.0) deviation = -deviation;
        if (deviation > worst) begin
          worst = deviation;
          worst_ring = ring;
          worst_window = window;
        end
        $display("window %0d ring %2d weight %0d: %0d bytes, share %0.0f, deviation %0.2f%%",
                 window, ring, weight_of(ring), got[ring], share, 100.0 * deviation);
      end
      $display("window %0d: %0.2f bytes per cycle", window, real'(total) / real'(Window));
    end

    bench.generate_on = 0;
    bench.settle(40000);
    for (int ring = 0; ring < DataRings; ring++) bench.check_counts(ring);
    $display(
        "fairness: worst deviation %0.2f%% (ring %0d, window %0d) in %0d windows of %0d cycles, target 3%%: %s",
        100.0 * worst, worst_ring, worst_window, Windows, Window, worst <= Limit ? "PASS" : "MISS");
    if (worst > Limit) bench.fail("fairness target missed");
    bench.finish();
  end

endmodule
