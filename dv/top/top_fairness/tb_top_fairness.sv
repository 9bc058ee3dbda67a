module tb_top_fairness;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Channels = 32;
  localparam int PerPort = Channels / 4;
  localparam int Rings = 16;
  localparam int Profile = 2;
  localparam int MessageBytes = 24;
  localparam int Warmup = 20_000;
  localparam int Window = 200_000;
  localparam int MaxWindows = 8;
  localparam real Limit = 0.03;

  // Every record is taken here and not by the reference model, because 16 rings of multicast
  // at saturation would hold millions of expected records. Order and delivery-drop ranges are
  // checked per ring and channel by the rule of the interface specification instead.
  class fairness_tap extends hfh_tb_record_tap;
    longint window_start = -1;
    int windows = 0;
    longint bytes[MaxWindows][Rings];
    bit synced[Rings][Channels];
    longint next_position[Rings][Channels];
    longint messages[Rings];
    longint drops[Rings];

    function new();
      for (int r = 0; r < Rings; r++) begin
        messages[r] = 0;
        drops[r] = 0;
        for (int c = 0; c < Channels; c++) synced[r][c] = 0;
        for (int w = 0; w < MaxWindows; w++) bytes[w][r] = 0;
      end
    endfunction

    function automatic void record(input int ring, input int unsigned offset,
                                   input longint aw_cycle, input logic [63:0] words[$]);
      logic [63:0] header = words[0];
      int length = int'(header[15:0]);
      int kind = int'(header[19:16]);
      logic [7:0] flags = header[31:24];
      int channel = int'(header[39:32]);
      longint position = longint'(words[2]);
      string where = $sformatf(
          "ring %0d record at %0d (kind %0d, channel %0d, position %0d)",
          ring,
          offset,
          kind,
          channel,
          position
      );
      int window;

      if (ring >= Rings) fail($sformatf("%s on a ring without subscribers", where));
      if (channel >= Channels || channel % 4 != ring % 4)
        fail($sformatf("%s: the channel is not subscribed to the ring", where));
      if (flags[0]) fail($sformatf("%s is urgent", where));

      case (kind)
        KIND_SESSION: begin
          synced[ring][channel] = 1;
          next_position[ring][channel] = position;
        end
        KIND_MESSAGE: begin
          if (!synced[ring][channel]) fail($sformatf("%s before a SESSION record", where));
          if (length != 24 + MessageBytes) fail($sformatf("%s has length %0d", where, length));
          if (position != next_position[ring][channel])
            fail($sformatf("%s, expected position %0d", where, next_position[ring][channel]));
          next_position[ring][channel] = position + 1;
          messages[ring]++;
        end
        KIND_GAP: begin
          longint last = longint'(words[3]);
          if (!flags[4]) fail($sformatf("%s is a GAP record of sequencing", where));
          if (!synced[ring][channel]) fail($sformatf("%s before a SESSION record", where));
          if (position != next_position[ring][channel] || last < position)
            fail($sformatf(
                 "%s names [%0d, %0d] with %0d expected",
                 where,
                 position,
                 last,
                 next_position[ring][channel]
                 ));
          next_position[ring][channel] = last + 1;
          drops[ring]++;
        end
        default: fail($sformatf("%s of an unexpected kind", where));
      endcase

      // record bytes by the cycle of the AW that carried the record's first byte
      if (window_start < 0 || aw_cycle < window_start) return;
      window = int'((aw_cycle - window_start) / Window);
      if (window >= windows) return;
      bytes[window][ring] += (length + 7) & ~7;
    endfunction
  endclass

  fairness_tap tap;
  bit feeding = 0;
  longint next_sequence[Channels];

  function automatic int weight_of(input int ring);
    return ring % 8 + 1;
  endfunction

  function automatic int unsigned group_of(input int channel);
    return h.ip($sformatf("239.7.%0d.%0d", channel / PerPort, channel % PerPort));
  endfunction

  // every port at line rate with frames of 60 messages, each port on channels of its own
  task automatic feed();
    while (feeding) begin
      for (int p = 0; p < Ports; p++)
      if (h.mac[p].queue.size() < 3) begin
        automatic int c = PerPort * p + $urandom_range(PerPort - 1);
        h.mac[p].push(
            h.packet(
            p, c, p % 2, Profile, next_sequence[c], 60, MessageBytes, group_of(c), 35000 + c));
        next_sequence[c] += 60;
      end
      @(posedge h.clk);
    end
  endtask

  initial
    if (h.selected("top_fairness")) begin
      automatic int  seed;
      automatic int  windows;
      automatic int  weight_sum = 0;
      automatic real worst = 0.0;
      automatic int  worst_ring = -1;
      automatic int  worst_window = -1;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("windows=%d", windows)) windows = 1;
      void'($urandom(seed));
      h.watchdog_limit = Warmup + windows * Window + 200_000;
      if (windows < 1 || windows > MaxWindows) fail($sformatf("%0d windows", windows));
      tap = new();
      tap.windows = windows;
      h.host.tap = tap;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      // 16 rings weighted 1 to 8 twice, each fed by the eight channels of its residue modulo 4
      h.set_profile_mold(Profile);
      for (int r = 0; r < Rings; r++) begin
        h.set_ring(r, 18);
        h.reg_write(h.ring_base(r) + h.RingWeight, weight_of(r));
        weight_sum += weight_of(r);
      end

      // the ring mask goes with the channel's own commit and stays unknown to the model, which
      // gets no record of this test
      for (int c = 0; c < Channels; c++) begin
        automatic int port = c / PerPort;
        h.map_group(port, group_of(c), 35000 + c, c, port % 2);
        h.reg_write(h.channel_base(c) + h.ChannelRingMask, 32'h1111 << (c % 4));
        h.set_channel(c, Profile, port % 2 ? h.ArbBOnly : h.ArbAOnly, 2000, h.RecoverNone, 3, 16,
                      128);
        hfh_top_session(c, 64'h4641_4952_0000_0000 | longint'(c), 16'h0);
        next_sequence[c] = 1;
      end
      h.enable_ports(4'b1111);

      // one short packet per channel first, so that every ring has its SESSION records before
      // the queues fill
      for (int c = 0; c < Channels; c++) begin
        automatic int port = c / PerPort;
        h.mac[port].push(
            h.packet(
            port, c, port % 2, Profile, next_sequence[c], 1, MessageBytes, group_of(c), 35000 + c));
        next_sequence[c] += 1;
      end
      h.wait_quiet();

      feeding = 1;
      fork
        feed();
      join_none
      h.wait_cycles(Warmup);
      tap.window_start = h.cycle;
      h.wait_cycles(windows * Window);
      feeding = 0;
      h.wait_quiet();

      for (int w = 0; w < windows; w++) begin
        automatic longint total = 0;
        for (int r = 0; r < Rings; r++) total += tap.bytes[w][r];
        if (total == 0) fail($sformatf("window %0d delivered nothing", w));
        for (int r = 0; r < Rings; r++) begin
          automatic real share = real'(total) * real'(weight_of(r)) / real'(weight_sum);
          automatic real deviation = (real'(tap.bytes[w][r]) - share) / share;
          if (deviation < 0.0) deviation = -deviation;
          if (deviation > worst) begin
            worst = deviation;
            worst_ring = r;
            worst_window = w;
          end
          $display("window %0d ring %2d weight %0d: %0d bytes, share %0.0f, deviation %0.2f%%", w,
                   r, weight_of(r), tap.bytes[w][r], share, 100.0 * deviation);
        end
        $display("window %0d: %0.2f record bytes per cycle", w, real'(total) / real'(Window));
      end

      // every ring must have been saturated, or the shares say nothing about the scheduler
      for (int r = 0; r < Rings; r++) begin
        if (tap.drops[r] == 0)
          fail($sformatf("ring %0d dropped nothing, so it was not saturated", r));
        $display("ring %2d: %0d messages, %0d delivery GAP records", r, tap.messages[r],
                 tap.drops[r]);
      end
      $display(
          "fairness: worst deviation %0.2f%% (ring %0d, window %0d) in %0d windows of %0d cycles, target 3%%",
          100.0 * worst, worst_ring, worst_window, windows, Window);
      if (worst > Limit) fail("a ring's record bytes are more than 3% off its weighted share");
      h.finish();
    end

endmodule
