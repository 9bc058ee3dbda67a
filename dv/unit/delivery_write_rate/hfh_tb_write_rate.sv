`timescale 1ns / 1ps

module hfh_tb_write_rate #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG_FULL
);
  import hfh_pkg::*;
  import hfh_tb_host_pkg::*;

  localparam int DataRings = CFG.num_rings;
  localparam int Ports = 4;
  localparam int Channels = 8;
  localparam int RingSizeLog2 = 20;
  localparam int Warmup = 2500;
  localparam int Rounds = 24;
  localparam int RoundBursts = 64;
  localparam int MinLength = 900;
  localparam int MaxLength = 1400;
  // 25 Gb/s at 320 MHz, and a frame of one message carries 88 bytes besides it: the MoldUDP64
  // header and length field, UDP, IPv4, Ethernet, FCS, preamble and the interframe gap
  localparam real PortBytesPerCycle = 25.0e9 / 8.0 / 320.0e6;
  localparam int FrameOverhead = 88;

  hfh_tb_delivery #(.CFG(CFG)) bench ();

  // line-rate traffic, two channels on each port and the ports of a lane sharing it
  bit traffic_on = 0;
  real port_next[Ports];
  int port_turn[Ports];

  function automatic int channel_of(input int port, input int turn);
    return 2 * (2 * (port % 2) + turn) + port / 2;
  endfunction

  always @(negedge bench.clk) begin
    if (traffic_on) begin
      for (int port = 0; port < Ports; port++) begin
        if (real'(bench.cycle) >= port_next[port]) begin
          automatic int length = $urandom_range(MaxLength, MinLength);
          automatic int channel = channel_of(port, port_turn[port]);
          void'(bench.send(bench.lane_of(channel), bench.message(channel, length)));
          port_turn[port] = 1 - port_turn[port];
          port_next[port] += real'(length + FrameOverhead) / PortBytesPerCycle;
        end
      end
    end
  end

  // AW handshakes and the strobe bytes of their W beats, by burst in AW order
  int aw_count = 0;
  int aw_cycle[$];
  int beat_owner[$];
  longint burst_bytes[$];

  always @(negedge bench.clk) begin
    if (bench.rst_n) begin
      if (bench.m_axi_req.aw_valid && bench.m_axi_rsp.aw_ready) begin
        aw_cycle.push_back(bench.cycle);
        burst_bytes.push_back(0);
        for (int beat = 0; beat <= int'(bench.m_axi_req.aw.len); beat++)
        beat_owner.push_back(aw_count);
        aw_count++;
      end
      if (bench.m_axi_req.w_valid && bench.m_axi_rsp.w_ready) begin
        automatic int owner;
        if (beat_owner.size() == 0) bench.fail("W beat without an AW");
        owner = beat_owner.pop_front();
        burst_bytes[owner] += longint'($countones(bench.m_axi_req.w.strb));
      end
    end
  end

  // one run: WRITE_LIMIT.BURSTS at write_bursts, and an interconnect that holds AWREADY low
  // while accept_limit bursts are outstanding (0 for none)
  task automatic run(input string name, input int write_bursts, input int accept_limit,
                     output real cycles_per_round, output real bytes_per_cycle);
    int start_cycle;
    int first;
    int last;
    longint total;

    bench.reset_rings();
    for (int ring = 0; ring < DataRings; ring++) begin
      bench.setup_ring(ring, RingSizeLog2, 1, 0, 0);
      bench.ring_cfg[ring].mode = RING_COMBINE;
      bench.ring_cfg[ring].combine_timer = 16'd0;
      bench.enable_ring(ring);
    end
    for (int c = 0; c < Channels; c++)
      for (int ring = 0; ring < DataRings; ring++) bench.subscribe(c, ring, 8'h00);
    bench.ring_cfg[DataRings].write_bursts = 9'(write_bursts);
    bench.host.burst_limit = write_bursts > 0 ? write_bursts : SlotLimit;
    bench.host.accept_limit = accept_limit;
    bench.host.latency = 320;
    bench.host.jitter = 0;
    bench.wait_cycles(4);

    start_cycle = bench.cycle;
    for (int port = 0; port < Ports; port++) begin
      port_next[port] = real'(start_cycle) + real'(port) * 7.0;
      port_turn[port] = 0;
    end
    traffic_on = 1;
    bench.wait_cycles(Warmup);

    first = aw_count;
    last  = first + Rounds * RoundBursts;
    while (aw_count < last + 1) bench.wait_cycles(1);

    // wait for the last W beats of the window, which trail their AW handshakes
    while (beat_owner.size() > 0 && beat_owner[0] < last) bench.wait_cycles(1);
    traffic_on = 0;

    total = 0;
    for (int burst = first; burst < last; burst++) total += burst_bytes[burst];
    cycles_per_round = real'(aw_cycle[last] - aw_cycle[first]) / real'(Rounds);
    bytes_per_cycle  = real'(total) / real'(aw_cycle[last] - aw_cycle[first]);
    $display("%0d rings, %s: %0.2f cycles per round of %0d bursts, %0.2f bytes per cycle",
             DataRings, name, cycles_per_round, RoundBursts, bytes_per_cycle);

    // publish what was written, and let the host read and check it
    for (int ring = 0; ring < DataRings; ring++) bench.ring_cfg[ring].publish_timer = 16'd1;
    bench.settle(200000);
    for (int ring = 0; ring < DataRings; ring++) bench.check_counts(ring);
    bench.host.accept_limit = 0;
    bench.host.burst_limit = SlotLimit;
    bench.ring_cfg[DataRings].write_bursts = '0;
  endtask

endmodule
