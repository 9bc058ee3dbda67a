module hfh_tb_harness;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam hfh_cfg_t CFG = HFH_CFG;

  // register map
  localparam int GlobalControl = 'h010;
  localparam int GlobalStatus = 'h014;
  localparam int GlobalTickPeriod = 'h018;
  localparam int GlobalQuantum = 'h01c;
  localparam int GlobalCommittedCells = 'h028;
  localparam int GlobalErrorStatus = 'h030;
  localparam int GroupAddress = 'h10;
  localparam int GroupUdpPort = 'h14;
  localparam int GroupTarget = 'h18;
  localparam int GroupCommand = 'h1c;
  localparam int GroupStatus = 'h20;
  localparam int PortDropMacError = 'h5c;
  localparam int PortFrames = 'h80;
  localparam int ChannelControl = 'h00;
  localparam int ChannelGapWindow = 'h04;
  localparam int ChannelLineTimeout = 'h08;
  localparam int ChannelRequestTimeout = 'h0c;
  localparam int ChannelRetries = 'h10;
  localparam int ChannelReserve = 'h14;
  localparam int ChannelCap = 'h18;
  localparam int ChannelRingMask = 'h1c;
  localparam int ChannelUrgentKinds = 'h20;
  localparam int ChannelCommit = 'h30;
  localparam int ChannelState = 'h34;
  localparam int ChannelCellsUsed = 'h38;
  localparam int ChannelMessages = 'h40;
  localparam int ChannelDupA = 'h44;
  localparam int ChannelDupB = 'h48;
  localparam int ChannelStale = 'h50;
  localparam int ChannelRefused = 'h54;
  localparam int ChannelGaps = 'h58;
  localparam int ChannelRecovered = 'h5c;
  localparam int ChannelLost = 'h60;
  localparam int ChannelLineDown = 'h64;
  localparam int RingControl = 'h00;
  localparam int RingStatus = 'h04;
  localparam int RingBaseLo = 'h08;
  localparam int RingBaseHi = 'h0c;
  localparam int RingSizeLog2 = 'h10;
  localparam int RingWeight = 'h14;
  localparam int RingMinRate = 'h18;
  localparam int RingPublishTimer = 'h1c;
  localparam int RingCombineTimer = 'h20;
  localparam int RingThreshold = 'h24;
  localparam int RingWritebackLo = 'h28;
  localparam int RingWritebackHi = 'h2c;
  localparam int RingReadPointer = 'h30;
  localparam int RingWritePointer = 'h34;
  localparam int RingIrqStatus = 'h40;
  localparam int RingRecords = 'h50;
  localparam int RingBytes = 'h54;
  localparam int RingDrops = 'h58;
  localparam int RingPublishes = 'h5c;

  localparam int LineA = 0;
  localparam int LineB = 1;
  localparam int ArbAb = 0;
  localparam int ArbAOnly = 1;
  localparam int ArbBOnly = 2;
  localparam int RecoverRequest = 0;
  localparam int RecoverSnapshot = 1;
  localparam int RecoverNone = 2;
  localparam int KindMessage = 1;
  localparam int KindHeartbeat = 2;
  localparam int KindGap = 3;
  localparam int KindSession = 4;
  localparam int UrgentHeartbeat = 1 << KindHeartbeat;
  localparam int UrgentGap = 1 << KindGap;

  function automatic int port_base(input int port);
    return 'h01000 + 'h100 * port;
  endfunction

  function automatic int profile_base(input int slot);
    return 'h02000 + 'h40 * slot;
  endfunction

  function automatic int channel_base(input int channel);
    return 'h04000 + 'h100 * channel;
  endfunction

  function automatic int ring_base(input int ring);
    return ring == RequestRing ? 'h11000 : 'h10000 + 'h100 * ring;
  endfunction

  function automatic int unsigned ip(input string dotted);
    int a, b, c, d;
    if ($sscanf(dotted, "%d.%d.%d.%d", a, b, c, d) != 4) fail($sformatf("address %s", dotted));
    return {a[7:0], b[7:0], c[7:0], d[7:0]};
  endfunction

  // ports of the block
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  logic [63:0] time_value;
  hfh_axis_t mac_axis[Ports];
  logic mac_tready[Ports];
  hfh_axis_t recovery_axis;
  logic recovery_tready;
  hfh_axi_req_t m_axi_req;
  hfh_axi_rsp_t m_axi_rsp;
  hfh_lite_req_t lite_req;
  hfh_lite_rsp_t lite_rsp;
  logic [16:0] irq;

  hfh #(
      .CFG       (CFG),
      .axi_req_t (hfh_axi_req_t),
      .axi_rsp_t (hfh_axi_rsp_t),
      .lite_req_t(hfh_lite_req_t),
      .lite_rsp_t(hfh_lite_rsp_t)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .time_i           (time_value),
      .mac_axis_i       (mac_axis),
      .mac_tready_o     (mac_tready),
      .recovery_axis_i  (recovery_axis),
      .recovery_tready_o(recovery_tready),
      .m_axi_o          (m_axi_req),
      .m_axi_i          (m_axi_rsp),
      .s_lite_i         (lite_req),
      .s_lite_o         (lite_rsp),
      .irq_o            (irq)
  );

  always #2 clk = ~clk;

  // reset falls before the first edge, so the flops take it asynchronously
  initial #1 rst_ni = 1'b0;

  // models
  hfh_tb_mac mac[Ports];
  hfh_tb_host host = new();
  hfh_tb_lite lite = new();
  hfh_tb_stream_source recovery_source = null;

  longint cycle = 0;
  longint watchdog_limit = 200_000;
  int reset_edges = 0;
  bit recovery_beat_due = 0;
  bit irq_enabled[HostRings];
  longint irq_armed[HostRings];
  longint irq_responses[HostRings];
  bit pointer_write[int];
  int pointer_ring[int];
  logic [31:0] pointer_value[int];
  longint last_aw_cycle = 0;
  bit relaxed[HostRings];

  initial begin
    for (int p = 0; p < Ports; p++) begin
      mac[p] = new(p);
      mac_axis[p] = '0;
    end
    for (int r = 0; r < HostRings; r++) begin
      relaxed[r] = 0;
      irq_enabled[r] = 0;
      irq_armed[r] = -1;
      irq_responses[r] = 0;
    end
    recovery_axis = '0;
    m_axi_rsp = '0;
    lite_req = '0;
    time_value = time_of(0);
  end

  function automatic void check_quiet_outputs();
    for (int p = 0; p < Ports; p++)
    if (mac_tready[p] !== 1'b0) fail($sformatf("mac_tready_o[%0d] is high in reset", p));
    if (recovery_tready !== 1'b0) fail("recovery_tready_o is high in reset");
    if (m_axi_req.aw_valid !== 1'b0 || m_axi_req.w_valid !== 1'b0 || m_axi_req.b_ready !== 1'b0)
      fail($sformatf(
           "AXI4 master aw_valid %b w_valid %b b_ready %b in reset at cycle %0d",
           m_axi_req.aw_valid,
           m_axi_req.w_valid,
           m_axi_req.b_ready,
           cycle
           ));
    if (lite_rsp.aw_ready !== 1'b0 || lite_rsp.w_ready !== 1'b0 || lite_rsp.ar_ready !== 1'b0 ||
        lite_rsp.b_valid !== 1'b0 || lite_rsp.r_valid !== 1'b0)
      fail($sformatf(
           "AXI4-Lite aw_ready %b w_ready %b ar_ready %b b_valid %b r_valid %b in reset at cycle %0d",
           lite_rsp.aw_ready,
           lite_rsp.w_ready,
           lite_rsp.ar_ready,
           lite_rsp.b_valid,
           lite_rsp.r_valid,
           cycle
           ));
    if (irq !== '0) fail("irq_o is high in reset");
  endfunction

  function automatic void check_irq();
    for (int r = 0; r < HostRings; r++) begin
      if (!irq_enabled[r]) begin
        if (irq[r] !== 1'b0) fail($sformatf("irq_o[%0d] is high with IRQ_ENABLE clear", r));
        continue;
      end
      if (host.writeback_responses[r] != irq_responses[r]) begin
        irq_responses[r] = host.writeback_responses[r];
        if (irq_armed[r] < 0) irq_armed[r] = cycle + 16;
      end
      if (irq[r] === 1'b1) irq_armed[r] = -1;
      else if (irq_armed[r] >= 0 && cycle > irq_armed[r])
        fail($sformatf("irq_o[%0d] stayed low after a writeback response", r));
    end
  endfunction

  // one clock edge: handshakes of the cycle now ending, then the values of the next cycle
  always @(posedge clk) begin
    hfh_axis_t mac_next;
    hfh_axi_rsp_t host_next;
    hfh_lite_req_t lite_next;
    cycle++;
    if (cycle > watchdog_limit)
      fail($sformatf("watchdog: cycle limit %0d reached", watchdog_limit));
    time_value <= time_of(cycle + 1);

    if (!rst_ni) begin
      check_quiet_outputs();
      reset_edges = 0;
      host.reset();
      lite.block_reset();
      m_axi_rsp <= '0;
      lite_req  <= '0;
      for (int p = 0; p < Ports; p++) mac[p].block_reset();
    end else begin
      automatic bit out_of_reset = reset_edges >= 2;
      if (!out_of_reset) begin
        check_quiet_outputs();
        reset_edges++;
      end else begin
        for (int p = 0; p < Ports; p++)
        if (mac_tready[p] !== 1'b1) fail($sformatf("mac_tready_o[%0d] is low out of reset", p));
        if (recovery_tready !== 1'b1) fail("recovery_tready_o is low out of reset");
        check_irq();
      end

      for (int p = 0; p < Ports; p++) begin
        mac[p].step(mac_tready[p], cycle, mac_next);
        mac_axis[p] <= mac_next;
      end

      if (m_axi_req.aw_valid && m_axi_rsp.aw_ready) last_aw_cycle = cycle;
      host.step(m_axi_req, cycle, out_of_reset, host_next);
      m_axi_rsp <= host_next;

      lite.step(lite_rsp, cycle, lite_next);
      lite_req <= lite_next;
      while (lite.performed.size() > 0) begin
        automatic int id = lite.performed.pop_front();
        if (pointer_write.exists(id)) host.block_pointer[pointer_ring[id]] = pointer_value[id];
      end

      // consumers return the read pointer and clear the interrupt
      for (int r = 0; r < HostRings; r++) begin
        host.consume(r, cycle);
        if (host.pointer_due[r]) begin
          int id;
          host.pointer_due[r] = 0;
          id = lite.push(1, LiteAddrW'(ring_base(r) + RingReadPointer), host.read_pointer[r], 1);
          pointer_write[id] = 1;
          pointer_ring[id] = r;
          pointer_value[id] = host.read_pointer[r];
          if (irq_enabled[r])
            void'(lite.push(1, LiteAddrW'(ring_base(r) + RingIrqStatus), 32'd1, 1));
        end
      end

      if (recovery_source != null) begin
        hfh_axis_t recovery_next;
        recovery_source.step(recovery_tready, cycle, recovery_next);
        recovery_axis <= recovery_next;
      end else if (recovery_axis.tvalid && recovery_tready) recovery_axis <= '0;
      else if (recovery_beat_due) begin
        hfh_axis_t beat;
        beat = '0;
        beat.tvalid = 1;
        beat.tkeep = '1;
        beat.tlast = 1;
        recovery_axis <= beat;
        recovery_beat_due = 0;
      end
    end
  end

  // register access

  task automatic reg_access(input bit write, input int addr, input logic [31:0] data,
                            output logic [31:0] read_data, output logic [1:0] resp);
    int id = lite.push(write, LiteAddrW'(addr), data);
    while (!lite.done(id)) @(posedge clk);
    read_data = lite.result_data[id];
    resp = lite.result_resp[id];
  endtask

  task automatic reg_write(input int addr, input logic [31:0] data);
    logic [31:0] unused;
    logic [ 1:0] resp;
    reg_access(1, addr, data, unused, resp);
    if (resp != RespOkay) fail($sformatf("write of %h to %h answered %0d", data, addr, resp));
  endtask

  task automatic reg_read(input int addr, output logic [31:0] data);
    logic [1:0] resp;
    reg_access(0, addr, '0, data, resp);
    if (resp != RespOkay) fail($sformatf("read of %h answered %0d", addr, resp));
  endtask

  task automatic reg_expect(input int addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== value) fail($sformatf("%s at %h reads %h, expected %h", what, addr, data, value));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // customer calls

  task automatic map_group(input int port, input int unsigned address, input int udp_port,
                           input int channel, input int line);
    int expected = hfh_top_group_insert(port, address, udp_port, channel, line);
    logic [31:0] status;
    int polls = 0;
    reg_write(port_base(port) + GroupAddress, address);
    reg_write(port_base(port) + GroupUdpPort, udp_port);
    reg_write(port_base(port) + GroupTarget, channel | (line << 8));
    reg_write(port_base(port) + GroupCommand, 1);
    do begin
      reg_read(port_base(port) + GroupStatus, status);
      if (++polls > 64) fail($sformatf("group command of port %0d stays busy", port));
    end while (status[31]);
    if (int'(status[2:0]) != expected)
      fail($sformatf(
           "map_group(port=%0d, %h:%0d, ch=%0d) status %0d, expected %0d",
           port,
           address,
           udp_port,
           channel,
           status[2:0],
           expected
           ));
  endtask

  task automatic commit_channel(input int channel);
    logic [31:0] value;
    int polls = 0;
    reg_write(channel_base(channel) + ChannelCommit, 1);
    do begin
      reg_read(channel_base(channel) + ChannelCommit, value);
      if (++polls > 1000) fail($sformatf("commit of channel %0d stays pending", channel));
    end while (value[1]);
  endtask

  task automatic set_channel(input int channel, input int profile, input int arbitration,
                             input int gap_window, input int recovery, input int retries,
                             input int reserve_kib, input int cap_kib);
    int base = channel_base(channel);
    reg_write(base + ChannelControl, 1 | (profile << 4) | (arbitration << 8) | (recovery << 12));
    reg_write(base + ChannelGapWindow, gap_window);
    reg_write(base + ChannelLineTimeout, 0);
    reg_write(base + ChannelRequestTimeout, 100);
    reg_write(base + ChannelRetries, retries);
    reg_write(base + ChannelReserve, reserve_kib * 1024 / 64);
    reg_write(base + ChannelCap, cap_kib * 1024 / 64);
    commit_channel(channel);
    hfh_top_channel(channel, 1, profile, arbitration, recovery, gap_window, 0,
                    reserve_kib * 1024 / 64, cap_kib * 1024 / 64);
  endtask

  task automatic subscribe(input int ring, input int channel, input int weight, input int urgent);
    int base = channel_base(channel);
    logic [31:0] mask;
    logic [31:0] kinds;
    reg_read(base + ChannelRingMask, mask);
    reg_write(base + ChannelRingMask, mask | (32'd1 << ring));
    reg_read(base + ChannelUrgentKinds + 4 * (ring / 4), kinds);
    kinds[8*(ring%4)+:8] = 8'(urgent);
    reg_write(base + ChannelUrgentKinds + 4 * (ring / 4), kinds);
    commit_channel(channel);
    reg_write(ring_base(ring) + RingWeight, weight);
    hfh_top_subscribe(ring, channel, urgent);
  endtask

  task automatic stats(input int channel, output stats_t result);
    int base = channel_base(channel);
    reg_read(base + ChannelDupA, result.dup_a);
    reg_read(base + ChannelDupB, result.dup_b);
    reg_read(base + ChannelGaps, result.gaps);
    reg_read(base + ChannelRecovered, result.recovered);
    reg_read(base + ChannelLost, result.lost);
    reg_read(base + ChannelLineDown, result.line_down);
  endtask

  // moves a channel to one ring, with its urgent kinds
  task automatic resubscribe(input int ring, input int channel, input int urgent);
    int base = channel_base(channel);
    logic [31:0] kinds;
    reg_write(base + ChannelRingMask, 32'd1 << ring);
    reg_read(base + ChannelUrgentKinds + 4 * (ring / 4), kinds);
    kinds[8*(ring%4)+:8] = 8'(urgent);
    reg_write(base + ChannelUrgentKinds + 4 * (ring / 4), kinds);
    commit_channel(channel);
    hfh_top_ring_mask(channel, 1 << ring);
    hfh_top_subscribe(ring, channel, urgent);
  endtask

  // helpers for profiles, rings and ports

  task automatic set_profile(
      input int slot, input int header_bytes, input int session_offset, input int session_bytes,
      input int sequence_offset, input int sequence_bytes, input int sequence_big_endian,
      input int count_offset, input int count_bytes, input int count_big_endian,
      input int length_offset, input int length_bytes, input int length_big_endian,
      input int length_adjust, input int packet_sequencing, input longint first_sequence);
    int base = profile_base(slot);
    reg_write(base + 'h00, header_bytes | (packet_sequencing << 8));
    reg_write(base + 'h04, session_offset | (session_bytes << 8));
    reg_write(base + 'h08, sequence_offset | (sequence_bytes << 8) | (sequence_big_endian << 16));
    reg_write(base + 'h0c, count_offset | (count_bytes << 8) | (count_big_endian << 16));
    reg_write(base + 'h10, length_offset | (length_bytes << 8) | (length_big_endian << 16));
    reg_write(base + 'h14, length_adjust & 'hffff);
    reg_write(base + 'h18, first_sequence[31:0]);
    reg_write(base + 'h1c, first_sequence[63:32]);
    hfh_top_profile(slot, header_bytes, session_offset, session_bytes, 0, sequence_offset,
                    sequence_bytes, sequence_big_endian, count_offset, count_bytes,
                    count_big_endian, length_offset, length_bytes, length_big_endian, length_adjust,
                    packet_sequencing, first_sequence);
  endtask

  // the example profile laid out like MoldUDP64
  task automatic set_profile_mold(input int slot);
    set_profile(slot, 20, 0, 10, 10, 8, 1, 18, 2, 1, 0, 2, 1, 2, 0, 1);
  endtask

  function automatic logic [63:0] ring_address(input int ring);
    return 64'h0000_0001_0000_0000 + 64'(ring) * 64'h0000_0000_4000_0000;
  endfunction

  function automatic logic [63:0] writeback_address(input int ring);
    return 64'h0000_0000_8000_0000 + 64'(ring) * 64'd64 + 64'd8;
  endfunction

  task automatic set_ring(input int ring, input int size_log2, input int mode = 0,
                          input int publish_timer = 1, input int threshold = 0,
                          input bit irq_enable = 0, input int combine_timer = 1);
    int base = ring_base(ring);
    logic [63:0] address = ring_address(ring);
    logic [63:0] writeback = writeback_address(ring);
    host.configure(ring, address, size_log2, writeback);
    reg_write(base + RingBaseLo, address[31:0]);
    reg_write(base + RingBaseHi, address[63:32]);
    reg_write(base + RingSizeLog2, size_log2);
    reg_write(base + RingWritebackLo, writeback[31:0]);
    reg_write(base + RingWritebackHi, writeback[63:32]);
    reg_write(base + RingPublishTimer, publish_timer);
    reg_write(base + RingCombineTimer, combine_timer);
    reg_write(base + RingThreshold, threshold);
    irq_enabled[ring] = irq_enable;
    irq_responses[ring] = 0;
    irq_armed[ring] = -1;
    reg_write(base + RingControl, 1 | (mode << 1) | (int'(irq_enable) << 2));
    hfh_top_ring(ring, 1);
  endtask

  task automatic enable_ports(input int mask);
    reg_write(GlobalControl, 1);
    hfh_top_enable(1);
    for (int p = 0; p < Ports; p++) begin
      reg_write(port_base(p), mask >> p & 1);
      hfh_top_port_enable(p, mask >> p & 1);
    end
  endtask

  // feeds

  // builds one packet of count messages from sequence on, 0 messages make a heartbeat
  function automatic int packet(input int port, input int channel, input int line,
                                input int profile, input longint sequence_value, input int count,
                                input int length, input int unsigned address, input int udp_port,
                                input int vlan = 0);
    hfh_top_build_begin(port, channel, line, profile, sequence_value);
    for (int i = 0; i < count; i++)
    if (hfh_top_build_message(length) == 0)
      fail($sformatf("a %0d-byte message does not fit the profile", length));
    return hfh_top_build_end(address, udp_port, vlan);
  endfunction

  // the first frame after a reset is discarded, so each port gets one to throw away
  task automatic flush_ports();
    for (int p = 0; p < Ports; p++) mac[p].push_junk();
    wait_macs();
  endtask

  task automatic wait_macs();
    bit busy;
    do begin
      @(posedge clk);
      busy = 0;
      for (int p = 0; p < Ports; p++) if (!mac[p].idle()) busy = 1;
    end while (busy);
  endtask

  // The quiet time counts from the later of the last AW and the end of the MAC traffic, because
  // an AW long before the traffic ended would otherwise let a late burst pass unseen. The block
  // then confirms under QUIESCE that no write is outstanding, and a write issued meanwhile or
  // released when QUIESCE clears starts the wait again.
  task automatic wait_quiet(input int quiet = 2000);
    longint start;
    wait_macs();
    start = cycle;
    forever begin
      logic [31:0] control;
      logic [31:0] status;
      int polls = 0;
      longint checked;
      while (cycle - (last_aw_cycle > start ? last_aw_cycle : start) < longint'(quiet) ||
             !host.quiet() || !lite.idle())
      @(posedge clk);
      checked = cycle;
      reg_read(GlobalControl, control);
      reg_write(GlobalControl, control | 32'h2);
      do begin
        reg_read(GlobalStatus, status);
        if (++polls > 1000) fail("STATUS.IDLE stays clear under QUIESCE");
      end while (!status[0]);
      reg_write(GlobalControl, control);
      wait_cycles(64);
      if (last_aw_cycle < checked && host.quiet()) break;
      start = cycle;
    end
    while (!lite.idle()) @(posedge clk);
  endtask

  task automatic relax_ring(input int ring, input bit on = 1);
    relaxed[ring] = on;
    hfh_top_relaxed(ring, int'(on));
  endtask

  // A relaxed ring accepts a missing stretch only behind a delivery GAP record that names it,
  // so at the final check every record still missing fails, as in an exact ring.
  task automatic check_records(input bit final_check);
    int errors = hfh_top_check(cycle, 0);
    if (errors == 0 && final_check) begin
      for (int r = 0; r < HostRings; r++) if (relaxed[r]) hfh_top_relaxed(r, 0);
      errors = hfh_top_check(cycle, 1);
      for (int r = 0; r < HostRings; r++) if (relaxed[r]) hfh_top_relaxed(r, 1);
    end
    if (errors != 0) fail($sformatf("%0d records differ from the reference model", errors));
  endtask

  task automatic check_stats(input int channel);
    int offsets[9] = '{
        ChannelMessages,
        ChannelDupA,
        ChannelDupB,
        ChannelStale,
        ChannelRefused,
        ChannelGaps,
        ChannelRecovered,
        ChannelLost,
        ChannelLineDown
    };
    int selectors[9] = '{
        StatMessages,
        StatDupA,
        StatDupB,
        StatStale,
        StatRefused,
        StatGaps,
        StatRecovered,
        StatLost,
        StatLineDown
    };
    string names[9] = '{
        "MESSAGES",
        "DUP_A",
        "DUP_B",
        "STALE",
        "REFUSED",
        "GAPS",
        "RECOVERED",
        "LOST",
        "LINE_DOWN"
    };
    string seen_text = "";
    string want_text = "";
    bit differs = 0;
    check_state(channel);
    for (int i = 0; i < 9; i++) begin
      logic [31:0] value;
      logic [31:0] want;
      reg_read(channel_base(channel) + offsets[i], value);
      want = 32'(hfh_top_stat(channel, selectors[i]));
      if (value != want) differs = 1;
      seen_text = {seen_text, $sformatf(" %s %0d", names[i], value)};
      want_text = {want_text, $sformatf(" %0d", want)};
    end
    if (differs) fail($sformatf("stats(ch=%0d)%s, expected%s", channel, seen_text, want_text));
  endtask

  // at rest a channel holds nothing, both lines are up and no gap is open
  task automatic check_state(input int channel);
    logic [31:0] expected;
    expected = hfh_top_synced(channel) | 32'h6 | (hfh_top_epoch(channel) << 8);
    reg_expect(channel_base(channel) + ChannelState, expected, $sformatf(
               "channel %0d STATE", channel));
    reg_expect(channel_base(channel) + ChannelCellsUsed, 0, $sformatf(
               "channel %0d CELLS_USED", channel));
  endtask

  task automatic check_port(input int port);
    logic [31:0] value;
    reg_read(port_base(port) + PortFrames, value);
    if (value != 32'(hfh_top_port_frames(port)))
      fail($sformatf("port %0d FRAMES %0d, expected %0d", port, value, hfh_top_port_frames(port)));
    for (int reason = 0; reason < 12; reason++) begin
      reg_read(port_base(port) + 'h40 + 4 * reason, value);
      if (value != 32'(hfh_top_port_drops(port, reason)))
        fail($sformatf(
             "port %0d drop counter %0d reads %0d, expected %0d",
             port,
             reason,
             value,
             hfh_top_port_drops(
                 port, reason
             )
             ));
    end
  endtask

  // counters that narrow a mismatch, shown before the records are compared
  task automatic show_counts(input int channels, input int ports);
    for (int c = 0; c < channels; c++) begin
      logic [31:0] refused;
      logic [31:0] gaps;
      logic [31:0] lost;
      reg_read(channel_base(c) + ChannelRefused, refused);
      reg_read(channel_base(c) + ChannelGaps, gaps);
      reg_read(channel_base(c) + ChannelLost, lost);
      if (refused != 0 || gaps != 0 || lost != 0)
        $display("channel %0d: REFUSED %0d GAPS %0d LOST %0d", c, refused, gaps, lost);
    end
    for (int p = 0; p < ports; p++)
      for (int reason = 0; reason < 12; reason++) begin
        logic [31:0] value;
        reg_read(port_base(p) + 'h40 + 4 * reason, value);
        if (value != 0) $display("port %0d drop counter %0d reads %0d", p, reason, value);
      end
  endtask

  // ring counters beside what the host read
  task automatic show_ring(input int ring);
    logic [31:0] records;
    logic [31:0] drops;
    logic [31:0] write_pointer;
    reg_read(ring_base(ring) + RingRecords, records);
    reg_read(ring_base(ring) + RingDrops, drops);
    reg_read(ring_base(ring) + RingWritePointer, write_pointer);
    $display(
        "ring %0d at cycle %0d: RECORDS %0d DROPS %0d WRITE_POINTER %0d, host read %0d records up to %0d, %0d delivery GAP records, %0d matched",
        ring, cycle, records, drops, write_pointer, host.records_read[ring],
        host.read_pointer[ring], hfh_top_delivery_gaps(ring), hfh_top_records_matched(ring));
  endtask

  // ring counters against what the host read, once the ring is quiet
  task automatic check_ring(input int ring);
    logic [31:0] records;
    logic [31:0] bytes;
    logic [31:0] drops;
    logic [31:0] write_pointer;
    reg_read(ring_base(ring) + RingRecords, records);
    reg_read(ring_base(ring) + RingBytes, bytes);
    reg_read(ring_base(ring) + RingDrops, drops);
    reg_read(ring_base(ring) + RingWritePointer, write_pointer);
    if (write_pointer != host.read_pointer[ring])
      fail($sformatf(
           "ring %0d WRITE_POINTER %0d but the host read up to %0d",
           ring,
           write_pointer,
           host.read_pointer[ring]
           ));
    if (records != 32'(host.records_read[ring]) || bytes != 32'(host.record_bytes_read[ring]))
      fail($sformatf(
           "ring %0d RECORDS %0d BYTES %0d, the host read %0d records of %0d bytes",
           ring,
           records,
           bytes,
           host.records_read[ring],
           host.record_bytes_read[ring]
           ));
    if (drops != 0 && hfh_top_delivery_gaps(ring) == 0)
      fail($sformatf("ring %0d DROPS %0d without a delivery GAP record", ring, drops));
  endtask

  // reset of the block with the host side alongside
  task automatic block_reset(input int hold_cycles, input bit first_cycle_access = 0);
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (hold_cycles) @(negedge clk);
    if (first_cycle_access) begin
      lite.no_gap = 1;
      void'(lite.push(1, LiteAddrW'(GlobalQuantum), 32'd1024, 1));
      void'(lite.push(0, LiteAddrW'(GlobalQuantum), '0, 1));
      for (int p = 0; p < Ports; p++) begin
        mac[p].back_to_back = 1;
        mac[p].push_junk();
      end
      recovery_beat_due = 1;
    end
    for (int r = 0; r < HostRings; r++) irq_enabled[r] = 0;
    rst_ni = 1'b1;
    hfh_top_reset();
    while (reset_edges < 2) @(posedge clk);
    hfh_top_origin(cycle);
    if (first_cycle_access) begin
      while (!lite.idle()) @(posedge clk);
      lite.no_gap = 0;
      wait_macs();
      for (int p = 0; p < Ports; p++) begin
        mac[p].back_to_back = 0;
        if (mac[p].frames_discarded == 0) fail($sformatf("port %0d discarded nothing", p));
      end
    end
  endtask

  task automatic power_on();
    repeat (8) @(negedge clk);
    rst_ni = 1'b1;
    while (reset_edges < 2) @(posedge clk);
    hfh_top_origin(cycle);
  endtask

  // the test named by +test runs, the others stay idle
  function automatic bit selected(input string name);
    string test;
    return $value$plusargs("test=%s", test) && test == name;
  endfunction

  task automatic finish();
    check_records(1);
    $display("cycles %0d, bursts %0d, beats %0d, most bursts outstanding %0d, most beats %0d",
             cycle, host.bursts_issued, host.beats_issued, host.max_bursts, host.max_beats);
    for (int r = 0; r < HostRings; r++)
      if (host.records_read[r] > 0)
        $display(
            "ring %0d: %0d records, %0d bytes, %0d wrap markers, %0d exact ends",
            r,
            host.records_read[r],
            host.record_bytes_read[r],
            host.markers_read[r],
            host.exact_ends[r]
        );
    $display("%s", outcome());
    $finish;
  endtask

endmodule
