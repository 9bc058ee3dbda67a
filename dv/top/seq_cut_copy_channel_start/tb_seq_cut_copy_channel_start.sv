module tb_seq_cut_copy_channel_start;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Profile = 3;
  localparam int Ring = 8;
  localparam int RingSizeLog2 = 20;
  localparam int UdpBase = 36800;
  localparam int Tick = 256;
  localparam int Window = 2;
  localparam int LineSpacing = 300;
  localparam int CutLead = 4;
  localparam int CutBytes = 3;
  localparam int Packets = 150;
  localparam int MaxLead = 30;
  localparam int CutPercent = 25;
  localparam longint Session = 64'h5354_4152_5443_0000;

  // three packets on channel 46, the random run on channel 47
  localparam int Fixed = 46;
  localparam int Random = 47;

  hfh_tb_recov r ();
  hfh_tb_model_tap tap;

  always @(posedge h.clk) if (tap != null) tap.cycle = h.cycle;

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.24.%0d.%0d", line, channel));
  endfunction

  function automatic string line_name(input int line);
    return line == LineA ? "A" : line == LineB ? "B" : line == LineR ? "R" : "-";
  endfunction

  // one copy of packet number packet, cut by FRAME_SPLIT three bytes into message cut when it is
  // not negative
  task automatic send(input int channel, input int line, input longint packet, input int lengths[$],
                      input int cut = -1);
    int frame;
    hfh_top_session(channel, Session | longint'(channel), 16'h0);
    hfh_top_build_begin(line, channel, line, Profile, packet);
    foreach (lengths[i]) if (hfh_top_build_message(lengths[i]) == 0) fail("message does not fit");
    if (cut >= 0) hfh_top_build_split(cut, CutBytes);
    frame = hfh_top_build_end(group_of(channel, line), UdpBase + channel, 0);
    h.mac[line].push(frame);
  endtask

  task automatic set_up(input int channel);
    for (int line = 0; line < 2; line++)
      h.map_group(line, group_of(channel, line), UdpBase + channel, channel, line);
    h.set_channel(channel, Profile, h.ArbAb, Window, h.RecoverNone, 3, 16, 128);
    h.subscribe(Ring, channel, 2, 0);
  endtask

  function automatic void random_lengths(output int lengths[$], input int count);
    lengths.delete();
    for (int i = 0; i < count; i++) lengths.push_back($urandom_range(26, 147));
  endfunction

  // A SESSION record at packet 1, then every packet whole and once, in order, and nothing else.
  // A packet listed in from_b comes from line B whole.
  function automatic void expect_packets(input int channel, input int counts[$],
                                         input bit from_b[$], input string what);
    int packet = 0;
    int index = 0;
    int sessions = 0;
    foreach (tap.seen[i])
    if (tap.seen[i].channel == channel) begin
      if (tap.seen[i].kind == KindSession) begin
        if (sessions > 0 || packet > 0 || tap.seen[i].position != 1)
          fail($sformatf("%s: SESSION record at packet %0d", what, tap.seen[i].position));
        sessions++;
      end else if (tap.seen[i].kind == KindMessage) begin
        if (index == 0) packet++;
        if (packet > counts.size() || tap.seen[i].position != packet ||
            tap.seen[i].index != index || tap.seen[i].last != (index == counts[packet-1] - 1) ||
            (from_b[packet-1] && tap.seen[i].line != LineB))
          fail($sformatf(
               "%s: message record %0d.%0d from line %s, expected %0d.%0d%s",
               what,
               tap.seen[i].position,
               tap.seen[i].index,
               line_name(
                   tap.seen[i].line
               ),
               packet,
               index,
               packet <= counts.size() && from_b[packet-1] ? " from line B" : ""
               ));
        index = tap.seen[i].last ? 0 : index + 1;
      end else begin
        fail($sformatf(
             "%s: record of kind %0d at %0d to %0d",
             what,
             tap.seen[i].kind,
             tap.seen[i].position,
             tap.seen[i].last_position
             ));
      end
    end
    $display("%s: %0d SESSION records, %0d packets delivered whole", what, sessions,
             index == 0 ? packet : packet - 1);
    if (sessions != 1 || packet != counts.size() || index != 0)
      fail($sformatf(
           "%s: %0d SESSION records and %0d of %0d packets delivered",
           what,
           sessions,
           packet,
           counts.size()
           ));
  endfunction

  task automatic expect_counter(input int channel, input int offset, input string name,
                                input longint value, input string what);
    logic [31:0] seen;
    h.reg_read(h.channel_base(channel) + offset, seen);
    if (seen != 32'(value)) fail($sformatf("%s: %s %0d, expected %0d", what, name, seen, value));
  endtask

  // no gap, refusal, loss or ring drop, and the counters as the model gives them
  task automatic expect_clean(input int channel, input longint dup_b, input string what);
    logic [31:0] drops;
    expect_counter(channel, h.ChannelDupA, "DUP_A", 0, what);
    if (dup_b >= 0) expect_counter(channel, h.ChannelDupB, "DUP_B", dup_b, what);
    expect_counter(channel, h.ChannelRefused, "REFUSED", 0, what);
    expect_counter(channel, h.ChannelGaps, "GAPS", 0, what);
    expect_counter(channel, h.ChannelLost, "LOST", 0, what);
    h.reg_read(h.ring_base(Ring) + h.RingDrops, drops);
    if (drops != 0) fail($sformatf("%s: ring %0d DROPS %0d", what, Ring, drops));
    h.check_records(0);
    if (hfh_top_stat(
            channel, StatRefused
        ) != 0 || hfh_top_stat(
            channel, StatGaps
        ) != 0 || hfh_top_stat(
            channel, StatLost
        ) != 0)
      fail($sformatf(
           "%s: the model predicts REFUSED %0d GAPS %0d LOST %0d",
           what,
           hfh_top_stat(
               channel, StatRefused
           ),
           hfh_top_stat(
               channel, StatGaps
           ),
           hfh_top_stat(
               channel, StatLost
           )
           ));
    h.check_stats(channel);
  endtask

  // Packet 1 of seven messages: line A's copy is cut three bytes into its fifth message and line
  // B's whole copy starts four cycles later. Packets 2 and 3 follow whole on both lines.
  task automatic fixed_case();
    int lengths[$];
    int counts [$] = '{7, 3, 4};
    bit from_b [$] = '{1, 0, 0};
    set_up(Fixed);
    h.wait_cycles(100);
    random_lengths(lengths, 7);
    send(Fixed, h.LineA, 1, lengths, 4);
    h.wait_cycles(CutLead);
    send(Fixed, h.LineB, 1, lengths);
    h.wait_macs();
    h.wait_cycles(LineSpacing);
    for (int k = 1; k < 3; k++) begin
      random_lengths(lengths, counts[k]);
      send(Fixed, h.LineA, k + 1, lengths);
      h.wait_cycles(LineSpacing);
      send(Fixed, h.LineB, k + 1, lengths);
      h.wait_macs();
      h.wait_cycles(LineSpacing);
    end
    r.wait_idle();
    expect_packets(Fixed, counts, from_b, "first packet cut on line A");
    expect_clean(Fixed, 7, "first packet cut on line A");
  endtask

  // Line A cuts a quarter of its copies, its first one always, and line B brings each packet
  // whole up to 30 cycles after line A's copy starts.
  task automatic random_run();
    int counts[$];
    bit from_b[$];
    int cuts = 0;
    set_up(Random);
    h.wait_cycles(100);
    for (int k = 0; k < Packets; k++) begin
      int lengths  [$];
      int cut = -1;
      random_lengths(lengths, $urandom_range(1, 8));
      if (k == 0 || $urandom_range(99) < CutPercent) begin
        cut = $urandom_range(lengths.size() - 1);
        cuts++;
      end
      counts.push_back(lengths.size());
      from_b.push_back(k == 0);
      send(Random, h.LineA, k + 1, lengths, cut);
      h.wait_cycles($urandom_range(MaxLead));
      send(Random, h.LineB, k + 1, lengths);
      h.wait_macs();
      h.wait_cycles($urandom_range(20, 200));
    end
    r.wait_idle();
    $display("random run: %0d packets, %0d cut on line A", Packets, cuts);
    expect_packets(Random, counts, from_b, "random run");
    expect_clean(Random, -1, "random run");
  endtask

  initial
    if (h.selected("seq_cut_copy_channel_start")) begin
      automatic int seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 400_000;
      r.bring_up(1);
      tap = new(r.server);
      h.host.tap = tap;
      r.server.model = 1;
      hfh_top_shadow(0);

      h.reg_write(h.GlobalTickPeriod, Tick);
      hfh_top_tick_period(Tick);
      h.reg_expect(h.GlobalTickPeriod, Tick, "TICK_PERIOD");
      h.set_profile(Profile, 20, 0, 10, 10, 8, 1, 18, 2, 1, 0, 2, 1, 2, 1, 1);
      h.set_ring(Ring, RingSizeLog2);
      h.enable_ports(4'b0011);

      fixed_case();
      random_run();

      for (int p = 0; p < 2; p++) h.check_port(p);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
