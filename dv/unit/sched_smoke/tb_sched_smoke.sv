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
  localparam int WatchdogCycles = 1200000;
  localparam int UrgentCap = 16384;
  localparam int RequestRecord = 64;

  logic                      clk;
  logic                      rst_n;
  logic                      tick;
  hfh_ring_cfg_t             ring_cfg        [NumSlots];
  logic          [     15:0] quantum;
  logic          [     15:0] urgent_rate;
  logic          [      7:0] queue_items     [NumRings] [2];
  logic          [     16:0] queue_head_bytes[NumRings] [2];
  logic                      queue_urgent    [NumRings];
  logic                      request_pending;
  logic                      space_ok        [NumSlots];
  logic                      grant_valid;
  logic          [RingW-1:0] grant_ring;
  logic                      grant_urgent;
  logic          [     16:0] grant_budget;
  logic                      grant_ready;
  logic                      served_valid;
  logic          [RingW-1:0] served_ring;
  logic          [     16:0] served_bytes;
  logic                      served_urgent;

  hfh_sched #(
      .CFG(CFG)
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

  // saturated ring queues and a model of the ring unit serving a grant
  int     records            [NumRings] [2] [$];
  bit     saturated          [NumRings];
  longint delivered          [NumSlots];
  longint urgent_bytes       [NumSlots];
  longint snapshot           [NumSlots] [$];
  longint urgent_snapshot    [NumSlots] [$];
  int     grants             [NumSlots];
  int     request_grants = 0;
  bit     space_blocked      [NumSlots];

  // grants taken by the ring model, the first one is being served
  typedef struct {
    int slot;
    bit urgent;
    int left;
    int total;
  } taken_t;

  taken_t taken               [$];
  int     take_limit = 1;
  int     pipelined_takes = 0;
  int     accept_delay = 0;
  bit     serving = 1'b0;
  int     beats_left;
  int     current_lane;
  int     current_bytes;
  int     lane_turn = 0;

  function automatic int random_record();
    return 24 + 8 * $urandom_range(3, 125);
  endfunction

  function automatic int slot_of(input logic [RingW-1:0] ring);
    return int'(ring) == RequestRing ? NumRings : int'(ring);
  endfunction

  // picks a lane whose head record fits, or -1
  function automatic int pick_lane(input int slot, input int left);
    if (slot == NumRings) return (request_pending && RequestRecord <= left) ? 0 : -1;
    for (int step = 0; step < 2; step++) begin
      int lane = (lane_turn + step) % 2;
      if (records[slot][lane].size() != 0 && records[slot][lane][0] <= left) return lane;
    end
    return -1;
  endfunction

  always @(negedge clk) begin
    grant_ready  = 1'b0;
    served_valid = 1'b0;
    if (rst_n) begin
      for (int ring = 0; ring < NumRings; ring++) begin
        for (int lane = 0; lane < 2; lane++) begin
          while (saturated[ring] && records[ring][lane].size() < 40) begin
            records[ring][lane].push_back(random_record());
          end
        end
      end

      // take a grant, while serving another one when take_limit allows
      if (grant_valid && taken.size() < take_limit) begin
        if (accept_delay == 0) begin
          taken_t grant;
          grant.slot   = slot_of(grant_ring);
          grant.urgent = grant_urgent;
          grant.left   = int'(grant_budget);
          grant.total  = 0;
          taken.push_back(grant);
          grant_ready = 1'b1;
          grants[grant.slot]++;
          if (taken.size() == 2) pipelined_takes++;
          if (grant.slot == NumRings) request_grants++;
          accept_delay = $urandom_range(2);
        end else begin
          accept_delay--;
        end
      end

      // serve the first grant one beat per cycle, report it when no head record fits
      if (serving) begin
        if (beats_left > 0) beats_left--;
        if (beats_left == 0) begin
          delivered[taken[0].slot] += longint'(current_bytes);
          if (taken[0].urgent) urgent_bytes[taken[0].slot] += longint'(current_bytes);
          taken[0].total += current_bytes;
          taken[0].left -= current_bytes;
          serving = 1'b0;
        end
      end
      if (!serving && taken.size() != 0 && !(grant_ready && taken.size() == 1)) begin
        current_lane = pick_lane(taken[0].slot, taken[0].left);
        if (current_lane < 0) begin
          served_valid  = 1'b1;
          served_ring   = taken[0].slot == NumRings ? RingW'(RequestRing) : RingW'(taken[0].slot);
          served_bytes  = 17'(taken[0].total);
          served_urgent = taken[0].urgent;
          void'(taken.pop_front());
        end else begin
          if (taken[0].slot == NumRings) begin
            current_bytes = RequestRecord;
          end else begin
            current_bytes = records[taken[0].slot][current_lane].pop_front();
            lane_turn = 1 - current_lane;
          end
          beats_left = (current_bytes + 63) / 64;
          serving = 1'b1;
        end
      end

      for (int ring = 0; ring < NumRings; ring++) begin
        for (int lane = 0; lane < 2; lane++) begin
          int size;
          size = records[ring][lane].size();
          queue_items[ring][lane] = 8'(size > 255 ? 255 : size);
          queue_head_bytes[ring][lane] = size == 0 ? 17'd0 : 17'(records[ring][lane][0]);
        end
      end
    end
  end

  // a grant decided after the ring lost its space names another ring
  bit grant_seen = 1'b0;
  always @(negedge clk) begin
    if (rst_n && grant_valid && !grant_seen && space_blocked[slot_of(grant_ring)]) begin
      fail($sformatf("ring %0d granted without space", grant_ring));
    end
    grant_seen = grant_valid;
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
      grants[slot] = 0;
      snapshot[slot].delete();
      urgent_snapshot[slot].delete();
    end
  endfunction

  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    taken.delete();
    serving = 1'b0;
    for (int ring = 0; ring < NumRings; ring++) begin
      records[ring][0].delete();
      records[ring][1].delete();
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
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
    grant_ready = 1'b0;
    served_valid = 1'b0;
    served_ring = '0;
    served_bytes = '0;
    served_urgent = 1'b0;
    request_pending = 1'b0;
    quantum = 16'd512;
    urgent_rate = 16'd0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      ring_cfg[slot] = '0;
      ring_cfg[slot].enable = 1'b1;
      ring_cfg[slot].weight = 4'((slot % 8) + 1);
      space_ok[slot] = 1'b1;
      space_blocked[slot] = 1'b0;
    end
    for (int ring = 0; ring < NumRings; ring++) begin
      saturated[ring] = 1'b1;
      queue_urgent[ring] = 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        queue_items[ring][lane] = '0;
        queue_head_bytes[ring][lane] = '0;
      end
    end
    clear_counts();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // weighted shares of saturated rings
    repeat (FairnessCycles) @(negedge clk);
    for (int slot = 0; slot < NumSlots; slot++) begin
      counted[slot] = slot < NumRings;
      weight[slot]  = real'((slot % 8) + 1);
    end
    check_shares("weights 1 to 8", counted, weight);

    // urgent service of ring 3 is held to its bucket, a ring below its minimum comes first
    restart();
    clear_counts();
    take_limit = 2;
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
      if (request_grants == 0) fail("request ring never granted");
      if (pipelined_takes == 0) fail("no grant was taken while another was served");
      $display("%0d grants taken while another was served", pipelined_takes);
      for (int slot = 0; slot < NumSlots; slot++) begin
        counted[slot] = slot < NumRings && slot != 3 && slot != 5;
        weight[slot]  = real'((slot % 8) + 1);
      end
      check_shares("other rings beside urgent and minimum", counted, weight);
    end

    // a ring without space is skipped
    queue_urgent[3] = 1'b0;
    request_pending = 1'b0;
    @(negedge clk);
    space_ok[7] = 1'b0;
    repeat (4) @(negedge clk);
    space_blocked[7] = 1'b1;
    grants[7] = 0;
    repeat (20000) @(negedge clk);
    if (grants[7] != 0) fail("ring 7 granted without space");
    space_blocked[7] = 1'b0;
    space_ok[7] = 1'b1;
    repeat (20000) @(negedge clk);
    if (grants[7] == 0) fail("ring 7 not granted after its space returned");
    $display("space check: pass");

    $display("TEST PASSED");
    $finish;
  end

endmodule
