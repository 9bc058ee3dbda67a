`timescale 1ns / 1ps

module tb_sched;
  import hfh_pkg::*;
  import hfh_ref_ring_pkg::*;

  localparam hfh_cfg_t Cfg = HFH_CFG_FULL;
  localparam int Rings = Cfg.num_rings + 1;
  localparam int DataRings = Cfg.num_rings;
  localparam int Lanes = Cfg.num_lanes;
  localparam int TickPeriod = 320;
  localparam int Window = 200000;
  localparam int FairWindows = 2;
  localparam int StableCycles = 4;
  localparam int WatchdogCycles = 900000;
  localparam int ServeBound = 4000;
  localparam real FairLimit = 0.03;

  // records waiting in one lane queue of a ring
  typedef struct {
    int bytes;
    bit urgent;
  } record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tick;
  hfh_ring_cfg_t ring_cfg[Rings];
  logic [15:0] quantum;
  logic [15:0] urgent_rate;
  logic [7:0] queue_items[DataRings][Lanes];
  logic [16:0] queue_head_bytes[DataRings][Lanes];
  logic queue_urgent[DataRings];
  logic request_pending;
  logic space_ok[Rings];
  logic grant_valid;
  logic [RingW-1:0] grant_ring;
  logic grant_urgent;
  logic [16:0] grant_budget;
  logic grant_ready;
  logic served_valid;
  logic [RingW-1:0] served_ring;
  logic [16:0] served_bytes;
  logic served_urgent;

  hfh_sched #(
      .CFG(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .tick_i            (tick),
      .ring_cfg_i        (ring_cfg),
      .quantum_i         (quantum),
      .urgent_rate_i     (urgent_rate),
      .queue_items_i     (queue_items),
      .queue_head_bytes_i(queue_head_bytes),
      .queue_urgent_i    (queue_urgent),
      .request_pending_i (request_pending),
      .space_ok_i        (space_ok),
      .grant_valid_o     (grant_valid),
      .grant_ring_o      (grant_ring),
      .grant_urgent_o    (grant_urgent),
      .grant_budget_o    (grant_budget),
      .grant_ready_i     (grant_ready),
      .served_valid_i    (served_valid),
      .served_ring_i     (served_ring),
      .served_bytes_i    (served_bytes),
      .served_urgent_i   (served_urgent)
  );

  always #5 clk = ~clk;

  // cycle watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  function automatic void fail(input string message);
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
    $fatal(1);
  endfunction

  // stimulus controls, changed on the falling edge
  int seed;
  bit running = 0;
  bit saturated[Rings];
  int fill_percent[Rings];
  int urgent_percent[Rings];
  bit space_forced_low[Rings];
  int space_flip_percent = 0;
  int request_percent = 0;
  int min_record = 32;
  int max_record = 1048;

  // ring writer emulation
  record_t lane_queue[DataRings][Lanes][$];
  int requests = 0;
  bit serving = 0;
  int serve_ring;
  bit serve_urgent;
  int serve_bytes;
  int serve_done;
  bit space_state[Rings];

  // stability of the inputs the scheduler decides on
  int last_change[Rings];
  int last_served_cycle[Rings];
  int last_served_bytes[Rings];
  bit grant_seen = 0;

  // measurements
  longint window_bytes[Rings];
  longint total_bytes[Rings];
  longint urgent_bytes[Rings];
  longint guaranteed_start[Rings];
  int window_start = 0;
  int windows_done = 0;
  real worst_deviation = 0.0;
  int starve_urgent[Rings];
  int starve_guaranteed[Rings];
  longint grants = 0;
  longint urgent_grants = 0;
  longint class_checks = 0;
  bit measure_fairness = 0;

  function automatic int random_record();
    return (($urandom_range(max_record, min_record)) + 7) & ~7;
  endfunction

  function automatic int items_of(input int ring);
    if (ring == RequestRing) return requests;
    return lane_queue[ring][0].size() + lane_queue[ring][1].size();
  endfunction

  function automatic bit urgent_queued(input int ring);
    if (ring == RequestRing) return requests > 0;
    for (int lane = 0; lane < Lanes; lane++)
    foreach (lane_queue[ring][lane][i]) if (lane_queue[ring][lane][i].urgent) return 1;
    return 0;
  endfunction

  // status registers as the fanout and the ring writer present them
  function automatic void drive_status();
    for (int ring = 0; ring < DataRings; ring++) begin
      bit urgent = urgent_queued(ring);
      for (int lane = 0; lane < Lanes; lane++) begin
        int items = lane_queue[ring][lane].size();
        queue_items[ring][lane] <= 8'(items > 255 ? 255 : items);
        queue_head_bytes[ring][lane] <= items > 0 ? 17'(lane_queue[ring][lane][0].bytes) : 17'd0;
      end
      if ((queue_urgent[ring] !== urgent) || ((queue_items[ring][0] != 0 || queue_items[ring][1] != 0) !=
                                              (items_of(
              ring
          ) > 0)))
        last_change[ring] = cycle;
      queue_urgent[ring] <= urgent;
    end
    if (request_pending !== (requests > 0)) last_change[RequestRing] = cycle;
    request_pending <= requests > 0;
    for (int ring = 0; ring < Rings; ring++) begin
      if (space_state[ring] !== space_ok[ring]) last_change[ring] = cycle;
      space_ok[ring] <= space_state[ring];
    end
  endfunction

  function automatic void fill_queues();
    for (int ring = 0; ring < DataRings; ring++)
    for (int lane = 0; lane < Lanes; lane++) begin
      bit add = saturated[ring] ? lane_queue[ring][lane].size() < 8 : $urandom_range(
          999
      ) < fill_percent[ring] && lane_queue[ring][lane].size() < 64;
      if (add) begin
        record_t entry;
        entry.bytes  = random_record();
        entry.urgent = $urandom_range(99) < urgent_percent[ring];
        lane_queue[ring][lane].push_back(entry);
      end
    end
    if (saturated[RequestRing] ? requests < 4 : $urandom_range(999) < request_percent) requests++;
    for (int ring = 0; ring < Rings; ring++) begin
      bit next_space = !space_forced_low[ring];
      if (space_flip_percent > 0 && $urandom_range(999) < space_flip_percent)
        next_space = !space_state[ring];
      if (space_forced_low[ring]) next_space = 0;
      space_state[ring] = next_space;
    end
  endfunction

  // the ring writer takes records in queue order while they fit the budget
  function automatic void serve(input int ring, input int budget);
    int left = budget;
    serve_bytes = 0;
    if (ring == RequestRing) begin
      while (requests > 0 && left >= 56 && space_state[ring]) begin
        requests--;
        left -= 56;
        serve_bytes += 56;
      end
    end else
      forever begin
        int lane;
        bit fits0 = lane_queue[ring][0].size() > 0 && lane_queue[ring][0][0].bytes <= left;
        bit fits1 = lane_queue[ring][1].size() > 0 && lane_queue[ring][1][0].bytes <= left;
        record_t entry;
        if (!space_state[ring] || (!fits0 && !fits1)) break;
        lane  = fits0 && fits1 ? $urandom_range(1) : fits1;
        entry = lane_queue[ring][lane].pop_front();
        left -= entry.bytes;
        serve_bytes += entry.bytes;
      end
    serve_done = cycle + 2 + serve_bytes / 64;
  endfunction

  function automatic longint margin(input int ring, input int rate);
    longint slack = longint'(rate) + 64;
    if (cycle - last_served_cycle[ring] <= StableCycles) slack += last_served_bytes[ring];
    return slack;
  endfunction

  // a ring whose inputs or whose service changed just now may be seen either way
  function automatic bit stable(input int ring);
    return cycle - last_change[ring] > StableCycles &&
        cycle - last_served_cycle[ring] > StableCycles && !(serving && serve_ring == ring);
  endfunction

  function automatic bit has_records(input int ring);
    return ring == RequestRing ? request_pending :
        (queue_items[ring][0] != 0 || queue_items[ring][1] != 0);
  endfunction

  function automatic bit urgent_flag(input int ring);
    return ring == RequestRing ? request_pending : queue_urgent[ring];
  endfunction

  // class order for a grant just presented
  function automatic void check_grant();
    int granted = int'(grant_ring);
    bit urgent = grant_urgent;
    bit some_urgent = 0;
    bit some_guaranteed = 0;
    bit maybe_urgent_any = 0;
    class_checks++;
    if (granted >= Rings) fail($sformatf("grant of ring %0d", granted));
    if (stable(granted) && (!space_ok[granted] || !has_records(granted)))
      fail($sformatf(
           "grant of ring %0d with space_ok %b and %0s records",
           granted,
           space_ok[granted],
           has_records(
               granted
           ) ? "" : "no "
           ));
    if (!ring_cfg[granted].enable) fail($sformatf("grant of disabled ring %0d", granted));
    for (int ring = 0; ring < Rings; ring++) begin
      longint urgent_bucket = hfh_ref_sched_urgent_bucket(ring);
      longint min_bucket = hfh_ref_sched_min_bucket(ring);
      bit ready = space_ok[ring] && has_records(ring) && ring_cfg[ring].enable;
      // the ring being served has no known balance until its report
      if (serving && serve_ring == ring) continue;
      if (!stable(ring)) begin
        maybe_urgent_any = 1;
        continue;
      end
      if (ready && urgent_flag(ring) && urgent_bucket > margin(ring, int'(urgent_rate)))
        some_urgent = 1;
      if (ready && urgent_flag(ring) && urgent_bucket > -margin(ring, int'(urgent_rate)))
        maybe_urgent_any = 1;
      if (ready && ring_cfg[ring].min_rate != 0 && min_bucket > margin(
              ring, int'(ring_cfg[ring].min_rate)
          ))
        some_guaranteed = 1;
    end
    if (urgent) begin
      if (stable(granted) && !urgent_flag(granted))
        fail($sformatf("urgent grant of ring %0d without an urgent record", granted));
      if (stable(
              granted
          ) && hfh_ref_sched_urgent_bucket(
              granted
          ) <= -margin(
              granted, int'(urgent_rate)
          ))
        fail($sformatf(
             "urgent grant of ring %0d whose urgent bucket is %0d",
             granted,
             hfh_ref_sched_urgent_bucket(
                 granted
             )
             ));
      urgent_grants++;
    end else begin
      bit maybe_guaranteed = !stable(
          granted
      ) || (ring_cfg[granted].min_rate != 0 && hfh_ref_sched_min_bucket(
          granted
      ) > -margin(
          granted, int'(ring_cfg[granted].min_rate)
      ));
      if (some_urgent)
        fail($sformatf("ring %0d granted outside the urgent class while a ring was urgent", granted
             ));
      if (granted == RequestRing && !maybe_guaranteed)
        fail("request ring granted in the weighted class");
      if (!maybe_urgent_any && some_guaranteed && !maybe_guaranteed)
        fail($sformatf("ring %0d granted by weight while a ring was below its guarantee", granted));
      if (ring_cfg[granted].weight == 0 && !maybe_guaranteed)
        fail($sformatf("ring %0d of weight 0 granted by weight", granted));
    end
    if (granted == RequestRing && urgent_rate == 0 && ring_cfg[RequestRing].min_rate == 0)
      fail("request ring granted with no urgent rate and no guarantee");

    // round robin within a class: a ring that stays eligible is not passed over for long
    for (int ring = 0; ring < Rings; ring++) begin
      bit ready = stable(
          ring
      ) && space_ok[ring] && has_records(
          ring
      ) && ring_cfg[ring].enable && !(serving && serve_ring == ring);
      bit sure_urgent = ready && urgent_flag(ring) && hfh_ref_sched_urgent_bucket(ring) > 16384 / 2;
      bit sure_guaranteed = ready && ring_cfg[ring].min_rate != 0 && hfh_ref_sched_min_bucket(
          ring
      ) > longint'(ring_cfg[ring].min_rate) * 8;
      if (ring == granted || !sure_urgent) starve_urgent[ring] = 0;
      else if (urgent) starve_urgent[ring]++;
      if (ring == granted || !sure_guaranteed || urgent) starve_guaranteed[ring] = 0;
      else starve_guaranteed[ring]++;
      if (starve_urgent[ring] > Rings)
        fail($sformatf("urgent ring %0d passed over by %0d urgent grants", ring, starve_urgent[ring]
             ));
      if (starve_guaranteed[ring] > Rings)
        fail($sformatf(
             "guaranteed ring %0d passed over by %0d grants", ring, starve_guaranteed[ring]));
    end
  endfunction

  function automatic void close_window();
    longint total = 0;
    int weights = 0;
    for (int ring = 0; ring < DataRings; ring++)
    if (saturated[ring]) begin
      total += window_bytes[ring];
      weights += int'(ring_cfg[ring].weight);
    end
    for (int ring = 0; ring < DataRings; ring++) begin
      real share;
      real deviation;
      if (!saturated[ring]) continue;
      share = real'(total) * real'(ring_cfg[ring].weight) / real'(weights);
      deviation = (real'(window_bytes[ring]) - share) / share;
      if (deviation < 0) deviation = -deviation;
      if (deviation > worst_deviation) worst_deviation = deviation;
      $display("window %0d ring %2d weight %0d: %0d bytes, share %0.0f, deviation %0.2f%%",
               windows_done, ring, ring_cfg[ring].weight, window_bytes[ring], share,
               100.0 * deviation);
    end
    windows_done++;
  endfunction

  always @(posedge clk) begin
    if (running) begin
      if (tick) hfh_ref_sched_tick();

      // served report of the grant in progress
      served_valid <= 0;
      if (serving && cycle >= serve_done) begin
        served_valid  <= 1;
        served_ring   <= RingW'(serve_ring);
        served_bytes  <= 17'(serve_bytes);
        served_urgent <= serve_urgent;
        hfh_ref_sched_served(serve_ring, serve_bytes, int'(serve_urgent));
        last_served_cycle[serve_ring] = cycle;
        last_served_bytes[serve_ring] = serve_bytes;
        total_bytes[serve_ring] += serve_bytes;
        if (serve_urgent) urgent_bytes[serve_ring] += serve_bytes;
        if (measure_fairness) window_bytes[serve_ring] += serve_bytes;
        serving = 0;
        grant_ready <= 1;
      end
      if (serving && cycle > serve_done + ServeBound) fail("serve emulation stuck");

      // a grant is checked when first presented and taken when accepted
      if (grant_valid && !grant_seen) begin
        check_grant();
        grant_seen = 1;
      end
      if (grant_valid && grant_ready) begin
        grants++;
        serving = 1;
        serve_ring = int'(grant_ring);
        serve_urgent = grant_urgent;
        serve(serve_ring, int'(grant_budget));
        grant_ready <= 0;
        grant_seen = 0;
      end

      fill_queues();
      drive_status();
      if (measure_fairness && cycle - window_start >= Window) begin
        close_window();
        for (int ring = 0; ring < Rings; ring++) window_bytes[ring] = 0;
        window_start = cycle;
      end
    end
    tick <= ((cycle + 1) % TickPeriod) == 0;
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_rates(input int ring, input int weight, input int min_rate);
    ring_cfg[ring].weight   = 4'(weight);
    ring_cfg[ring].min_rate = 16'(min_rate);
    hfh_ref_sched_rates(ring, min_rate, int'(urgent_rate));
  endtask

  task automatic set_urgent_rate(input int rate);
    urgent_rate = 16'(rate);
    for (int ring = 0; ring < Rings; ring++)
      hfh_ref_sched_rates(ring, int'(ring_cfg[ring].min_rate), rate);
  endtask

  task automatic clear_queues();
    for (int ring = 0; ring < Rings; ring++) begin
      saturated[ring] = 0;
      fill_percent[ring] = 0;
      urgent_percent[ring] = 0;
      if (ring < DataRings) begin
        lane_queue[ring][0].delete();
        lane_queue[ring][1].delete();
      end
    end
    requests = 0;
  endtask

  // each phase starts from reset, because the specification gives the guaranteed bucket no
  // lower bound and service while MIN_RATE was 0 would leave a debt
  task automatic settle();
    clear_queues();
    space_flip_percent = 0;
    request_percent = 0;
    while (serving) @(negedge clk);
    @(negedge clk);
    running = 0;
    rst_n = 0;
    served_valid = 0;
    serving = 0;
    grant_ready = 1;
    grant_seen = 0;
    for (int ring = 0; ring < DataRings; ring++) begin
      queue_urgent[ring] = 0;
      for (int lane = 0; lane < Lanes; lane++) begin
        queue_items[ring][lane] = '0;
        queue_head_bytes[ring][lane] = '0;
      end
    end
    request_pending = 0;
    hfh_ref_sched_reset(int'(urgent_rate));
    for (int ring = 0; ring < Rings; ring++) begin
      hfh_ref_sched_rates(ring, int'(ring_cfg[ring].min_rate), int'(urgent_rate));
      last_change[ring] = cycle;
    end
    wait_cycles(3);
    rst_n   = 1;
    running = 1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    quantum = 16'd512;
    urgent_rate = 16'd0;
    hfh_ref_sched_reset(0);
    for (int ring = 0; ring < Rings; ring++) begin
      ring_cfg[ring] = '0;
      ring_cfg[ring].enable = 1;
      ring_cfg[ring].size_log2 = 5'd16;
      ring_cfg[ring].weight = 4'd1;
      space_state[ring] = 1;
      space_forced_low[ring] = 0;
      last_change[ring] = 0;
      last_served_cycle[ring] = -100;
      window_bytes[ring] = 0;
      total_bytes[ring] = 0;
      urgent_bytes[ring] = 0;
      starve_urgent[ring] = 0;
      starve_guaranteed[ring] = 0;
      space_ok[ring] = 1;
    end
    for (int ring = 0; ring < DataRings; ring++) begin
      queue_urgent[ring] = 0;
      for (int lane = 0; lane < Lanes; lane++) begin
        queue_items[ring][lane] = '0;
        queue_head_bytes[ring][lane] = '0;
      end
    end
    clear_queues();
    request_pending = 0;
    grant_ready = 1;
    served_valid = 0;
    served_ring = '0;
    served_bytes = '0;
    served_urgent = 0;
    tick = 0;
    wait_cycles(4);
    rst_n = 1;

    // weighted share of sixteen saturated rings, weights 1 to 8
    for (int ring = 0; ring < DataRings; ring++) set_rates(ring, ring % 8 + 1, 0);
    set_rates(RequestRing, 1, 0);
    @(negedge clk);
    running = 1;
    for (int ring = 0; ring < DataRings; ring++) saturated[ring] = 1;
    wait_cycles(20000);
    @(negedge clk);
    measure_fairness = 1;
    window_start = cycle;
    while (windows_done < FairWindows) @(negedge clk);
    measure_fairness = 0;
    $display("fairness: worst deviation %0.2f%% in %0d windows of %0d cycles, target 3%%: %s",
             100.0 * worst_deviation, FairWindows, Window,
             worst_deviation <= FairLimit ? "PASS" : "MISS");
    if (worst_deviation > FairLimit)
      fail($sformatf("a ring's share was %0.2f%% from its weighted share", 100.0 * worst_deviation
           ));

    // a guaranteed minimum for a ring of weight 1 among rings of weight 8
    settle();
    for (int ring = 0; ring < DataRings; ring++) set_rates(ring, 8, 0);
    set_rates(3, 1, 2048);
    for (int ring = 0; ring < DataRings; ring++) saturated[ring] = 1;
    wait_cycles(TickPeriod * 20);
    begin
      automatic longint start_bytes = total_bytes[3];
      automatic int start_cycle = cycle;
      longint expected;
      wait_cycles(TickPeriod * 150);
      expected = longint'(2048) * longint'((cycle - start_cycle) / TickPeriod);
      $display("guaranteed ring: %0d bytes served against a minimum of %0d",
               total_bytes[3] - start_bytes, expected);
      if (total_bytes[3] - start_bytes < expected - 16 * 2048)
        fail("the guaranteed ring got less than its minimum");
    end

    // urgent class limited by its bucket, with the request ring after ring 15
    settle();
    for (int ring = 0; ring < DataRings; ring++) set_rates(ring, 4, 0);
    set_rates(RequestRing, 1, 512);
    set_urgent_rate(1024);
    for (int ring = 0; ring < DataRings; ring++) saturated[ring] = 1;
    urgent_percent[5] = 100;
    urgent_percent[9] = 30;
    request_percent   = 20;
    wait_cycles(TickPeriod * 20);
    begin
      automatic longint start_bytes = urgent_bytes[5];
      automatic int start_cycle = cycle;
      longint allowed;
      wait_cycles(TickPeriod * 150);
      allowed = longint'(1024) * longint'((cycle - start_cycle) / TickPeriod + 1) + 16384 + 5000;
      $display("urgent ring: %0d urgent bytes against a limit of %0d",
               urgent_bytes[5] - start_bytes, allowed);
      if (urgent_bytes[5] - start_bytes > allowed)
        fail("the urgent ring took more than its urgent bucket allows");
      if (urgent_bytes[5] - start_bytes == 0) fail("the urgent ring was never served as urgent");
      if (urgent_bytes[RequestRing] == 0) fail("the request ring was never served");
    end

    // mixed classes: rings without space, empty rings, weight 0 and changing inputs
    settle();
    for (int ring = 0; ring < DataRings; ring++)
    set_rates(ring, $urandom_range(8), $urandom_range(2) == 0 ? $urandom_range(800, 100) : 0);
    set_rates(4, 0, 0);
    for (int ring = 0; ring < DataRings; ring++) begin
      fill_percent[ring]   = $urandom_range(400);
      urgent_percent[ring] = $urandom_range(3) == 0 ? 20 : 0;
    end
    saturated[4] = 1;
    space_forced_low[7] = 1;
    saturated[7] = 1;
    space_flip_percent = 2;
    request_percent = 10;
    begin
      automatic longint skipped_bytes = total_bytes[7];
      automatic longint weightless_bytes = total_bytes[4] - urgent_bytes[4];
      wait_cycles(80000);
      if (total_bytes[7] != skipped_bytes) fail("a ring without space was served");
      if (total_bytes[4] - urgent_bytes[4] != weightless_bytes)
        fail("a ring of weight 0 without a guarantee was served outside the urgent class");
    end
    $display("%0d grants, %0d urgent, %0d class checks", grants, urgent_grants, class_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
