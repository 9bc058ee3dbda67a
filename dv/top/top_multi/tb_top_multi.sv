module tb_top_multi;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Channels = 32;
  localparam int Rings = 16;
  localparam int Profile = 2;
  localparam int PacketsPerPair = 400;

  function automatic int arbitration_of(input int channel);
    return channel % 4 == 3 ? h.ArbAOnly : channel % 4 == 2 ? h.ArbBOnly : h.ArbAb;
  endfunction

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.1.%0d.%0d", line, channel));
  endfunction

  initial
    if (h.selected("top_multi")) begin
      automatic int seed;
      automatic longint next_sequence[Channels];

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 900_000;
      hfh_top_reset();
      h.host.aw_ready_percent = 70;
      h.host.w_ready_percent  = 80;
      h.power_on();
      h.flush_ports();

      // channels 0 to 15 on ports 0 and 1, channels 16 to 31 on ports 2 and 3
      h.set_profile_mold(Profile);
      for (int r = 0; r < Rings; r++) h.set_ring(r, 16);
      for (int c = 0; c < Channels; c++) begin
        automatic int pair = c / 16;
        h.map_group(2 * pair, group_of(c, 0), 30000 + c, c, h.LineA);
        h.map_group(2 * pair + 1, group_of(c, 1), 30000 + c, c, h.LineB);
        h.set_channel(c, Profile, arbitration_of(c), 2000, h.RecoverNone, 3, 16, 128);
        h.subscribe(c % Rings, c, 1 + c % 8, h.UrgentHeartbeat | h.UrgentGap);
        if (c % 3 == 0) h.subscribe((c * 7 + 3) % Rings, c, 1 + c % 8, h.UrgentGap);
        hfh_top_session(c, 64'h4d55_4c54_4900_0000 | longint'(c), 16'h2020);
        next_sequence[c] = 1 + 1000 * c;
      end
      h.enable_ports(4'b1111);

      // every packet goes out on both lines, line B behind line A
      for (int pair = 0; pair < 2; pair++) h.mac[2*pair+1].wire_free = (h.cycle + 60) * 625;
      for (int k = 0; k < PacketsPerPair; k++)
      for (int pair = 0; pair < 2; pair++) begin
        automatic int c = 16 * pair + $urandom_range(15);
        automatic int count = $urandom_range(1, 6);
        automatic int length = $urandom_range(24, 80);
        automatic int idle = ((20 + count * length + 66) * 2) / 3;
        for (int line = 0; line < 2; line++)
        h.mac[2*pair+line].push(h.packet(
                                2 * pair + line,
                                c,
                                line,
                                Profile,
                                next_sequence[c],
                                count,
                                length,
                                group_of(
                                    c, line
                                ),
                                30000 + c
                                ), idle);
        next_sequence[c] += count;
      end
      h.wait_quiet();

      h.check_records(1);
      for (int c = 0; c < Channels; c++) h.check_stats(c);
      for (int p = 0; p < Ports; p++) h.check_port(p);
      for (int r = 0; r < Rings; r++) begin
        h.check_ring(r);
        if (hfh_top_records_matched(r) == 0) fail($sformatf("ring %0d received nothing", r));
      end
      $display("near ties delivered from the other line: %0d", hfh_top_swaps());
      h.finish();
    end

endmodule
