module tb_gap_ab_loss;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Channel = 12;
  localparam int Ring = 3;
  localparam int Profile = 4;
  localparam int UdpPort = 37012;
  localparam int GapWindow = 60;
  localparam int Length = 32;

  int unsigned group[2];
  bit lost[2][int];

  function automatic bit missing(input int line, input longint position);
    return lost[line].exists(int'(position));
  endfunction

  // packets of one line from first to last, each packet cut short before a lost position
  task automatic line_feed(input int line, input longint first, input longint last,
                           input int per_packet);
    longint position = first;
    while (position <= last) begin
      int count = 0;
      if (missing(line, position)) begin
        position++;
        continue;
      end
      while (count < per_packet && position + count <= last && !missing(
          line, position + count
      ))
      count++;
      h.mac[line].push(h.packet(
                       line, Channel, line, Profile, position, count, Length, group[line], UdpPort),
                       16);
      position += count;
    end
  endtask

  task automatic lose(input int line, input int position);
    lost[line][position] = 1;
  endtask

  task automatic read_counter(input int offset, output int value);
    logic [31:0] data;
    h.reg_read(h.channel_base(Channel) + offset, data);
    value = int'(data);
  endtask

  initial
    if (h.selected("gap_ab_loss")) begin
      automatic int seed;
      automatic int value;
      stats_t counters;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 600_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      group[0] = h.ip("239.7.0.12");
      group[1] = h.ip("239.7.1.12");
      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16);
      h.map_group(0, group[0], UdpPort, Channel, h.LineA);
      h.map_group(1, group[1], UdpPort, Channel, h.LineB);
      h.set_channel(Channel, Profile, h.ArbAb, GapWindow, h.RecoverNone, 3, 16, 128);
      h.subscribe(Ring, Channel, 1, h.UrgentGap);
      hfh_top_session(Channel, 64'h4142_4c4f_5353_000c, 16'h0);
      h.enable_ports(4'b0011);

      // independent losses, each filled by the other line inside the window
      lose(0, 11);
      lose(0, 12);
      lose(0, 13);
      lose(0, 30);
      lose(0, 47);
      lose(0, 48);
      lose(0, 49);
      lose(1, 20);
      lose(1, 35);
      lose(1, 36);
      lose(1, 52);
      lose(1, 61);
      h.mac[1].wire_free = (h.cycle + 300) * 625;
      line_feed(0, 1, 80, 4);
      line_feed(1, 1, 80, 3);
      h.wait_quiet();
      read_counter(h.ChannelLost, value);
      if (value != 0) fail($sformatf("LOST is %0d after losses the other line filled", value));

      // A runs ahead with one to four gaps open, B fills them much later
      lose(0, 90);
      lose(0, 100);
      lose(0, 101);
      lose(0, 110);
      lose(0, 120);
      line_feed(0, 81, 130, 4);
      h.wait_macs();
      h.wait_cycles(300);
      read_counter(h.ChannelCellsUsed, value);
      $display("cells held behind four gaps: %0d", value);
      if (value != 130 - 91 - 3) fail($sformatf("CELLS_USED is %0d behind four gaps", value));
      line_feed(1, 81, 130, 5);
      h.wait_quiet();
      read_counter(h.ChannelCellsUsed, value);
      if (value != 0) fail($sformatf("CELLS_USED is %0d after the gaps filled", value));

      // a fifth gap is refused on A, and the position B also lost ends as a GAP record
      lose(0, 140);
      lose(0, 150);
      lose(0, 160);
      lose(0, 170);
      lose(0, 180);
      lose(1, 185);
      line_feed(0, 131, 200, 4);
      h.wait_macs();
      h.wait_cycles(300);
      read_counter(h.ChannelRefused, value);
      $display("REFUSED with four gaps open: %0d", value);
      if (value != 200 - 180) fail($sformatf("REFUSED is %0d with four gaps open", value));
      line_feed(1, 131, 200, 5);
      h.wait_macs();
      h.wait_cycles((GapWindow + 4) * 320);
      line_feed(0, 201, 210, 5);
      line_feed(1, 201, 210, 5);
      h.wait_quiet();

      h.check_records(1);
      h.check_stats(Channel);
      h.stats(Channel, counters);
      $display("stats(ch=%0d): dup_a %0d dup_b %0d gaps %0d recovered %0d lost %0d", Channel,
               counters.dup_a, counters.dup_b, counters.gaps, counters.recovered, counters.lost);
      if (counters.lost != 1)
        fail($sformatf("LOST is %0d, one gap on both lines was expected", counters.lost));
      h.check_port(0);
      h.check_port(1);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
