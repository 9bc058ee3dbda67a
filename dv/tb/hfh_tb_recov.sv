module hfh_tb_recov;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  // register map of the recovery counters
  localparam int GlobalRequests = 'h040;
  localparam int GlobalTimeouts = 'h044;
  localparam int GlobalResponses = 'h048;
  localparam int GlobalResponseFormat = 'h04c;
  localparam int GlobalResponseContext = 'h050;
  localparam int GlobalResponseGeneration = 'h054;
  localparam int GlobalResponseSession = 'h058;
  localparam int GlobalResponseCredit = 'h05c;
  localparam int ChannelDupR = 'h4c;
  localparam int ChannelStale = 'h50;
  localparam int ChannelRefused = 'h54;

  localparam int UdpBase = 30000;

  hfh_tb_feed feed;
  hfh_tb_recov_server server;
  hfh_tb_recov_checker monitor;
  bit active = 0;

  // channel wiring: the ports of its pair and a group per line
  int lane_of[MaxChannels];
  int unsigned group_of[MaxChannels][2];

  // MAC beats as the block takes them, for start-of-frame times and arrival cycles
  always @(negedge h.clk)
    if (active && h.rst_ni)
      for (int p = 0; p < Ports; p++)
        if (h.mac_axis[p].tvalid && h.mac_tready[p])
          feed.beat_taken(h.mac[p].current.frame, h.mac[p].beat, h.cycle + 1);

  always @(posedge h.clk) if (active) monitor.cycle = h.cycle;

  task automatic start();
    feed = new();
    server = new(feed);
    monitor = new(feed, server);
    h.host.tap = monitor;
    h.recovery_source = server;
    active = 1;
  endtask

  // reset and power on, the ports and the recovery stream each take one frame to discard
  task automatic bring_up(input bit hold_answers = 0);
    hfh_top_reset();
    h.power_on();
    h.flush_ports();
    start();
    server.flush(h.cycle);
    server.hold = hold_answers;
  endtask

  // ring 16 set up like a data ring, outside the reference model, which holds data rings only
  task automatic request_ring(input int size_log2 = 16);
    int base = h.ring_base(RequestRing);
    logic [63:0] address = h.ring_address(RequestRing);
    logic [63:0] writeback = h.writeback_address(RequestRing);
    h.host.configure(RequestRing, address, size_log2, writeback);
    h.reg_write(base + h.RingBaseLo, address[31:0]);
    h.reg_write(base + h.RingBaseHi, address[63:32]);
    h.reg_write(base + h.RingSizeLog2, size_log2);
    h.reg_write(base + h.RingWritebackLo, writeback[31:0]);
    h.reg_write(base + h.RingWritebackHi, writeback[63:32]);
    h.reg_write(base + h.RingPublishTimer, 1);
    h.reg_write(base + h.RingCombineTimer, 1);
    h.reg_write(base + h.RingThreshold, 0);
    h.reg_write(base + h.RingControl, 1);
  endtask

  task automatic set_channel(input int channel, input int lane, input int arbitration,
                             input int recovery, input int gap_window, input int request_timeout,
                             input int retries, input int reserve_kib = 16,
                             input int cap_kib = 128);
    int base = h.channel_base(channel);
    lane_of[channel] = lane;
    for (int line = 0; line < 2; line++) begin
      group_of[channel][line] = 32'hef40_0000 | (lane << 12) | (line << 8) | channel;
      h.map_group(2 * lane + line, group_of[channel][line], UdpBase + channel, channel, line);
    end
    h.reg_write(base + h.ChannelControl,
                1 | (FeedProfile << 4) | (arbitration << 8) | (recovery << 12));
    h.reg_write(base + h.ChannelGapWindow, gap_window);
    h.reg_write(base + h.ChannelLineTimeout, 0);
    h.reg_write(base + h.ChannelRequestTimeout, request_timeout);
    h.reg_write(base + h.ChannelRetries, retries);
    h.reg_write(base + h.ChannelReserve, reserve_kib * 1024 / 64);
    h.reg_write(base + h.ChannelCap, cap_kib * 1024 / 64);
    h.commit_channel(channel);
  endtask

  task automatic subscribe(input int ring, input int channel, input int urgent,
                           input bit measure = 0);
    h.subscribe(ring, channel, 4, urgent);
    monitor.watch(ring, channel, urgent, measure);
  endtask

  // one packet on either line, or both, of the channel's current session
  function automatic void send(input int channel, input longint first, input int count,
                               input bit on_a, input bit on_b, input int idle_a = 0,
                               input int idle_b = 0, input int session_index = -1);
    int session = session_index < 0 ? feed.current[channel] : session_index;
    int lane = lane_of[channel];
    if (on_a)
      h.mac[2*lane].push(
          feed.build(
          channel, session, LineA, first, count, 2 * lane, group_of[channel][0], UdpBase + channel),
          idle_a);
    if (on_b)
      h.mac[2*lane+1].push(feed.build(
                           channel,
                           session,
                           LineB,
                           first,
                           count,
                           2 * lane + 1,
                           group_of[channel][1],
                           UdpBase + channel
                           ), idle_b);
    // lost on both lines, the publisher still keeps it for the server
    if (!on_a && !on_b)
      void'(feed.build(
          channel, session, LineA, first, count, 2 * lane, group_of[channel][0], UdpBase + channel
      ));
  endfunction

  // packets on both lines from first to last, with a range lost on both
  function automatic void send_range(input int channel, input longint first, input longint last,
                                     input longint lost_first = 0, input longint lost_last = -1,
                                     input int size = 5);
    for (longint s = first; s <= last; s += size) begin
      int count = s + size > last + 1 ? int'(last + 1 - s) : size;
      bit lost = s >= lost_first && s <= lost_last;
      send(channel, s, count, !lost, !lost);
    end
  endfunction

  task automatic expect_counts(input int ring, input int channel, input longint messages,
                               input longint recovered, input longint lost, input string what);
    channel_counts_t counts;
    channel_counts(channel, counts);
    if (counts.messages != messages || counts.recovered != recovered || counts.lost != lost)
      fail($sformatf(
           "%s: channel %0d MESSAGES %0d RECOVERED %0d LOST %0d, expected %0d %0d %0d",
           what,
           channel,
           counts.messages,
           counts.recovered,
           counts.lost,
           messages,
           recovered,
           lost
           ));
    if (longint'(counts.recovered) != monitor.recovered[ring][channel] +
        monitor.snapshot_messages[ring][channel])
      fail($sformatf(
           "%s: RECOVERED %0d but ring %0d holds %0d line R records",
           what,
           counts.recovered,
           ring,
           monitor.recovered[ring][channel] + monitor.snapshot_messages[ring][channel]
           ));
  endtask

  task automatic recovery_counts(output recovery_counts_t counts);
    h.reg_read(GlobalRequests, counts.requests);
    h.reg_read(GlobalTimeouts, counts.timeouts);
    h.reg_read(GlobalResponses, counts.responses);
    h.reg_read(GlobalResponseFormat, counts.format);
    h.reg_read(GlobalResponseContext, counts.context_id);
    h.reg_read(GlobalResponseGeneration, counts.generation);
    h.reg_read(GlobalResponseSession, counts.session);
    h.reg_read(GlobalResponseCredit, counts.credit);
  endtask

  task automatic channel_counts(input int channel, output channel_counts_t counts);
    int base = h.channel_base(channel);
    h.reg_read(base + h.ChannelMessages, counts.messages);
    h.reg_read(base + h.ChannelDupA, counts.dup_a);
    h.reg_read(base + h.ChannelDupB, counts.dup_b);
    h.reg_read(base + ChannelDupR, counts.dup_r);
    h.reg_read(base + ChannelStale, counts.stale);
    h.reg_read(base + ChannelRefused, counts.refused);
    h.reg_read(base + h.ChannelGaps, counts.gaps);
    h.reg_read(base + h.ChannelRecovered, counts.recovered);
    h.reg_read(base + h.ChannelLost, counts.lost);
    h.reg_read(base + h.ChannelLineDown, counts.line_down);
  endtask

  // counters, state and requests of a channel that stopped
  task automatic show_channel(input int channel);
    recovery_counts_t totals;
    channel_counts_t counts;
    logic [31:0] state;
    logic [31:0] cells;
    recovery_counts(totals);
    channel_counts(channel, counts);
    h.reg_read(h.channel_base(channel) + h.ChannelState, state);
    h.reg_read(h.channel_base(channel) + h.ChannelCellsUsed, cells);
    $display(
        "REQUESTS %0d TIMEOUTS %0d RESPONSES %0d, dropped for FORMAT %0d CONTEXT %0d GENERATION %0d SESSION %0d CREDIT %0d",
        totals.requests, totals.timeouts, totals.responses, totals.format, totals.context_id,
        totals.generation, totals.session, totals.credit);
    $display(
        "channel %0d STATE %h CELLS_USED %0d MESSAGES %0d DUP_R %0d GAPS %0d RECOVERED %0d LOST %0d REFUSED %0d",
        channel, state, cells, counts.messages, counts.dup_r, counts.gaps, counts.recovered,
        counts.lost, counts.refused);
    server.show_requests(channel);
  endtask

  // waits until the ring has taken the channel up to position, or fails at the cycle limit
  task automatic wait_position(input int ring, input int channel, input longint position,
                               input longint limit, input string what);
    longint stop = h.cycle + limit;
    while (!(monitor.synced[ring][channel] && monitor.next_position[ring][channel] >= position)) begin
      if (h.cycle > stop && monitor.time_mismatches > 0)
        $display(
            "%0d line R records with another timestamp, the first %s",
            monitor.time_mismatches,
            monitor.first_time_mismatch
        );
      if (h.cycle > stop) show_channel(channel);
      if (h.cycle > stop)
        fail($sformatf(
             "%s: ring %0d channel %0d reached %0d of %0d within %0d cycles (%0d requests read, %0d response frames sent)",
             what,
             ring,
             channel,
             monitor.next_position[ring][channel],
             position,
             limit,
             server.requests.size(),
             server.frames_sent
             ));
      @(posedge h.clk);
    end
  endtask

  task automatic wait_sessions(input int ring, input int channel, input int count,
                               input longint limit, input string what);
    longint stop = h.cycle + limit;
    while (monitor.session_records[ring][channel] < count) begin
      if (h.cycle > stop)
        fail($sformatf(
             "%s: ring %0d channel %0d has %0d SESSION records after %0d cycles, expected %0d",
             what,
             ring,
             channel,
             monitor.session_records[ring][channel],
             limit,
             count
             ));
      @(posedge h.clk);
    end
  endtask

  task automatic wait_requests(input int count, input longint limit, input string what);
    longint stop = h.cycle + limit;
    while (server.requests.size() < count) begin
      if (h.cycle > stop)
        fail($sformatf(
             "%s: %0d request records read within %0d cycles, expected %0d",
             what,
             server.requests.size(),
             limit,
             count
             ));
      @(posedge h.clk);
    end
  endtask

  // no request record arrives for the given number of cycles
  task automatic expect_no_request(input longint cycles, input string what);
    int earlier = server.requests.size();
    repeat (cycles) @(posedge h.clk);
    if (server.requests.size() != earlier)
      fail($sformatf(
           "%s: request record for [%0d, %0d] of kind %0d",
           what,
           server.requests[earlier].first,
           server.requests[earlier].last,
           server.requests[earlier].kind
           ));
  endtask

  function automatic void expect_request(input int index, input int channel, input longint first,
                                         input longint last, input int kind, input string what);
    request_t request;
    if (index >= server.requests.size()) fail($sformatf("%s: request %0d not read", what, index));
    request = server.requests[index];
    if (request.channel != channel || request.first != first || request.last != last ||
        request.kind != kind)
      fail($sformatf(
           "%s: request %0d names channel %0d [%0d, %0d] kind %0d, expected channel %0d [%0d, %0d] kind %0d",
           what,
           index,
           request.channel,
           request.first,
           request.last,
           request.kind,
           channel,
           first,
           last,
           kind
           ));
  endfunction

  // the channel at rest holds nothing and has no open gap
  task automatic expect_settled(input int channel, input string what);
    logic [31:0] state;
    logic [31:0] cells;
    h.reg_read(h.channel_base(channel) + h.ChannelState, state);
    h.reg_read(h.channel_base(channel) + h.ChannelCellsUsed, cells);
    if (!state[0] || state[3] || state[6:4] != 0 || cells != 0)
      fail($sformatf("%s: channel %0d STATE %h CELLS_USED %0d at rest", what, channel, state, cells
           ));
  endtask

  // the records went to the monitor, so the reference model's final comparison is not called
  task automatic finish();
    if (monitor.time_mismatches > 0)
      fail($sformatf(
           "%0d line R records with another timestamp, the first %s",
           monitor.time_mismatches,
           monitor.first_time_mismatch
           ));
    $display("cycles %0d, bursts %0d, beats %0d, most bursts outstanding %0d, most beats %0d",
             h.cycle, h.host.bursts_issued, h.host.beats_issued, h.host.max_bursts,
             h.host.max_beats);
    $display("records read %0d, request records %0d, response frames sent %0d", monitor.records,
             server.requests.size(), server.frames_sent);
    $display("%s", outcome());
    $finish;
  endtask

  task automatic wait_idle(input int quiet = 2000);
    h.wait_macs();
    while (!server.idle()) @(posedge h.clk);
    h.wait_quiet(quiet);
  endtask

endmodule
