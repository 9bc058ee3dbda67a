module tb_seq_second_copy_packet_start;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Profile = 3;
  localparam int Ring = 11;
  localparam int RingSizeLog2 = 20;
  localparam int UdpBase = 37100;
  localparam int Tick = 256;
  localparam int Window = 2;
  localparam int LineSpacing = 300;
  localparam int CutLead = 4;
  localparam int CutBytes = 3;
  localparam int ReserveKib = 16;
  localparam int CapKib = 0;
  localparam int Channel = 51;
  localparam longint Session = 64'h5053_5441_5254_0000;

  hfh_tb_recov r ();
  hfh_tb_model_tap tap;

  always @(posedge h.clk) if (tap != null) tap.cycle = h.cycle;

  function automatic int unsigned group_of(input int line);
    return h.ip($sformatf("239.27.%0d.%0d", line, Channel));
  endfunction

  function automatic string line_name(input int line);
    return line == LineA ? "A" : line == LineB ? "B" : line == LineR ? "R" : "-";
  endfunction

  // one copy of packet number packet, cut by FRAME_SPLIT three bytes into message cut when it is
  // not negative
  task automatic send(input int line, input longint packet, input int lengths[$],
                      input int cut = -1);
    int frame;
    hfh_top_session(Channel, Session, 16'h0);
    hfh_top_build_begin(line, Channel, line, Profile, packet);
    foreach (lengths[i]) if (hfh_top_build_message(lengths[i]) == 0) fail("message does not fit");
    if (cut >= 0) hfh_top_build_split(cut, CutBytes);
    frame = hfh_top_build_end(group_of(line), UdpBase + Channel, 0);
    h.mac[line].push(frame);
  endtask

  function automatic void random_lengths(output int lengths[$], input int count);
    lengths.delete();
    for (int i = 0; i < count; i++) lengths.push_back($urandom_range(26, 147));
  endfunction

  task automatic expect_counter(input int offset, input string name, input longint value);
    logic [31:0] seen;
    h.reg_read(h.channel_base(Channel) + offset, seen);
    if (seen != 32'(value)) fail($sformatf("%s %0d, expected %0d", name, seen, value));
  endtask

  // Packet 1 of seven messages starts the channel: line A's copy is cut three bytes into its fifth
  // message and line B's whole copy starts four cycles later. The channel has 256 reserved cells
  // and no cap. Packets 2 and 3 follow whole on both lines.
  task automatic run();
    int counts[$] = '{7, 3, 4};
    int lengths[$];
    int packet = 0;
    int index = 0;
    int sessions = 0;
    logic [31:0] drops;

    for (int line = 0; line < 2; line++)
      h.map_group(line, group_of(line), UdpBase + Channel, Channel, line);
    h.set_channel(Channel, Profile, h.ArbAb, Window, h.RecoverNone, 3, ReserveKib, CapKib);
    h.subscribe(Ring, Channel, 2, 0);
    h.wait_cycles(100);

    random_lengths(lengths, counts[0]);
    send(h.LineA, 1, lengths, 4);
    h.wait_cycles(CutLead);
    send(h.LineB, 1, lengths);
    h.wait_macs();
    h.wait_cycles(LineSpacing);
    for (int k = 1; k < counts.size(); k++) begin
      random_lengths(lengths, counts[k]);
      send(h.LineA, k + 1, lengths);
      h.wait_cycles(LineSpacing);
      send(h.LineB, k + 1, lengths);
      h.wait_macs();
      h.wait_cycles(LineSpacing);
    end
    r.wait_idle();

    // a SESSION record at packet 1, packet 1 whole from line B, then packets 2 and 3 whole
    foreach (tap.seen[i])
      if (tap.seen[i].channel == Channel) begin
        if (tap.seen[i].kind == KindSession) begin
          if (sessions > 0 || packet > 0 || tap.seen[i].position != 1)
            fail($sformatf("SESSION record at packet %0d", tap.seen[i].position));
          sessions++;
        end else if (tap.seen[i].kind == KindMessage) begin
          if (index == 0) packet++;
          if (packet > counts.size() || tap.seen[i].position != packet ||
            tap.seen[i].index != index || tap.seen[i].last != (index == counts[packet-1] - 1) ||
            (packet == 1 && tap.seen[i].line != LineB))
            fail($sformatf(
                 "message record %0d.%0d from line %s, expected %0d.%0d%s",
                 tap.seen[i].position,
                 tap.seen[i].index,
                 line_name(
                     tap.seen[i].line
                 ),
                 packet,
                 index,
                 packet == 1 ? " from line B" : ""
                 ));
          index = tap.seen[i].last ? 0 : index + 1;
        end else begin
          fail($sformatf(
               "record of kind %0d at %0d to %0d",
               tap.seen[i].kind,
               tap.seen[i].position,
               tap.seen[i].last_position
               ));
        end
      end
    $display("%0d SESSION records, %0d packets delivered whole", sessions,
             index == 0 ? packet : packet - 1);
    if (sessions != 1 || packet != counts.size() || index != 0)
      fail($sformatf(
           "%0d SESSION records and %0d of %0d packets delivered", sessions, packet, counts.size()
           ));

    // line B's copies of packets 2 and 3 are the only duplicates
    expect_counter(h.ChannelDupA, "DUP_A", 0);
    expect_counter(h.ChannelDupB, "DUP_B", 7);
    expect_counter(h.ChannelRefused, "REFUSED", 0);
    expect_counter(h.ChannelGaps, "GAPS", 0);
    expect_counter(h.ChannelLost, "LOST", 0);
    h.reg_read(h.ring_base(Ring) + h.RingDrops, drops);
    if (drops != 0) fail($sformatf("ring %0d DROPS %0d", Ring, drops));

    // the model runs up to the current cycle in the record check, so it must come first
    h.check_records(0);
    if (hfh_top_stat(
            Channel, StatDupB
        ) != 7 || hfh_top_stat(
            Channel, StatRefused
        ) != 0 || hfh_top_stat(
            Channel, StatGaps
        ) != 0)
      fail($sformatf(
           "the model predicts DUP_B %0d REFUSED %0d GAPS %0d",
           hfh_top_stat(
               Channel, StatDupB
           ),
           hfh_top_stat(
               Channel, StatRefused
           ),
           hfh_top_stat(
               Channel, StatGaps
           )
           ));
    h.check_stats(Channel);
  endtask

  initial
    if (h.selected("seq_second_copy_packet_start")) begin
      automatic int seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 200_000;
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

      run();

      for (int p = 0; p < 2; p++) h.check_port(p);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
