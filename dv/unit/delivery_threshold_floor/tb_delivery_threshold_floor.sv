`timescale 1ns / 1ps

module tb_delivery_threshold_floor;
  import hfh_pkg::*;
  import hfh_ref_ring_pkg::*;
  import hfh_tb_host_pkg::*;

  localparam int Lanes = HFH_CFG_FULL.num_lanes;
  localparam int TrafficCycles = 150000;
  localparam int StallLimit = 10000;
  localparam int MaxPayload = 1024;
  localparam int MinWraps = 20;

  localparam int LargestRecord = 8216;
  localparam int ProbeRecords = 766;

  // the smallest threshold hfh_regs accepts: twice the largest record the ring can hold
  // plus 56
  function automatic int floor_of(input int size_log2);
    int largest = (1 << size_log2) / 2 - 32;
    if (largest > LargestRecord) largest = LargestRecord;
    return 2 * largest + 56;
  endfunction

  hfh_tb_delivery #(.CFG(HFH_CFG_FULL)) bench ();

  // ring 0 is the 64 KiB ring of the review case, ring 1 a 4 KiB ring that wraps often
  int size_log2 [2] = '{16, 12};
  int gap_cycles[2] = '{24, 40};

  initial begin
    int seed;
    int last_read[2];
    longint last_records[2];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    bench.watchdog = TrafficCycles + 80000;
    bench.start(seed);

    for (int ring = 0; ring < 2; ring++) begin
      bench.setup_ring(ring, size_log2[ring], 1, 0, floor_of(size_log2[ring]));
      bench.enable_ring(ring);
      bench.subscribe(ring, ring, 8'h00);
      last_read[ring] = bench.cycle;
      last_records[ring] = 0;
    end
    bench.wait_cycles(4);

    // mixed record sizes up to the largest; the lane of channel r is r
    for (int step = 0; step < TrafficCycles; step++) begin
      for (int ring = 0; ring < 2; ring++) begin
        if (bench.lane_idle(ring) && $urandom_range(gap_cycles[ring] - 1) == 0) begin
          int length;
          case ($urandom_range(
              3
          ))
            0: length = MaxPayload;
            1: length = $urandom_range(1, 40);
            default: length = $urandom_range(1, MaxPayload);
          endcase
          void'(bench.send(ring, bench.message(ring, length)));
        end
        if (bench.host.records_read[ring] != last_records[ring]) begin
          last_records[ring] = bench.host.records_read[ring];
          last_read[ring] = bench.cycle;
        end else if (bench.sent[ring] > bench.host.messages_read[ring] + bench.drops[ring] &&
                     bench.cycle - last_read[ring] > StallLimit) begin
          bench.fail($sformatf(
                     "ring %0d has published nothing for %0d cycles with %0d records unread, write pointer %0d, published %0d",
                     ring,
                     StallLimit,
                     bench.sent[ring] - bench.host.messages_read[ring] - bench.drops[ring],
                     bench.write_pointer[ring],
                     bench.published_pointer[ring]
                     ));
        end
      end
      bench.wait_cycles(1);
    end

    for (int ring = 0; ring < 2; ring++) begin
      automatic longint wraps = bench.host.read_abs[ring] / longint'(bench.host.size[ring]);
      $display(
          "ring %0d, %0d bytes, threshold %0d, no timer: %0d records read, %0d wraps, %0d publishes, %0d drops",
          ring, bench.host.size[ring], floor_of(size_log2[ring]), bench.host.records_read[ring],
          wraps, bench.publishes[ring], bench.drops[ring]);
      if (wraps < MinWraps)
        bench.fail($sformatf("ring %0d wrapped %0d times, fewer than %0d", ring, wraps, MinWraps));
    end

    // an empty 64 KiB ring left with free space just above the floor (766 records of 64
    // bytes leave 16,512), then the largest record, which needs exactly the floor
    bench.disable_ring(0);
    bench.setup_ring(0, 16, 1, 0, floor_of(16));
    bench.enable_ring(0);
    bench.wait_cycles(4);
    for (int i = 0; i < ProbeRecords; i++) begin
      void'(bench.send(0, bench.message(0, 40)));
      bench.wait_cycles(3);
    end
    // the largest record fills a queue, so it goes once the others are written
    for (int waited = 0; bench.records[0] < ProbeRecords; waited++) begin
      if (waited > StallLimit) bench.fail("ring 0 did not write the probe records");
      bench.wait_cycles(1);
    end
    void'(bench.send(0, bench.message(0, LargestRecord - RecordHeaderBytes)));
    for (int waited = 0; bench.host.records_read[0] < ProbeRecords + 1; waited++) begin
      if (waited > StallLimit + 4 * ProbeRecords)
        bench.fail($sformatf(
                   "ring 0 with %0d bytes free and a %0d-byte record next has stopped, %0d records read, write pointer %0d, published %0d",
                   bench.host.size[0] - ProbeRecords * 64,
                   LargestRecord,
                   bench.host.records_read[0],
                   bench.write_pointer[0],
                   bench.published_pointer[0]
                   ));
      bench.wait_cycles(1);
    end
    $display("ring 0 with %0d bytes free and the largest record next: published and read",
             bench.host.size[0] - ProbeRecords * 64);

    // what stays unpublished below the threshold is published once a timer is set
    for (int ring = 0; ring < 2; ring++) bench.ring_cfg[ring].publish_timer = 16'd1;
    bench.settle(20000);
    for (int ring = 0; ring < 2; ring++) bench.check_counts(ring);
    bench.finish();
  end

endmodule
