module tb_top_back_to_back;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Channels = 8;
  localparam int Rings = 4;
  localparam int Profile = 2;
  localparam int MessageBytes = 24;
  localparam int FrameMessages = 59;
  localparam int FramesPerPhase = 80;
  localparam int Phases = 3;

  longint next_sequence[Channels];
  int frame_bytes = 0;
  int skew_of[Phases] = '{0, 3, -5};

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.8.%0d.%0d", line, channel));
  endfunction

  // the same frames on both lines of pair 0 at line rate, B skew cycles behind A
  task automatic phase(input int skew);
    longint start;
    int sent = 0;
    h.wait_macs();
    start = (h.cycle + 40) * WireUnitsPerCycle;
    h.mac[0].wire_free = start;
    h.mac[1].wire_free = start + longint'(skew) * WireUnitsPerCycle;
    while (sent < FramesPerPhase) begin
      if (h.mac[0].queue.size() < 3) begin
        automatic int c = sent % Channels;
        for (int line = 0; line < 2; line++) begin
          automatic
          int
          frame = h.packet(
              line,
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
          );
          frame_bytes = hfh_top_frame_length(frame);
          h.mac[line].push(frame);
        end
        next_sequence[c] += FrameMessages;
        sent++;
      end
      @(posedge h.clk);
    end
  endtask

  initial
    if (h.selected("top_back_to_back")) begin
      automatic int seed;
      automatic int total = Phases * FramesPerPhase * FrameMessages;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 400_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      for (int r = 0; r < Rings; r++) h.set_ring(r, 16);
      for (int c = 0; c < Channels; c++) begin
        h.map_group(0, group_of(c, 0), 36000 + c, c, h.LineA);
        h.map_group(1, group_of(c, 1), 36000 + c, c, h.LineB);
        h.set_channel(c, Profile, h.ArbAb, 2000, h.RecoverNone, 3, 16, 128);
        h.subscribe(c % Rings, c, 1, h.UrgentGap);
        hfh_top_session(c, 64'h4232_4200_0000_0000 | longint'(c), 16'h0);
        next_sequence[c] = 1;
      end
      h.enable_ports(4'b0011);
      hfh_top_warmup(h.cycle);

      for (int p = 0; p < Phases; p++) phase(skew_of[p]);
      h.wait_quiet();

      h.show_counts(Channels, 2);
      h.check_records(1);
      for (int c = 0; c < Channels; c++) h.check_stats(c);
      h.check_port(0);
      h.check_port(1);
      for (int r = 0; r < Rings; r++) begin
        logic [31:0] drops;
        h.check_ring(r);
        h.reg_read(h.ring_base(r) + h.RingDrops, drops);
        if (drops != 0) fail($sformatf("ring %0d dropped %0d items", r, drops));
      end
      if (hfh_top_latency_count() != total)
        fail($sformatf(
             "%0d message records measured, %0d messages sent", hfh_top_latency_count(), total));
      $display(
          "top_back_to_back: %0d frames of %0d bytes on both lines, B behind A by %0d, %0d and %0d cycles",
          Phases * FramesPerPhase, frame_bytes, skew_of[0], skew_of[1], skew_of[2]);
      $display(
          "latency from a message's last byte to its record's AW: p50 %0d, p99 %0d, p99.9 %0d, max %0d cycles over %0d messages",
          hfh_top_latency_at(500), hfh_top_latency_at(990), hfh_top_latency_at(999),
          hfh_top_latency_at(1000), hfh_top_latency_count());
      $display("near ties delivered from the other line: %0d", hfh_top_swaps());
      h.finish();
    end

endmodule
