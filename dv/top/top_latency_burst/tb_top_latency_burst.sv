module tb_top_latency_burst;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Rings = HFH_CFG.num_rings;
  localparam int Channels = 16;
  localparam int PairChannels = 8;
  localparam int Profile = 2;
  localparam int FrameMessages = 60;
  localparam int MessageBytes = 24;
  localparam int RingSizeLog2 = 20;
  localparam int LoadCycles = 80000;
  localparam int ResponseCycles = 320;
  localparam int TargetCycles = 48;

  typedef struct {
    int count;
    longint p50;
    longint p99;
    longint p999;
    longint max;
    int above;
  } figures_t;

  longint next_sequence[Channels];
  longint second_frame[Channels];
  int messages_sent;

  // Every frame goes out at one beat per cycle, on both lines of its pair in the same cycle, and
  // each port then idles for a quarter of the frame's wire time, so it carries 80% of line rate.
  // Both pairs start in the same cycle and keep that phase.
  task automatic load(input int cycles);
    longint stop = h.cycle + cycles;
    int wire_bytes = 62 + 20 + FrameMessages * MessageBytes + WireOverheadBytes;
    longint period_units = WireUnitsPerByte * longint'(wire_bytes + wire_bytes / 4);
    longint start_units[2];
    int turn[2];
    for (int pair = 0; pair < 2; pair++) begin
      start_units[pair] = (h.cycle + 1) * WireUnitsPerCycle;
      turn[pair] = 0;
    end
    while (h.cycle < stop) begin
      for (int pair = 0; pair < 2; pair++)
      if ((h.cycle + 1) * WireUnitsPerCycle >= start_units[pair]) begin
        automatic int c = PairChannels * pair + turn[pair];
        for (int line = 0; line < 2; line++)
        h.mac[2*pair+line].push(h.packet(
                                2 * pair + line,
                                c,
                                line,
                                Profile,
                                next_sequence[c],
                                FrameMessages,
                                MessageBytes,
                                top_latency_frames.group_of(
                                    c, line
                                ),
                                36000 + c
                                ));
        if (next_sequence[c] == 1 + FrameMessages) second_frame[c] = h.cycle;
        next_sequence[c] += FrameMessages;
        messages_sent += FrameMessages;
        turn[pair] = (turn[pair] + 1) % PairChannels;
        start_units[pair] += period_units;
      end
      @(posedge h.clk);
    end
  endtask

  function automatic figures_t figures_of(input longint values[$]);
    figures_t result;
    result.count = values.size();
    result.above = 0;
    foreach (values[i]) if (values[i] > TargetCycles) result.above++;
    values.sort();
    result.p50  = values[(values.size()*500)/1000];
    result.p99  = values[(values.size()*990)/1000];
    result.p999 = values[(values.size()*999)/1000];
    result.max  = values[values.size()-1];
    return result;
  endfunction

  function automatic void show(input string title, input figures_t figures);
    $display("latency %s: %0d messages, p50 %0d, p99 %0d, p99.9 %0d, max %0d cycles, %0d above %0d",
             title, figures.count, figures.p50, figures.p99, figures.p999, figures.max,
             figures.above, TargetCycles);
  endfunction

  // a message of a channel's first frame arrived before that channel's second frame was queued
  function automatic bit first_frame(input hfh_tb_stage_pkg::measured_t entry);
    return second_frame[entry.channel] < 0 || entry.arrival < second_frame[entry.channel];
  endfunction

  initial
    if (h.selected("top_latency_burst")) begin
      automatic int seed;
      automatic int untraced_all;
      automatic longint all[$];
      automatic longint settled[$];
      automatic hfh_tb_stage_pkg::measured_t kept[$];
      longint drops;
      figures_t all_figures;
      figures_t settled_figures;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 200_000;
      h.host.latency = ResponseCycles;
      h.host.jitter = 0;
      top_latency_frames.set_up(RingSizeLog2);
      for (int c = 0; c < Channels; c++) begin
        next_sequence[c] = 1;
        second_frame[c]  = -1;
      end
      messages_sent = 0;
      for (int p = 0; p < Ports; p++) h.mac[p].back_to_back = 1;

      hfh_tb_stage_pkg::start();
      hfh_top_warmup(h.cycle);
      load(LoadCycles);
      h.wait_quiet();
      h.check_records(1);
      top_latency_frames.ring_drops(drops);
      if (hfh_top_latency_count() != messages_sent)
        fail($sformatf(
             "%0d message records measured, %0d messages sent",
             hfh_top_latency_count(),
             messages_sent
             ));

      // every message, then without each channel's first frame
      hfh_tb_stage_pkg::take_model();
      foreach (hfh_tb_stage_pkg::measured[i]) begin
        automatic hfh_tb_stage_pkg::measured_t entry = hfh_tb_stage_pkg::measured[i];
        all.push_back(entry.aw_cycle - entry.arrival);
        if (first_frame(entry)) continue;
        settled.push_back(entry.aw_cycle - entry.arrival);
        kept.push_back(entry);
      end
      if (settled.size() == 0) fail("no message after the first frames");
      all_figures = figures_of(all);
      settled_figures = figures_of(settled);
      $display(
          "latency, %0d low-latency rings, 80%% load of frames of %0d %0d-byte messages at one beat per cycle, both lines aligned, %0d ring drops",
          Rings, FrameMessages, MessageBytes, drops);
      show("after the first frames", settled_figures);
      show("over all messages", all_figures);
      $display("write slots: most bursts outstanding %0d, most beats %0d, mean at AW %0d",
               h.host.max_bursts, h.host.max_beats,
               h.host.bursts_issued ? h.host.outstanding_sum / h.host.bursts_issued : 0);

      hfh_tb_stage_pkg::report($sformatf("%0d rings, over all messages", Rings));
      untraced_all = hfh_tb_stage_pkg::untraced;
      hfh_tb_stage_pkg::measured = kept;
      hfh_tb_stage_pkg::report($sformatf("%0d rings, after the first frames", Rings));
      if (untraced_all > 0) fail("the stage monitor could not trace every measured record");
      top_latency_frames.check_end(drops);
      if (settled_figures.above > 0)
        miss("latency", $sformatf(
             "%0d of %0d messages after the first frames above %0d cycles (p99.9 %0d, max %0d)",
             settled_figures.above,
             settled_figures.count,
             TargetCycles,
             settled_figures.p999,
             settled_figures.max
             ));
      h.finish();
    end

endmodule
