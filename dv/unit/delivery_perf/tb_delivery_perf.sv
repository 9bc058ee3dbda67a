`timescale 1ns / 1ps

module tb_delivery_perf;
  import hfh_pkg::*;
  import hfh_ref_ring_pkg::*;
  import hfh_tb_host_pkg::*;

  localparam hfh_cfg_t Cfg = HFH_CFG_FULL;
  localparam int Rings = Cfg.num_rings + 1;
  localparam int DataRings = Cfg.num_rings;
  localparam int Lanes = Cfg.num_lanes;
  localparam int Channels = Cfg.num_channels;
  localparam int TickPeriod = 320;
  localparam int LatencyCycles = 320;
  localparam int Window = 200000;
  localparam int FairWindows = 2;
  localparam int WatchdogCycles = 900000;
  localparam int RingSizeLog2 = 16;
  localparam real LinkBytesPerCycle = 51.2;
  localparam real FairLimit = 0.03;
  localparam int DeliveryBudget = 19;
  localparam logic [63:0] RingSpace = 64'h0000_0020_0000_0000;
  localparam logic [63:0] WritebackSpace = 64'h0000_0030_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tick;
  logic [TimeW-1:0] time_value;

  // lanes and configuration
  logic lane_valid[Lanes];
  hfh_flit_t lane_flit[Lanes];
  hfh_subscription_t subscription[Channels];
  logic ring_enable[DataRings];
  logic [4:0] ring_size_log2[DataRings];
  hfh_ring_cfg_t ring_cfg[Rings];
  logic [15:0] quantum;
  logic [15:0] urgent_rate;
  logic [31:0] read_pointer[Rings];
  logic quiesce;
  logic irq_clear[Rings];
  logic request_valid;
  hfh_flit_t request_flit;

  // between the units, connected by name as in the top
  logic pop_valid;
  logic [RingW-1:0] pop_ring;
  logic pop_lane;
  logic pop_flit_valid;
  hfh_flit_t pop_flit;
  logic [7:0] queue_items[DataRings][Lanes];
  logic [16:0] queue_head_bytes[DataRings][Lanes];
  logic queue_urgent[DataRings];
  logic queue_backlog[DataRings];
  logic drop_valid[DataRings][Lanes];
  logic grant_valid;
  logic [RingW-1:0] grant_ring;
  logic grant_urgent;
  logic [16:0] grant_budget;
  logic grant_ready;
  logic served_valid;
  logic [RingW-1:0] served_ring;
  logic [16:0] served_bytes;
  logic served_urgent;
  logic request_ready;
  logic request_pending;
  logic space_ok[Rings];
  hfh_axi_req_t m_axi_req;
  hfh_axi_rsp_t m_axi_rsp;
  logic irq[Rings];
  logic idle;
  logic active[Rings];
  logic [31:0] write_pointer[Rings];
  logic [31:0] published_pointer[Rings];
  logic publish[Rings];
  logic record_written[Rings];
  logic [16:0] record_bytes;
  logic error[Rings];
  logic [1:0] error_status[Rings];

  hfh_fanout #(
      .CFG(Cfg)
  ) u_fanout (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .time_i            (time_value),
      .lane_valid_i      (lane_valid),
      .lane_flit_i       (lane_flit),
      .subscription_i    (subscription),
      .ring_enable_i     (ring_enable),
      .ring_size_log2_i  (ring_size_log2),
      .pop_valid_i       (pop_valid),
      .pop_ring_i        (pop_ring),
      .pop_lane_i        (pop_lane),
      .pop_flit_valid_o  (pop_flit_valid),
      .pop_flit_o        (pop_flit),
      .queue_items_o     (queue_items),
      .queue_head_bytes_o(queue_head_bytes),
      .queue_urgent_o    (queue_urgent),
      .queue_backlog_o   (queue_backlog),
      .drop_valid_o      (drop_valid)
  );

  hfh_sched #(
      .CFG(Cfg)
  ) u_sched (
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

  hfh_ring #(
      .CFG(Cfg)
  ) u_ring (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ring_cfg_i         (ring_cfg),
      .read_pointer_i     (read_pointer),
      .quiesce_i          (quiesce),
      .tick_i             (tick),
      .time_i             (time_value),
      .irq_clear_i        (irq_clear),
      .grant_valid_i      (grant_valid),
      .grant_ring_i       (grant_ring),
      .grant_urgent_i     (grant_urgent),
      .grant_budget_i     (grant_budget),
      .grant_ready_o      (grant_ready),
      .served_valid_o     (served_valid),
      .served_ring_o      (served_ring),
      .served_bytes_o     (served_bytes),
      .served_urgent_o    (served_urgent),
      .pop_valid_o        (pop_valid),
      .pop_ring_o         (pop_ring),
      .pop_lane_o         (pop_lane),
      .pop_flit_valid_i   (pop_flit_valid),
      .pop_flit_i         (pop_flit),
      .queue_items_i      (queue_items),
      .queue_head_bytes_i (queue_head_bytes),
      .request_valid_i    (request_valid),
      .request_flit_i     (request_flit),
      .request_ready_o    (request_ready),
      .m_axi_o            (m_axi_req),
      .m_axi_i            (m_axi_rsp),
      .irq_o              (irq),
      .space_ok_o         (space_ok),
      .request_pending_o  (request_pending),
      .idle_o             (idle),
      .active_o           (active),
      .write_pointer_o    (write_pointer),
      .published_pointer_o(published_pointer),
      .publish_o          (publish),
      .record_o           (record_written),
      .record_bytes_o     (record_bytes),
      .error_o            (error),
      .error_status_o     (error_status)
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

  host_memory host = new();

  // traffic controls, changed on the falling edge
  int seed;
  bit running = 0;
  int load_per_mille = 0;
  int message_length = 24;
  bit throttle = 0;
  int active_channels = 0;
  bit measure_latency = 0;

  // lanes
  logic [63:0] channel_position[Channels];
  int lane_next[Lanes];
  int lane_flits_left[Lanes];
  hfh_flit_t lane_current[Lanes];
  logic [BeatW-1:0] lane_beat[Lanes][$];

  // measurements
  int active_rings = 1;
  int latency[$];
  longint items_sent = 0;
  longint drops = 0;

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic int ring_of_channel(input int channel);
    return channel % active_rings;
  endfunction

  // data bytes of a ring that have reached the host, from the write strobes
  function automatic longint written(input int ring);
    return host.ring_data_bytes[ring];
  endfunction

  // one message item of a channel, kept by the model for the host side
  function automatic void start_item(input int lane, input int channel);
    hfh_item_t item = '0;
    int flits = (message_length + 63) / 64;
    item.kind = KIND_MESSAGE;
    item.channel = ChannelW'(channel);
    item.line = hfh_line_e'($urandom_range(1));
    item.position = channel_position[channel]++;
    item.timestamp = random64();
    item.length = LengthW'(message_length);
    item.epoch = 8'(channel + 1);
    item.first_in_packet = 1;
    item.last_in_packet = 1;
    hfh_ref_item_begin(int'(KIND_MESSAGE), int'(item.line), channel, int'(item.epoch), 0,
                       item.timestamp, item.position, 0, message_length, 0, 1, 1, 0);
    hfh_ref_item_tag(longint'(cycle + 1));
    lane_beat[lane].delete();
    for (int f = 0; f < flits; f++) begin
      logic [BeatW-1:0] data;
      for (int w = 0; w < BeatW / 32; w++) data[32*w+:32] = $urandom();
      lane_beat[lane].push_back(data);
      for (int w = 0; w < 8; w++) hfh_ref_item_data(8 * f + w, data[64*w+:64]);
    end
    hfh_ref_store_item();
    lane_current[lane] = '0;
    lane_current[lane].item = item;
    lane_flits_left[lane] = flits;
    items_sent++;
  endfunction

  // lanes never stall; a lane starts an item at the load given, one flit per cycle
  function automatic void drive_lanes();
    for (int lane = 0; lane < Lanes; lane++) begin
      hfh_flit_t flit;
      if (lane_flits_left[lane] == 0 && running && $urandom_range(999) < load_per_mille) begin
        int channel = -1;
        for (int step = 0; step < active_channels / Lanes; step++) begin
          int candidate = Lanes * ((lane_next[lane] + step) % (active_channels / Lanes)) + lane;
          if (throttle && queue_backlog[ring_of_channel(candidate)]) continue;
          channel = candidate;
          lane_next[lane] = (lane_next[lane] + step + 1) % (active_channels / Lanes);
          break;
        end
        if (channel >= 0) start_item(lane, channel);
      end
      if (lane_flits_left[lane] == 0) begin
        lane_valid[lane] <= 0;
        continue;
      end
      flit = lane_current[lane];
      flit.sop = lane_beat[lane].size() == (lane_current[lane].item.length + 63) / 64;
      flit.eop = lane_flits_left[lane] == 1;
      flit.data = lane_beat[lane].pop_front();
      lane_flits_left[lane]--;
      lane_valid[lane] <= 1;
      lane_flit[lane]  <= flit;
    end
  endfunction

  // the host reads each ring as soon as it is published
  function automatic void run_host();
    for (int ring = 0; ring < Rings; ring++) begin
      if (!host.configured[ring] || !host.has_news(ring)) continue;
      host.consume(ring);
      host.drive_pointer(ring);
      read_pointer[ring] <= host.host_pointer[ring];
      irq_clear[ring] <= irq[ring];
      if (measure_latency) begin
        while (host.found[ring].size() > 0) begin
          found_t entry = host.found[ring].pop_front();
          if (entry.marker || entry.kind != KIND_MESSAGE) continue;
          latency.push_back(int'(host.aw_word_cycle[ring][entry.start/8]) - entry.tag);
        end
      end else host.found[ring].delete();
    end
  endfunction

  always @(posedge clk) begin
    hfh_axi_rsp_t next;
    if (rst_n) begin
      host.step(m_axi_req, cycle, $urandom(), next);
      m_axi_rsp <= next;
      for (int ring = 0; ring < Rings; ring++) irq_clear[ring] <= 0;
      run_host();
      drive_lanes();
      for (int ring = 0; ring < DataRings; ring++)
      for (int lane = 0; lane < Lanes; lane++) if (drop_valid[ring][lane]) drops++;
      for (int ring = 0; ring < Rings; ring++)
      if (error[ring]) fail($sformatf("ring %0d reported a write error", ring));
    end
    tick <= ((cycle + 1) % TickPeriod) == 0;
    time_value <= time_value + 64'd3;
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic configure(input int rings, input int channels, input int weight_mode);
    logic [15:0][7:0] none = '0;
    running = 0;
    for (int ring = 0; ring < Rings; ring++) begin
      ring_cfg[ring].enable = 0;
      if (ring < DataRings) ring_enable[ring] = 0;
    end
    wait_cycles(10);
    while (host.outstanding_bursts > 0) @(negedge clk);
    wait_cycles(10);
    hfh_ref_store_reset();
    active_rings = rings;
    for (int c = 0; c < Channels; c++) begin
      subscription[c] = '0;
      if (c < channels) subscription[c].ring_mask[ring_of_channel(c)] = 1'b1;
      subscription[c].urgent_kinds = none;
      for (int ring = 0; ring < DataRings; ring++) hfh_ref_store_urgent(c, ring, 0);
    end
    for (int ring = 0; ring < Rings; ring++) begin
      ring_cfg[ring] = '0;
      ring_cfg[ring].mode = RING_LOW_LATENCY;
      ring_cfg[ring].base = RingSpace + 64'(ring) * 64'h0000_0000_0100_0000;
      ring_cfg[ring].size_log2 = 5'(RingSizeLog2);
      ring_cfg[ring].weight = 4'(weight_mode ? ring % 8 + 1 : 1);
      // a one-tick timer at 1 us latency merges every start into a writeback still waiting
      // for responses, which then never issues under steady writes, so four ticks are used.
      ring_cfg[ring].publish_timer = 16'd4;
      ring_cfg[ring].combine_timer = 16'd1;
      ring_cfg[ring].writeback = WritebackSpace + 64'(ring) * 64'd64;
      host.configure(ring, ring_cfg[ring].base, RingSizeLog2, ring_cfg[ring].writeback);
      read_pointer[ring] = 0;
      if (ring < rings) begin
        ring_cfg[ring].enable = 1;
        ring_enable[ring] = 1;
        ring_size_log2[ring] = 5'(RingSizeLog2);
      end
    end
    active_channels = channels;
    wait_cycles(4);
    running = 1;
  endtask

  function automatic void report_latency(input string name);
    int sorted[$];
    int count;
    int p50;
    int p999;
    int worst;
    sorted = latency;
    count  = sorted.size();
    if (count == 0) fail($sformatf("%s: no record was measured", name));
    sorted.sort();
    p50   = sorted[count/2];
    p999  = sorted[(count*999)/1000];
    worst = sorted[count-1];
    $display("latency %s: %0d records, p50 %0d, p99.9 %0d, max %0d cycles, budget %0d: %s", name,
             count, p50, p999, worst, DeliveryBudget, p999 <= DeliveryBudget ? "PASS" : "MISS");
  endfunction

  initial begin
    automatic int miss = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    host.mode = CheckStore;
    host.keep_found = 1;
    host.latency = LatencyCycles;
    time_value = 64'd7_000_000_000;
    tick = 0;
    quantum = 16'd512;
    urgent_rate = 16'd0;
    quiesce = 0;
    request_valid = 0;
    request_flit = '0;
    m_axi_rsp = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_valid[lane] = 0;
      lane_flit[lane] = '0;
      lane_flits_left[lane] = 0;
      lane_next[lane] = 0;
    end
    for (int c = 0; c < Channels; c++) begin
      channel_position[c] = 64'(100000 * c);
      subscription[c] = '0;
    end
    for (int ring = 0; ring < Rings; ring++) begin
      ring_cfg[ring] = '0;
      read_pointer[ring] = 0;
      irq_clear[ring] = 0;
      if (ring < DataRings) begin
        ring_enable[ring] = 0;
        ring_size_log2[ring] = 5'(RingSizeLog2);
      end
    end
    wait_cycles(5);
    rst_n = 1;
    wait_cycles(5);

    // sustained write rate of 1000-byte messages, 1024-byte records, on four rings
    configure(4, 8, 0);
    message_length = 1000;
    throttle = 1;
    load_per_mille = 1000;
    wait_cycles(8000);
    begin
      automatic longint start_bytes = 0;
      automatic int start_cycle = cycle;
      automatic longint bytes = 0;
      real rate;
      for (int ring = 0; ring < DataRings; ring++) start_bytes += written(ring);
      wait_cycles(40000);
      for (int ring = 0; ring < DataRings; ring++) bytes += written(ring);
      rate = real'(bytes - start_bytes) / real'(cycle - start_cycle);
      $display("write rate: %0.2f bytes per cycle (%0.1f Gb/s), target %0.1f (131 Gb/s): %s", rate,
               rate * 8.0 * 0.32, LinkBytesPerCycle, rate >= LinkBytesPerCycle ? "PASS" : "MISS");
      $display("write slots: at most %0d bursts and %0d beats outstanding", host.max_bursts,
               host.max_beats);
      if (rate < LinkBytesPerCycle) miss++;
    end

    // fairness of sixteen saturated rings weighted 1 to 8
    configure(16, 16, 1);
    message_length = 300;
    throttle = 0;
    load_per_mille = 1000;
    wait_cycles(20000);
    begin
      automatic real worst = 0.0;
      longint start[DataRings];
      longint window_bytes[DataRings];
      for (int window = 0; window < FairWindows; window++) begin
        automatic longint total = 0;
        @(negedge clk);
        for (int ring = 0; ring < DataRings; ring++) start[ring] = written(ring);
        wait_cycles(Window);
        for (int ring = 0; ring < DataRings; ring++) begin
          window_bytes[ring] = written(ring) - start[ring];
          total += window_bytes[ring];
        end
        for (int ring = 0; ring < DataRings; ring++) begin
          automatic real share = real'(total) * real'(ring_cfg[ring].weight) / 72.0;
          automatic real deviation = (real'(window_bytes[ring]) - share) / share;
          if (deviation < 0) deviation = -deviation;
          if (deviation > worst) worst = deviation;
          $display("window %0d ring %2d weight %0d: %0d bytes, share %0.0f, deviation %0.2f%%",
                   window, ring, ring_cfg[ring].weight, window_bytes[ring], share,
                   100.0 * deviation);
        end
        $display("window %0d: %0.2f bytes per cycle delivered", window, real'(total) / Window);
      end
      $display("fairness: worst deviation %0.2f%% in %0d windows of %0d cycles, target 3%%: %s",
               100.0 * worst, FairWindows, Window, worst <= FairLimit ? "PASS" : "MISS");
      if (worst > FairLimit) miss++;
    end

    // delivery latency at 80% load of 48-byte records on four and on sixteen rings
    for (int spread = 0; spread < 2; spread++) begin
      automatic int rings = spread == 0 ? 4 : 16;
      configure(rings, rings == 4 ? 8 : 16, 0);
      message_length = 24;
      throttle = 0;
      load_per_mille = 427;
      wait_cycles(5000);
      latency.delete();
      begin
        automatic longint start_drops = drops;
        automatic longint start_bytes = 0;
        automatic longint start_beats = host.beats_issued;
        automatic longint start_bursts = host.bursts_issued;
        automatic longint bytes = 0;
        for (int ring = 0; ring < DataRings; ring++) start_bytes += written(ring);
        measure_latency = 1;
        wait_cycles(30000);
        measure_latency = 0;
        for (int ring = 0; ring < DataRings; ring++) bytes += written(ring);
        bytes -= start_bytes;
        report_latency($sformatf("%0d rings", rings));
        $display("latency %0d rings: %0.2f bytes per cycle in %0d bursts of %0.2f beats, %0d drops",
                 rings, real'(bytes) / 30000.0, host.bursts_issued - start_bursts,
                 real'(host.beats_issued - start_beats) / real'(host.bursts_issued - start_bursts),
                 drops - start_drops);
      end
    end

    $display("%0d items sent, %0d items dropped by delivery", items_sent, drops);
    if (miss > 0) fail($sformatf("%0d customer targets missed", miss));
    if (host.late_failure != "") fail(host.late_failure);
    $display("TEST PASSED");
    $finish;
  end

endmodule
