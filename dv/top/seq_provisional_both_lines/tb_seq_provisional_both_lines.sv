module tb_seq_provisional_both_lines;
  import hfh_tb_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 4;
  localparam int UdpBase = 36400;
  localparam int ReserveKib = 4;
  localparam int Packets = 6;
  localparam int PerPacket = 60;
  localparam int Spacing = 1500;

  hfh_tb_two_lines #(
      .Profile   (Profile),
      .Ring      (Ring),
      .UdpBase   (UdpBase),
      .GroupOctet(20),
      .Session   (64'h4254_484c_494e_0000),
      .Answer    (1)
  ) lines ();

  // six packets of sixty one-cell messages, each on both ports from the same cycle
  task automatic run(input int channel, input int recovery, input string what);
    longint start;
    logic [31:0] refused;
    logic [31:0] lost;
    longint next = 1;
    int gaps = 0;
    int requests = lines.r.server.requests.size();

    lines.set_up(channel, recovery, 3, ReserveKib, 0);
    void'(lines.r.feed.open_session(channel, lines.session_of(channel), 16'h0));

    lines.length_of.delete();
    for (longint s = 1; s <= Packets * PerPacket; s++) lines.length_of[s] = $urandom_range(24, 64);
    h.wait_cycles(100);
    start = h.cycle;
    for (int k = 0; k < Packets; k++) begin
      longint first = 1 + longint'(k) * PerPacket;
      int frame_a = lines.build(
          channel, h.LineA, 0, first, PerPacket, lines.group_of(channel, 0), UdpBase + channel
      );
      int frame_b = lines.build(
          channel, h.LineB, 1, first, PerPacket, lines.group_of(channel, 1), UdpBase + channel
      );
      while (h.cycle < start + longint'(k) * Spacing) @(posedge h.clk);
      if (!h.mac[0].idle() || !h.mac[1].idle())
        fail($sformatf("%s: packet %0d found a port still busy", what, k));
      h.mac[0].push(frame_a);
      h.mac[1].push(frame_b);
    end
    lines.r.wait_idle();

    // the outcome the rule gives, read from the ring
    foreach (lines.tap.seen[i])
      if (lines.tap.seen[i].channel == channel) begin
        if (lines.tap.seen[i].kind == KindGap) begin
          $display("%s: GAP record [%0d, %0d]", what, lines.tap.seen[i].position,
                   lines.tap.seen[i].last_position);
          gaps++;
        end else if (lines.tap.seen[i].kind == KindMessage) begin
          if (lines.tap.seen[i].position != next)
            fail($sformatf(
                 "%s: message record at %0d, expected %0d", what, lines.tap.seen[i].position, next
                 ));
          next++;
        end
      end
    h.reg_read(h.channel_base(channel) + h.ChannelRefused, refused);
    h.reg_read(h.channel_base(channel) + h.ChannelLost, lost);
    $display("%s: %0d message records, %0d GAP records, REFUSED %0d LOST %0d, %0d requests", what,
             next - 1, gaps, refused, lost, lines.r.server.requests.size() - requests);
    if (gaps != 0) fail($sformatf("%s: %0d GAP records", what, gaps));
    if (next != Packets * PerPacket + 1)
      fail(
          $sformatf(
          "%s: positions 1 to %0d delivered, expected 1 to %0d", what, next - 1, Packets * PerPacket
          ));
    if (refused != 0 || lost != 0) fail($sformatf("%s: REFUSED %0d LOST %0d", what, refused, lost));
    if (lines.r.server.requests.size() != requests)
      fail($sformatf("%s: %0d request records", what, lines.r.server.requests.size() - requests));

    h.check_records(0);
    lines.expect_model(channel, StatMessages, "MESSAGES", Packets * PerPacket, what);
    lines.expect_model(channel, StatRefused, "REFUSED", 0, what);
    lines.expect_model(channel, StatGaps, "GAPS", 0, what);
    lines.expect_model(channel, StatLost, "LOST", 0, what);
    h.check_stats(channel);
  endtask

  initial
    if (h.selected("seq_provisional_both_lines")) begin
      lines.start(400_000);
      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16);
      lines.r.request_ring();
      h.enable_ports(4'b0011);

      run(20, h.RecoverNone, "recovery NONE");
      run(21, h.RecoverRequest, "recovery REQUEST");

      lines.finish();
    end

endmodule
