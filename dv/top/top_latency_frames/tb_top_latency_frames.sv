module tb_top_latency_frames;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Rings = HFH_CFG.num_rings;
  localparam int Channels = 16;
  localparam int PairChannels = 8;
  localparam int Profile = 2;
  localparam int FrameMessages = 60;
  localparam int MessageBytes = 24;
  localparam int WarmupCycles = 4000;
  localparam int MeasureCycles = 16000;
  localparam int ResponseCycles = 320;
  localparam int TargetCycles = 48;
  localparam int CapKib = HFH_CFG.num_cells / 16 / 4 < 128 ? HFH_CFG.num_cells / 16 / 4 : 128;
  localparam int ReserveKib = HFH_CFG.num_cells / 16 / 32 < 16 ? HFH_CFG.num_cells / 16 / 32 : 16;

  longint next_sequence[Channels];

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.8.%0d.%0d", line, channel));
  endfunction

  // block, rings and channels, also taken by top_latency_burst
  task automatic set_up(input int ring_size_log2);
    hfh_top_reset();
    h.power_on();
    h.flush_ports();

    h.set_profile_mold(Profile);
    for (int r = 0; r < Rings; r++) begin
      h.set_ring(r, ring_size_log2);
      h.relax_ring(r);
    end
    for (int c = 0; c < Channels; c++) begin
      automatic int pair = c / PairChannels;
      h.map_group(2 * pair, group_of(c, 0), 36000 + c, c, h.LineA);
      h.map_group(2 * pair + 1, group_of(c, 1), 36000 + c, c, h.LineB);
      h.set_channel(c, Profile, h.ArbAb, 2000, h.RecoverNone, 3, ReserveKib, CapKib);
      h.subscribe(c % Rings, c, 1, 0);
      hfh_top_session(c, 64'h4c46_5200_0000_0000 | longint'(c), 16'h0);
    end
    h.enable_ports(4'b1111);
  endtask

  task automatic ring_drops(output longint drops);
    drops = 0;
    for (int r = 0; r < Rings; r++) begin
      logic [31:0] value;
      h.reg_read(h.ring_base(r) + h.RingDrops, value);
      drops += value;
    end
  endtask

  // hard checks after the latency report
  task automatic check_end(input longint drops);
    for (int p = 0; p < Ports; p++) h.check_port(p);
    for (int c = 0; c < Channels; c++) h.check_stats(c);
    if (hfh_top_latency_count() < 1000) fail("too few messages measured");
    if (hfh_tb_stage_pkg::errors > 0 || hfh_tb_stage_pkg::untraced > 0)
      fail("the stage monitor could not trace every measured record");
    if (drops > 0) fail($sformatf("%0d ring drops at 80%% load", drops));
  endtask

  // 80% of line rate on every port, every frame on both lines of its pair, B behind A by
  // +line_b_delay cycles (40 unless given)
  task automatic load(input int cycles);
    longint stop = h.cycle + cycles;
    int frame_bytes = 62 + 20 + FrameMessages * MessageBytes;
    int idle = (frame_bytes + WireOverheadBytes) / 4;
    int delay;
    if (!$value$plusargs("line_b_delay=%d", delay)) delay = 40;
    for (int pair = 0; pair < 2; pair++) begin
      h.mac[2*pair].wire_free   = h.cycle * 625;
      h.mac[2*pair+1].wire_free = (h.cycle + delay) * 625;
    end
    while (h.cycle < stop) begin
      for (int pair = 0; pair < 2; pair++)
      if (h.mac[2*pair].queue.size() < 4) begin
        automatic int c = PairChannels * pair + $urandom_range(PairChannels - 1);
        for (int line = 0; line < 2; line++)
        h.mac[2*pair+line].push(h.packet(
                                2 * pair + line,
                                c,
                                line,
                                Profile,
                                next_sequence[c],
                                FrameMessages,
                                MessageBytes,
                                group_of(
                                    c, line
                                ),
                                36000 + c
                                ), idle);
        next_sequence[c] += FrameMessages;
      end
      @(posedge h.clk);
    end
  endtask

  initial
    if (h.selected("top_latency_frames")) begin
      automatic int seed;
      longint drops;
      longint above;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 200_000;
      h.host.latency = ResponseCycles;
      h.host.jitter = 0;
      set_up(18);
      for (int c = 0; c < Channels; c++) next_sequence[c] = 1;

      hfh_tb_stage_pkg::start();
      hfh_top_warmup(h.cycle + WarmupCycles);
      load(WarmupCycles + MeasureCycles);
      h.wait_quiet();
      h.check_records(1);
      ring_drops(drops);

      above = hfh_top_latency_above(TargetCycles);
      $display(
          "latency, %0d low-latency rings, 80%% load of frames of %0d %0d-byte messages: %0d messages",
          Rings, FrameMessages, MessageBytes, hfh_top_latency_count());
      $display("latency p50 %0d, p99 %0d, p99.9 %0d, max %0d cycles, %0d above %0d, %0d ring drops",
               hfh_top_latency_at(500), hfh_top_latency_at(990), hfh_top_latency_at(999),
               hfh_top_latency_at(1000), above, TargetCycles, drops);
      $display("write slots: most bursts outstanding %0d, most beats %0d, mean at AW %0d",
               h.host.max_bursts, h.host.max_beats,
               h.host.bursts_issued ? h.host.outstanding_sum / h.host.bursts_issued : 0);
      hfh_tb_stage_pkg::take_model();
      hfh_tb_stage_pkg::report($sformatf("%0d rings", Rings));

      check_end(drops);
      if (above > 0)
        miss("latency", $sformatf(
             "latency above %0d cycles at 80%% load of full frames (max %0d)",
             TargetCycles,
             hfh_top_latency_at(
                 1000
             )
             ));
      h.finish();
    end

endmodule
