module tb_sched_smoke;

  import hfh_pkg::*;

  localparam hfh_cfg_t CFG = HFH_CFG;
  localparam int NumRings = CFG.num_rings;
  localparam int NumSlots = NumRings + 1;
  localparam int TickPeriod = 320;
  localparam int Window = 200000;
  localparam int Checkpoint = 10000;
  localparam int FairnessCycles = 420000;
  localparam int ClassCycles = 230000;
  localparam int WatchdogCycles = 1500000;
  localparam int UrgentCap = 16384;
  localparam int RequestRecord = 56;
  localparam int SizeLog2 = 16;
  localparam int ReturnDelay = 6;

  logic                      clk;
  logic                      rst_n;
  logic                      tick;
  hfh_ring_cfg_t             ring_cfg        [NumSlots];
  logic          [     15:0] quantum;
  logic          [     15:0] urgent_rate;
  logic          [      7:0] queue_items     [NumRings] [2];
  logic                      queue_present   [NumRings] [2];
  logic                      queue_more      [NumRings] [2];
  logic          [     16:0] queue_head_bytes[NumRings] [2];
  logic                      queue_next_valid[NumRings] [2];
  logic          [     16:0] queue_next_bytes[NumRings] [2];
  logic                      queue_urgent    [NumRings];
  logic                      request_pending;
  logic          [     16:0] request_bytes;
  logic                      ring_active     [NumSlots];
  logic                      ring_clear      [NumSlots];
  logic                      ring_room       [NumSlots];
  logic          [     31:0] space_return    [NumSlots];
  logic                      hold;
  logic                      pop_valid;
  logic          [RingW-1:0] pop_ring;
  logic                      pop_lane;
  logic                      pop_sop;
  logic          [     16:0] pop_bytes;

  hfh_sched #(
      .CFG(CFG)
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
      .request_next_valid_i(request_pending),
      .request_next_bytes_i(request_bytes),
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  task automatic fail(input string message);
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
    $fatal(1);
  endtask

  function automatic int slot_of(input logic [RingW-1:0] ring);
    return int'(ring) == RequestRing ? NumRings : int'(ring);
  endfunction

  function automatic int flits_of(input int bytes);
    return (bytes <= 24) ? 1 : (bytes - 24 + 63) / 64;
  endfunction

  // queue model of hfh_fanout: a pop shows in the status from the next cycle
  int     records                         [NumRings] [2] [$];
  bit     saturated                       [NumRings];
  int     record_choice = 0;
  longint delivered                       [NumSlots];
  longint urgent_bytes                    [NumSlots];
  longint snapshot                        [NumSlots] [$];
  longint urgent_snapshot                 [NumSlots] [$];
  int     chosen                          [NumSlots];
  int     flits_left = 0;
  int     held_slot;
  int     held_lane;
  int     pops = 0;
  int     starts = 0;
  int     same_ring_runs = 0;
  int     last_slot = -1;
  bit     hold_random = 1'b0;
  bit     hold_previous = 1'b0;
  bit     request_pending_previous = 1'b0;

  // host space: what a chosen record was charged comes back after a delay unless the host stalls
  longint credit_model                    [NumSlots];
  longint owed                            [NumSlots];
  bit     host_stalled                    [NumSlots];
  int     return_queue                    [NumSlots] [$];
  longint return_due                      [NumSlots] [$];

  function automatic int random_record();
    case (record_choice)
      0: return 24 + 8 * $urandom_range(3, 125);
      1: return 48;
      default: return 24 + 8 * $urandom_range(1, 40);
    endcase
  endfunction

  function automatic bit urgent_slot(input int slot);
    if (slot == NumRings) return request_pending;
    return queue_urgent[slot];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (pop_valid) begin
        int slot;
        slot = slot_of(pop_ring);
        pops++;
        if (hold_previous) fail("pop decided while the ring writer held the port");
        if (pop_sop) begin
          int bytes;
          if (flits_left != 0) fail("record start before the last record's flits");
          if (slot == NumRings) begin
            if (!request_pending_previous) fail("request ring chosen without a record");
            bytes = RequestRecord;
          end else begin
            if (records[slot][pop_lane].size() == 0) fail("pop of an empty queue");
            bytes = records[slot][pop_lane][0];
          end
          if (int'(pop_bytes) != bytes) fail("pop bytes differ from the head record");
          if (!ring_cfg[slot].enable) fail("pop of a disabled ring");
          credit_model[slot] -= longint'(2 * bytes - 8);
          if (credit_model[slot] < 0) fail($sformatf("ring %0d chosen beyond its space", slot));
          if (host_stalled[slot]) begin
            owed[slot] += longint'(2 * bytes - 8);
          end else begin
            return_queue[slot].push_back(2 * bytes - 8);
            return_due[slot].push_back(longint'(cycle + ReturnDelay));
          end
          delivered[slot] += longint'(bytes);
          if (urgent_slot(slot)) urgent_bytes[slot] += longint'(bytes);
          chosen[slot]++;
          starts++;
          if (slot == last_slot) same_ring_runs++;
          last_slot  = slot;
          flits_left = flits_of(bytes);
          held_slot  = slot;
          held_lane  = int'(pop_lane);
        end else begin
          if (flits_left == 0) fail("continuation pop without a record");
          if (slot != held_slot || int'(pop_lane) != held_lane) fail("record pops left its queue");
        end
        flits_left--;
        if (flits_left == 0 && slot != NumRings) void'(records[slot][held_lane].pop_front());
      end

      for (int ring = 0; ring < NumRings; ring++) begin
        for (int lane = 0; lane < 2; lane++) begin
          while (saturated[ring] && records[ring][lane].size() < 40) begin
            records[ring][lane].push_back(random_record());
          end
        end
      end
      for (int ring = 0; ring < NumRings; ring++) begin
        for (int lane = 0; lane < 2; lane++) begin
          int size;
          size = records[ring][lane].size();
          queue_items[ring][lane] <= 8'(size > 255 ? 255 : size);
          queue_present[ring][lane] <= size > 0;
          queue_more[ring][lane] <= size > 1;
          queue_head_bytes[ring][lane] <= size == 0 ? 17'd0 : 17'(records[ring][lane][0]);
          queue_next_valid[ring][lane] <= size > 1;
          queue_next_bytes[ring][lane] <= size > 1 ? 17'(records[ring][lane][1]) : 17'd0;
        end
      end

      for (int slot = 0; slot < NumSlots; slot++) begin
        longint amount;
        amount = 0;
        while (return_due[slot].size() != 0 && return_due[slot][0] <= longint'(cycle)) begin
          amount += longint'(return_queue[slot].pop_front());
          void'(return_due[slot].pop_front());
        end
        if (!host_stalled[slot] && owed[slot] != 0) begin
          amount += owed[slot];
          owed[slot] = 0;
        end
        credit_model[slot] += amount;
        space_return[slot] <= 32'(amount);
      end
      hold_previous = hold;
      request_pending_previous = request_pending;
      hold <= hold_random && $urandom_range(0, 9) == 0;
    end
  end

  // tick and checkpoints
  always @(negedge clk) begin
    tick = rst_n && cycle % TickPeriod == 0;
    if (rst_n && cycle % Checkpoint == 0) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        snapshot[slot].push_back(delivered[slot]);
        urgent_snapshot[slot].push_back(urgent_bytes[slot]);
      end
    end
  end

  function automatic void clear_counts();
    for (int slot = 0; slot < NumSlots; slot++) begin
      delivered[slot] = 0;
      urgent_bytes[slot] = 0;
      chosen[slot] = 0;
      snapshot[slot].delete();
      urgent_snapshot[slot].delete();
    end
    pops = 0;
    starts = 0;
    same_ring_runs = 0;
  endfunction

  // reset, with every ring cleared so that its credit starts at the ring size less 64
  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    flits_left = 0;
    for (int ring = 0; ring < NumRings; ring++) begin
      records[ring][0].delete();
      records[ring][1].delete();
      queue_items[ring][0] = '0;
      queue_items[ring][1] = '0;
      queue_next_valid[ring][0] = 1'b0;
      queue_next_valid[ring][1] = 1'b0;
      queue_present[ring][0] = 1'b0;
      queue_present[ring][1] = 1'b0;
      queue_more[ring][0] = 1'b0;
      queue_more[ring][1] = 1'b0;
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      ring_clear[slot]   = 1'b1;
      ring_active[slot]  = 1'b0;
      credit_model[slot] = (longint'(1) << SizeLog2) - 64;
      owed[slot]         = 0;
      return_queue[slot].delete();
      return_due[slot].delete();
      space_return[slot] = '0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int slot = 0; slot < NumSlots; slot++) begin
      ring_clear[slot]  = 1'b0;
      ring_active[slot] = 1'b1;
    end
  endtask

  // share of each ring over every window that starts on a checkpoint
  task automatic check_shares(input string name, input bit counted[NumSlots],
                              input real weight[NumSlots]);
    int  points = snapshot[0].size();
    int  span = Window / Checkpoint;
    real worst = 0.0;
    int  windows = 0;
    for (int first = 1; first + span < points; first++) begin
      real total = 0.0;
      real total_weight = 0.0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (counted[slot]) begin
          total += real'(snapshot[slot][first+span] - snapshot[slot][first]);
          total_weight += weight[slot];
        end
      end
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (counted[slot]) begin
          real share = real'(snapshot[slot][first+span] - snapshot[slot][first]) / total;
          real target = weight[slot] / total_weight;
          real error = (share - target) / target;
          if (error < 0) error = -error;
          if (error > worst) worst = error;
          if (error > 0.03) begin
            fail($sformatf("%s: ring %0d share %f, weighted share %f", name, slot, share, target));
          end
        end
      end
      windows++;
    end
    if (windows == 0) fail($sformatf("%s: no complete window", name));
    $display("%s: %0d windows of %0d cycles, worst share error %.2f%%", name, windows, Window,
             worst * 100.0);
  endtask

  // scenario
  int  seed;
  bit  counted[NumSlots];
  real weight [NumSlots];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d, %0d rings and the request ring", seed, NumRings);
    void'($urandom(seed));

    rst_n = 1'b0;
    tick = 1'b0;
    hold = 1'b0;
    request_pending = 1'b0;
    request_bytes = 17'(RequestRecord);
    quantum = 16'd512;
    urgent_rate = 16'd0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      ring_cfg[slot] = '0;
      ring_cfg[slot].enable = 1'b1;
      ring_cfg[slot].size_log2 = 5'(SizeLog2);
      ring_cfg[slot].weight = 4'((slot % 8) + 1);
      ring_room[slot] = 1'b1;
      host_stalled[slot] = 1'b0;
    end
    for (int ring = 0; ring < NumRings; ring++) begin
      saturated[ring] = 1'b1;
      queue_urgent[ring] = 1'b0;
    end
    clear_counts();
    restart();

    // weighted shares of saturated rings, with the ring writer holding the pop port now and then
    hold_random = 1'b1;
    repeat (FairnessCycles) @(negedge clk);
    for (int slot = 0; slot < NumSlots; slot++) begin
      counted[slot] = slot < NumRings;
      weight[slot]  = real'((slot % 8) + 1);
    end
    check_shares("weights 1 to 8", counted, weight);
    hold_random   = 1'b0;

    // one record start per cycle with 48-byte records, runs of one ring kept while its
    // deficit covers the next record
    record_choice = 1;
    restart();
    repeat (100) @(negedge clk);
    clear_counts();
    repeat (20000) @(negedge clk);
    $display("48-byte records: %0d starts in 20000 cycles, %0d back to back on one ring", starts,
             same_ring_runs);
    if (starts < 19950) fail("fewer than one record start per cycle");
    if (same_ring_runs < starts / 4) fail("rings do not keep their turn");

    // urgent service of ring 3 is held to its bucket, a ring below its minimum comes first
    record_choice = 0;
    restart();
    clear_counts();
    urgent_rate = 16'd2048;
    ring_cfg[5].weight = 4'd1;
    ring_cfg[5].min_rate = 16'd4096;
    @(negedge clk);
    queue_urgent[3] = 1'b1;
    request_pending = 1'b1;
    repeat (ClassCycles) @(negedge clk);
    begin : class_check
      automatic int points = snapshot[0].size();
      automatic int span = Window / Checkpoint;
      automatic real ticks = real'(Window) / real'(TickPeriod);
      automatic
      real
      urgent_window = real'(urgent_snapshot[3][points-1] - urgent_snapshot[3][points-1-span]);
      automatic
      real
      request_window = real'(urgent_snapshot[NumRings][points-1]
                                    - urgent_snapshot[NumRings][points-1-span]);
      automatic real minimum_window = real'(snapshot[5][points-1] - snapshot[5][points-1-span]);
      automatic real urgent_bound = 2048.0 * ticks;
      automatic real minimum_bound = 4096.0 * ticks;
      $display("ring 3 urgent %0.0f bytes, bucket allows %0.0f", urgent_window, urgent_bound);
      $display("request ring urgent %0.0f bytes, bucket allows %0.0f", request_window,
               urgent_bound);
      $display("ring 5 delivered %0.0f bytes, minimum %0.0f", minimum_window, minimum_bound);
      if (urgent_window > urgent_bound + UrgentCap + 8192 || urgent_window < 0.97 * urgent_bound) begin
        fail("ring 3 urgent service does not follow its bucket");
      end
      if (request_window > urgent_bound + UrgentCap + 8192 || request_window < 0.97 * urgent_bound) begin
        fail("request ring urgent service does not follow its bucket");
      end
      if (minimum_window < 0.97 * minimum_bound) fail("ring 5 is below its guaranteed minimum");
      if (chosen[NumRings] == 0) fail("request ring never chosen");
      for (int slot = 0; slot < NumSlots; slot++) begin
        counted[slot] = slot < NumRings && slot != 3 && slot != 5;
        weight[slot]  = real'((slot % 8) + 1);
      end
      check_shares("other rings beside urgent and minimum", counted, weight);
    end

    // a ring whose host frees nothing is chosen only while its credit lasts
    queue_urgent[3] = 1'b0;
    request_pending = 1'b0;
    @(negedge clk);
    host_stalled[7] = 1'b1;
    chosen[7] = 0;
    repeat (40000) @(negedge clk);
    if (chosen[7] == 0) fail("ring 7 not chosen while it had credit");
    begin : stall_check
      automatic int taken_before = chosen[7];
      repeat (20000) @(negedge clk);
      if (chosen[7] != taken_before) fail("ring 7 chosen after its credit ran out");
      $display("credit: ring 7 took %0d records, then none while its host freed nothing",
               taken_before);
    end
    host_stalled[7] = 1'b0;
    chosen[7] = 0;
    repeat (20000) @(negedge clk);
    if (chosen[7] == 0) fail("ring 7 not chosen after its space returned");
    $display("space check: pass");

    $display("TEST PASSED");
    $finish;
  end

endmodule
