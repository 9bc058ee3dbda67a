`timescale 1ns / 1ps

module tb_sched;
  import hfh_pkg::*;
  import hfh_ref_ring_pkg::*;

  localparam hfh_cfg_t Cfg = HFH_CFG_FULL;
  localparam int Rings = Cfg.num_rings + 1;
  localparam int DataRings = Cfg.num_rings;
  localparam int Lanes = Cfg.num_lanes;
  localparam int Slot16 = DataRings;
  localparam int TickPeriod = 320;
  localparam int Window = 200000;
  localparam int FairWindows = 2;
  localparam int StableCycles = 4;
  localparam int WatchdogCycles = 1200000;
  localparam int SizeLog2 = 16;
  localparam int ReturnDelay = 4;
  localparam int RequestRecord = 56;
  localparam int UrgentCap = 16384;
  localparam real FairLimit = 0.03;

  // one record waiting in a lane queue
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
  logic queue_present[DataRings][Lanes];
  logic queue_more[DataRings][Lanes];
  logic [16:0] queue_head_bytes[DataRings][Lanes];
  logic queue_next_valid[DataRings][Lanes];
  logic [16:0] queue_next_bytes[DataRings][Lanes];
  logic queue_urgent[DataRings];
  logic request_pending;
  logic [16:0] request_bytes;
  logic request_next_valid;
  logic [16:0] request_next_bytes;
  logic ring_active[Rings];
  logic ring_clear[Rings];
  logic ring_room[Rings];
  logic [31:0] space_return[Rings];
  logic hold;
  logic pop_valid;
  logic [RingW-1:0] pop_ring;
  logic pop_lane;
  logic pop_sop;
  logic [16:0] pop_bytes;

  hfh_sched #(
      .CFG(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .tick_i              (tick),
      .ring_cfg_i          (ring_cfg),
      .quantum_i           (quantum),
      .urgent_rate_i       (urgent_rate),
      .queue_present_i     (queue_present),
      .queue_more_i        (queue_more),
      .queue_head_bytes_i  (queue_head_bytes),
      .queue_next_valid_i  (queue_next_valid),
      .queue_next_bytes_i  (queue_next_bytes),
      .queue_urgent_i      (queue_urgent),
      .request_pending_i   (request_pending),
      .request_bytes_i     (request_bytes),
      .request_next_valid_i(request_next_valid),
      .request_next_bytes_i(request_next_bytes),
      .ring_active_i       (ring_active),
      .ring_clear_i        (ring_clear),
      .ring_room_i         (ring_room),
      .space_return_i      (space_return),
      .hold_i              (hold),
      .pop_valid_o         (pop_valid),
      .pop_ring_o          (pop_ring),
      .pop_lane_o          (pop_lane),
      .pop_sop_o           (pop_sop),
      .pop_bytes_o         (pop_bytes)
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
  bit host_stalled[Rings];
  int request_percent = 0;
  int hold_percent = 0;
  int min_record = 32;
  int max_record = 1048;

  // queues of hfh_fanout and the request buffer of hfh_ring
  record_t lane_queue[DataRings][Lanes][$];
  int requests = 0;

  // record in progress on the pop port
  int flits_left = 0;
  int held_slot;
  int held_lane;
  bit hold_previous = 0;

  // space credit as hfh_ring returns it
  longint credit[Rings];
  longint owed[Rings];
  int return_amount[Rings][$];
  int return_due[Rings][$];

  // stability of the inputs the scheduler decides on
  int last_change[Rings];
  int last_tick_cycle = -100;
  int last_chosen_cycle[Rings];
  int last_chosen_bytes[Rings];
  bit urgent_seen[Rings];
  bit present_seen[Rings];
  bit credit_seen[Rings];

  // measurements
  longint window_bytes[Rings];
  longint total_bytes[Rings];
  longint chosen[Rings];
  int window_start = 0;
  int windows_done = 0;
  real worst_deviation = 0.0;
  int starve_urgent[Rings];
  int starve_guaranteed[Rings];
  longint starts = 0;
  longint urgent_starts = 0;
  longint class_checks = 0;
  longint urgent_checks = 0;
  longint guaranteed_checks = 0;
  bit measure_fairness = 0;

  function automatic int random_record();
    return (($urandom_range(max_record, min_record)) + 7) & ~7;
  endfunction

  function automatic int flits_of(input int bytes);
    return bytes <= 24 ? 1 : (bytes - 24 + 63) / 64;
  endfunction

  function automatic int slot_of(input logic [RingW-1:0] ring);
    return int'(ring) == RequestRing ? Slot16 : int'(ring);
  endfunction

  function automatic int ring_of(input int slot);
    return slot == Slot16 ? int'(RequestRing) : slot;
  endfunction

  function automatic int size_of(input int slot);
    if (slot == Slot16) return requests;
    return lane_queue[slot][0].size() + lane_queue[slot][1].size();
  endfunction

  function automatic bit urgent_queued(input int slot);
    if (slot == Slot16) return requests > 0;
    for (int lane = 0; lane < Lanes; lane++)
    foreach (lane_queue[slot][lane][i]) if (lane_queue[slot][lane][i].urgent) return 1;
    return 0;
  endfunction

  // registered status as hfh_fanout and hfh_ring present it
  function automatic void drive_status();
    for (int slot = 0; slot < Rings; slot++) begin
      bit urgent = urgent_queued(slot);
      bit present = size_of(slot) > 0;
      if (urgent != urgent_seen[slot] || present != present_seen[slot]) last_change[slot] = cycle;
      urgent_seen[slot]  = urgent;
      present_seen[slot] = present;
    end
    for (int ring = 0; ring < DataRings; ring++) begin
      queue_urgent[ring] <= urgent_seen[ring];
      for (int lane = 0; lane < Lanes; lane++) begin
        int size = lane_queue[ring][lane].size();
        queue_present[ring][lane] <= size > 0;
        queue_more[ring][lane] <= size > 1;
        queue_head_bytes[ring][lane] <= size > 0 ? 17'(lane_queue[ring][lane][0].bytes) : 17'd0;
        queue_next_valid[ring][lane] <= size > 1;
        queue_next_bytes[ring][lane] <= size > 1 ? 17'(lane_queue[ring][lane][1].bytes) : 17'd0;
      end
    end
    request_pending <= requests > 0;
    request_next_valid <= requests > 1;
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
    if (saturated[Slot16] ? requests < 4 : $urandom_range(999) < request_percent && requests < 64)
      requests++;
  endfunction

  // a credit that crosses what any record needs changes the ring's eligibility
  function automatic void note_credit(input int slot);
    bit enough = credit[slot] >= 2 * max_record + 8192;
    if (enough != credit_seen[slot]) last_change[slot] = cycle;
    credit_seen[slot] = enough;
  endfunction

  // credit return of hfh_ring: each charge comes back after a delay unless the host frees nothing
  function automatic void return_space();
    for (int slot = 0; slot < Rings; slot++) begin
      longint amount = 0;
      while (return_due[slot].size() != 0 && return_due[slot][0] <= cycle) begin
        amount += longint'(return_amount[slot].pop_front());
        void'(return_due[slot].pop_front());
      end
      if (!host_stalled[slot] && owed[slot] != 0) begin
        amount += owed[slot];
        owed[slot] = 0;
      end
      credit[slot] += amount;
      note_credit(slot);
      space_return[slot] <= 32'(amount);
    end
  endfunction

  // a tick just now and a charge just now may or may not be seen by the choice, and a misread
  // urgent class costs the model one record
  function automatic longint margin(input int slot, input int rate, input bit urgent);
    longint slack = 64;
    if (cycle - last_tick_cycle <= StableCycles) slack += longint'(rate);
    if (urgent) slack += longint'(max_record);
    if (cycle - last_chosen_cycle[slot] <= StableCycles) slack += last_chosen_bytes[slot];
    return slack;
  endfunction

  // a ring whose inputs or whose service changed just now may be seen either way
  function automatic bit stable(input int slot);
    return cycle - last_change[slot] > StableCycles &&
        cycle - last_chosen_cycle[slot] > StableCycles;
  endfunction

  // the credit covers any record the ring can hold in this test, with returns still in flight
  function automatic bit ready(input int slot);
    return stable(slot) && present_seen[slot] && ring_cfg[slot].enable && credit_seen[slot];
  endfunction

  function automatic bit maybe_urgent(input int slot);
    return !stable(slot) || (urgent_seen[slot] && hfh_ref_sched_urgent_bucket(slot) >
                             -margin(slot, int'(urgent_rate), 1));
  endfunction

  function automatic bit maybe_guaranteed(input int slot);
    return !stable(slot) || (ring_cfg[slot].min_rate != 0 && hfh_ref_sched_min_bucket(slot) >
                             -margin(slot, int'(ring_cfg[slot].min_rate), 0));
  endfunction

  // class order for a record start just seen on the pop port
  function automatic void check_choice(input int chosen_slot);
    bit some_urgent = 0;
    bit some_guaranteed = 0;
    bit maybe_urgent_any = 0;
    bit by_urgent = maybe_urgent(chosen_slot);
    bit by_guaranteed = maybe_guaranteed(chosen_slot);
    class_checks++;
    if (!ring_cfg[chosen_slot].enable) fail($sformatf("choice of disabled ring %0d", chosen_slot));
    for (int slot = 0; slot < Rings; slot++) begin
      if (slot == chosen_slot) continue;
      // with no urgent rate only the request ring can be urgent
      if (!stable(slot)) begin
        if (urgent_rate != 0 || slot == Slot16) maybe_urgent_any = 1;
        continue;
      end
      if (ready(
              slot
          ) && urgent_seen[slot] && hfh_ref_sched_urgent_bucket(
              slot
          ) > margin(
              slot, int'(urgent_rate), 1
          ))
        some_urgent = 1;
      if (urgent_seen[slot] && present_seen[slot] && hfh_ref_sched_urgent_bucket(
              slot
          ) > -margin(
              slot, int'(urgent_rate), 1
          ))
        maybe_urgent_any = 1;
      if (ready(
              slot
          ) && ring_cfg[slot].min_rate != 0 && hfh_ref_sched_min_bucket(
              slot
          ) > margin(
              slot, int'(ring_cfg[slot].min_rate), 0
          ))
        some_guaranteed = 1;
    end
    if (some_urgent) urgent_checks++;
    if (!maybe_urgent_any && some_guaranteed) guaranteed_checks++;
    if (some_urgent && !by_urgent) begin
      for (int slot = 0; slot < Rings; slot++)
      $display(
          "ring %0d: stable %b ready %b urgent %b present %b urgent bucket %0d credit %0d last chosen %0d",
          slot,
          stable(
              slot
          ),
          ready(
              slot
          ),
          urgent_seen[slot],
          present_seen[slot],
          hfh_ref_sched_urgent_bucket(
              slot
          ),
          credit[slot],
          last_chosen_cycle[slot]
      );
      $display("chosen %0d, last tick %0d", chosen_slot, last_tick_cycle);
    end
    if (some_urgent && !by_urgent)
      fail($sformatf("ring %0d chosen outside the urgent class while a ring was urgent", chosen_slot
           ));
    if (!maybe_urgent_any && !by_urgent && some_guaranteed && !by_guaranteed)
      fail($sformatf("ring %0d chosen by weight while a ring was below its guarantee", chosen_slot
           ));
    if (chosen_slot == Slot16 && !by_urgent && !by_guaranteed)
      fail("request ring chosen in the weighted class");
    if (chosen_slot < DataRings && ring_cfg[chosen_slot].weight == 0 && !by_urgent &&
        !by_guaranteed)
      fail($sformatf("ring %0d of weight 0 chosen by weight", chosen_slot));
    if (chosen_slot == Slot16 && urgent_rate == 0 && ring_cfg[Slot16].min_rate == 0)
      fail("request ring chosen with no urgent rate and no guarantee");

    // round robin within a class: a ring that stays eligible is not passed over for long
    for (int slot = 0; slot < Rings; slot++) begin
      bit sure_urgent = ready(
          slot
      ) && urgent_seen[slot] && hfh_ref_sched_urgent_bucket(
          slot
      ) > UrgentCap / 2;
      bit sure_guaranteed = ready(
          slot
      ) && ring_cfg[slot].min_rate != 0 && hfh_ref_sched_min_bucket(
          slot
      ) > longint'(ring_cfg[slot].min_rate) * 8;
      if (slot == chosen_slot || !sure_urgent) starve_urgent[slot] = 0;
      else if (some_urgent) starve_urgent[slot]++;
      if (slot == chosen_slot || !sure_guaranteed || some_urgent) starve_guaranteed[slot] = 0;
      else starve_guaranteed[slot]++;
      if (starve_urgent[slot] > Rings)
        fail($sformatf(
             "urgent ring %0d passed over by %0d urgent choices", slot, starve_urgent[slot]));
      if (starve_guaranteed[slot] > Rings)
        fail($sformatf(
             "guaranteed ring %0d passed over by %0d choices", slot, starve_guaranteed[slot]));
    end
  endfunction

  // one pop seen on the port: record start or a further flit of the record in progress
  function automatic void take_pop();
    int slot = slot_of(pop_ring);
    if (int'(pop_ring) >= DataRings && int'(pop_ring) != RequestRing)
      fail($sformatf("pop of ring %0d", pop_ring));
    if (hold_previous) fail("pop decided while hold was high");
    if (pop_sop) begin
      int bytes;
      bit urgent_class;
      if (flits_left != 0) fail("record start before the last record's flits");
      if (slot == Slot16) begin
        if (requests == 0) fail("request ring chosen without a record");
        bytes = RequestRecord;
      end else begin
        if (lane_queue[slot][pop_lane].size() == 0)
          fail($sformatf("pop of empty ring %0d lane %0d", slot, pop_lane));
        bytes = lane_queue[slot][pop_lane][0].bytes;
      end
      if (int'(pop_bytes) != bytes)
        fail($sformatf("ring %0d pop bytes %0d, head record %0d", slot, pop_bytes, bytes));
      check_choice(slot);

      // urgent class when the ring showed an urgent record and its bucket was positive
      urgent_class = urgent_seen[slot] && hfh_ref_sched_urgent_bucket(slot) > 0;
      hfh_ref_sched_served(slot, bytes, int'(urgent_class));
      if (urgent_class) urgent_starts++;

      credit[slot] -= longint'(2 * bytes - 8);
      note_credit(slot);
      if (credit[slot] < 0)
        fail($sformatf("ring %0d chosen beyond its space credit (%0d)", slot, credit[slot]));
      if (host_stalled[slot]) owed[slot] += longint'(2 * bytes - 8);
      else begin
        return_amount[slot].push_back(2 * bytes - 8);
        return_due[slot].push_back(cycle + ReturnDelay);
      end

      last_chosen_cycle[slot] = cycle;
      last_chosen_bytes[slot] = bytes;
      total_bytes[slot] += bytes;
      chosen[slot]++;
      starts++;
      if (measure_fairness) window_bytes[slot] += bytes;
      flits_left = flits_of(bytes);
      held_slot  = slot;
      held_lane  = int'(pop_lane);
    end else begin
      if (flits_left == 0) fail("pop without a record in progress");
      if (slot != held_slot || int'(pop_lane) != held_lane) fail("record pops left their queue");
    end
    flits_left--;
    if (flits_left == 0) begin
      if (held_slot == Slot16) requests--;
      else void'(lane_queue[held_slot][held_lane].pop_front());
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
      if (tick) begin
        hfh_ref_sched_tick();
        last_tick_cycle = cycle;
      end
      if (pop_valid) take_pop();
      fill_queues();
      drive_status();
      return_space();
      hold_previous = hold;
      hold <= hold_percent > 0 && $urandom_range(99) < hold_percent;
      if (measure_fairness && cycle - window_start >= Window) begin
        close_window();
        for (int slot = 0; slot < Rings; slot++) window_bytes[slot] = 0;
        window_start = cycle;
      end
    end
    tick <= ((cycle + 1) % TickPeriod) == 0;
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_rates(input int slot, input int weight, input int min_rate);
    ring_cfg[slot].weight   = 4'(weight);
    ring_cfg[slot].min_rate = 16'(min_rate);
    hfh_ref_sched_rates(slot, min_rate, int'(urgent_rate));
  endtask

  task automatic set_urgent_rate(input int rate);
    urgent_rate = 16'(rate);
    for (int slot = 0; slot < Rings; slot++)
      hfh_ref_sched_rates(slot, int'(ring_cfg[slot].min_rate), rate);
  endtask

  task automatic clear_queues();
    for (int slot = 0; slot < Rings; slot++) begin
      saturated[slot] = 0;
      fill_percent[slot] = 0;
      urgent_percent[slot] = 0;
      host_stalled[slot] = 0;
      if (slot < DataRings) begin
        lane_queue[slot][0].delete();
        lane_queue[slot][1].delete();
      end
    end
    requests = 0;
  endtask

  // each phase starts from reset with every ring cleared, so its credit is the ring size less 64,
  // because the guaranteed bucket has no lower bound and an earlier phase would leave a debt
  task automatic settle();
    @(negedge clk);
    running = 0;
    rst_n   = 0;
    clear_queues();
    request_percent = 0;
    hold_percent = 0;
    hold = 0;
    hold_previous = 0;
    flits_left = 0;
    for (int ring = 0; ring < DataRings; ring++) begin
      queue_urgent[ring] = 0;
      for (int lane = 0; lane < Lanes; lane++) begin
        queue_present[ring][lane] = 0;
        queue_more[ring][lane] = 0;
        queue_head_bytes[ring][lane] = '0;
        queue_next_valid[ring][lane] = 0;
        queue_next_bytes[ring][lane] = '0;
      end
    end
    request_pending = 0;
    request_next_valid = 0;
    hfh_ref_sched_reset(int'(urgent_rate));
    for (int slot = 0; slot < Rings; slot++) begin
      hfh_ref_sched_rates(slot, int'(ring_cfg[slot].min_rate), int'(urgent_rate));
      ring_clear[slot] = 1;
      ring_active[slot] = 0;
      ring_room[slot] = 1;
      space_return[slot] = '0;
      credit[slot] = (longint'(1) << SizeLog2) - 64;
      owed[slot] = 0;
      return_amount[slot].delete();
      return_due[slot].delete();
      last_change[slot] = cycle;
      urgent_seen[slot] = 0;
      present_seen[slot] = 0;
      credit_seen[slot] = 1;
      starve_urgent[slot] = 0;
      starve_guaranteed[slot] = 0;
    end
    wait_cycles(3);
    rst_n = 1;
    wait_cycles(2);
    for (int slot = 0; slot < Rings; slot++) begin
      ring_clear[slot]  = 0;
      ring_active[slot] = 1;
    end
    running = 1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    quantum = 16'd512;
    urgent_rate = 16'd0;
    request_bytes = 17'(RequestRecord);
    request_next_bytes = 17'(RequestRecord);
    tick = 0;
    hold = 0;
    for (int slot = 0; slot < Rings; slot++) begin
      ring_cfg[slot] = '0;
      ring_cfg[slot].enable = 1;
      ring_cfg[slot].size_log2 = 5'(SizeLog2);
      ring_cfg[slot].weight = 4'd1;
      last_chosen_cycle[slot] = -100;
      last_chosen_bytes[slot] = 0;
      window_bytes[slot] = 0;
      total_bytes[slot] = 0;
      chosen[slot] = 0;
    end

    // weighted share of sixteen saturated rings, weights 1 to 8
    for (int ring = 0; ring < DataRings; ring++) set_rates(ring, ring % 8 + 1, 0);
    set_rates(Slot16, 1, 0);
    settle();
    for (int ring = 0; ring < DataRings; ring++) saturated[ring] = 1;
    wait_cycles(20000);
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
    if (chosen[Slot16] != 0) fail("request ring chosen while it held no record");

    // guaranteed minimums for two rings of weight 1 among rings of weight 8
    for (int ring = 0; ring < DataRings; ring++) set_rates(ring, 8, 0);
    set_rates(3, 1, 2048);
    set_rates(12, 1, 2048);
    settle();
    for (int ring = 0; ring < DataRings; ring++) saturated[ring] = 1;
    wait_cycles(TickPeriod * 20);
    begin
      automatic longint start_three = total_bytes[3];
      automatic longint start_twelve = total_bytes[12];
      automatic int start_cycle = cycle;
      longint expected;
      wait_cycles(TickPeriod * 150);
      expected = longint'(2048) * longint'((cycle - start_cycle) / TickPeriod);
      $display("guaranteed rings 3 and 12: %0d and %0d bytes served against a minimum of %0d",
               total_bytes[3] - start_three, total_bytes[12] - start_twelve, expected);
      if (total_bytes[3] - start_three < expected - 16 * 2048 ||
          total_bytes[12] - start_twelve < expected - 16 * 2048)
        fail("a guaranteed ring got less than its minimum");
    end

    // urgent class limited by its bucket: ring 5 has no weight and no minimum, so every byte it
    // gets is urgent, and ring 9 is urgent with weight 4, so its urgent bytes come out of its share
    for (int ring = 0; ring < DataRings; ring++) set_rates(ring, 4, 0);
    set_rates(5, 0, 0);
    set_rates(Slot16, 1, 512);
    set_urgent_rate(1024);
    settle();
    for (int ring = 0; ring < DataRings; ring++) saturated[ring] = 1;
    urgent_percent[5] = 100;
    urgent_percent[9] = 100;
    request_percent   = 20;
    wait_cycles(TickPeriod * 20);
    begin
      automatic longint start_bytes[Rings];
      automatic int start_cycle = cycle;
      longint allowed;
      longint request_allowed;
      longint others = 0;
      real mean;
      real deviation;
      int ticks;
      for (int slot = 0; slot < Rings; slot++) start_bytes[slot] = total_bytes[slot];
      wait_cycles(TickPeriod * 300);
      ticks = (cycle - start_cycle) / TickPeriod + 1;
      allowed = longint'(1024) * ticks + UrgentCap + max_record;
      request_allowed = longint'(1024 + 512) * ticks + UrgentCap + 16 * 512 + 2 * RequestRecord;
      $display("urgent ring 5: %0d bytes against a limit of %0d", total_bytes[5] - start_bytes[5],
               allowed);
      $display("request ring: %0d bytes against a limit of %0d",
               total_bytes[Slot16] - start_bytes[Slot16], request_allowed);
      if (total_bytes[5] - start_bytes[5] > allowed)
        fail("the urgent ring took more than its urgent bucket allows");
      if (total_bytes[5] - start_bytes[5] < longint'(1024) * (ticks - 2) - UrgentCap)
        fail("the urgent ring got less than its urgent rate");
      if (total_bytes[Slot16] - start_bytes[Slot16] > request_allowed)
        fail("the request ring took more than its urgent and guaranteed buckets allow");
      if (total_bytes[Slot16] - start_bytes[Slot16] == 0) fail("the request ring was never served");
      for (int ring = 0; ring < DataRings; ring++)
      if (ring != 5 && ring != 9) others += total_bytes[ring] - start_bytes[ring];
      mean = real'(others) / real'(DataRings - 2);
      deviation = (real'(total_bytes[9] - start_bytes[9]) - mean) / mean;
      $display("urgent ring 9 of weight 4: %0d bytes, mean of the other rings of weight 4 %0.0f",
               total_bytes[9] - start_bytes[9], mean);
      if (deviation > 0.15 || deviation < -0.15)
        fail($sformatf(
             "ring 9 got %0.1f%% against the other rings of its weight, urgent bytes not charged",
             100.0 * deviation
             ));
    end

    // mixed classes: a ring whose host frees nothing, empty rings, weight 0, hold and changing
    // inputs
    for (int ring = 0; ring < DataRings; ring++)
    set_rates(ring, $urandom_range(8), $urandom_range(2) == 0 ? $urandom_range(800, 100) : 0);
    set_rates(4, 0, 0);
    set_rates(7, 2, 0);
    set_rates(10, 1, 800);
    set_rates(11, 1, 800);
    settle();
    for (int ring = 0; ring < DataRings; ring++) begin
      fill_percent[ring]   = $urandom_range(400);
      urgent_percent[ring] = $urandom_range(3) == 0 ? 20 : 0;
    end
    saturated[4] = 1;
    urgent_percent[4] = 0;
    saturated[7] = 1;
    host_stalled[7] = 1;
    saturated[10] = 1;
    saturated[11] = 1;
    request_percent = 10;
    hold_percent = 10;
    begin
      automatic longint weightless = chosen[4];
      automatic longint stalled_before;
      automatic longint others_before;
      wait_cycles(40000);
      if (chosen[7] == 0) fail("ring 7 not chosen while it had credit");
      stalled_before = chosen[7];
      others_before  = starts;
      wait_cycles(40000);
      if (chosen[7] != stalled_before) fail("ring 7 chosen after its credit ran out");
      if (starts - others_before < 1000)
        fail("the other rings stopped behind a ring without space");
      if (chosen[4] != weightless)
        fail("a ring of weight 0 without a guarantee or urgent record was chosen");
      $display("space: ring 7 took %0d records, then none while its host freed nothing",
               stalled_before);
      host_stalled[7] = 0;
      $display("cycle %0d: host of ring 7 frees %0d bytes", cycle, owed[7]);
      wait_cycles(20000);
      if (chosen[7] == stalled_before) fail("ring 7 not chosen after its space returned");
    end
    $display(
        "%0d record starts, %0d urgent, %0d class checks (%0d with an urgent ring, %0d with a guaranteed ring)",
        starts, urgent_starts, class_checks, urgent_checks, guaranteed_checks);
    if (urgent_checks == 0 || guaranteed_checks == 0) fail("the class order was never checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
