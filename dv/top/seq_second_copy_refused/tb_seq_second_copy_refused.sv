module tb_seq_second_copy_refused;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 12;
  localparam int UdpBase = 37200;
  localparam int Window = 2;
  localparam int LineSpacing = 300;
  localparam int CutLead = 9;
  localparam int ShortBytes = 5;
  localparam int Messages = 16;
  localparam int ReserveCells = 24;
  localparam longint Session = 64'h5245_4655_5345_0000;

  // 24-byte messages on channel 52, 64-byte messages on channel 53
  localparam int Short = 52;
  localparam int Long = 53;

  hfh_tb_two_lines #(
      .Profile   (Profile),
      .Ring      (Ring),
      .UdpBase   (UdpBase),
      .GroupOctet(28),
      .Session   (Session),
      .Window    (Window)
  ) lines ();

  // the reservation in cells, which set_channel cannot give in whole KiB
  task automatic set_up(input int channel);
    int base = h.channel_base(channel);
    for (int line = 0; line < 2; line++)
      h.map_group(line, lines.group_of(channel, line), UdpBase + channel, channel, line);
    h.reg_write(base + h.ChannelControl,
                1 | (Profile << 4) | (h.ArbAb << 8) | (h.RecoverNone << 12));
    h.reg_write(base + h.ChannelGapWindow, Window);
    h.reg_write(base + h.ChannelLineTimeout, 0);
    h.reg_write(base + h.ChannelRequestTimeout, 100);
    h.reg_write(base + h.ChannelRetries, 1);
    h.reg_write(base + h.ChannelReserve, ReserveCells);
    h.reg_write(base + h.ChannelCap, 0);
    h.commit_channel(channel);
    hfh_top_channel(channel, 1, Profile, h.ArbAb, h.RecoverNone, Window, 0, ReserveCells, 0);
    h.subscribe(Ring, channel, 2, 0);
  endtask

  // Positions 1 to 16 and 49 to 64 on both lines, 17 to 32 lost on both. Line A's copy of 33 to
  // 48 ends five bytes short with a MAC error and line B's whole copy starts nine cycles later.
  // A second copy from line B is held only where its cell and the rest of line A's packet fit in
  // the 24 reserved cells. With 24-byte messages the flit bound is 23, so line B holds 33 and its
  // packet is refused from 34 on. With 64-byte messages the bound is 33, so every second copy is
  // a duplicate and the lost range reaches into 33 to 48.
  //
  // The lead puts line A's abort three cycles from the ends of line B's copies of 46 and 47. The
  // model orders an abort and a message of the other port by their cycles alone, while the block
  // can turn them around when they are a cycle apart or less.
  task automatic run(input int channel, input int shortest, input int longest,
                     input string want_gaps, input int want_refused, input string what);
    int gaps = 0;
    int sessions = 0;
    longint next = 1;
    string lost = "";
    bit cut_lost = 0;

    set_up(channel);
    lines.length_of.delete();
    for (longint s = 1; s <= 64; s++) lines.length_of[s] = $urandom_range(shortest, longest);
    h.wait_cycles(100);

    lines.send_both(channel, 1, Messages, LineSpacing);
    lines.send_both(channel, 33, Messages, CutLead, ShortBytes);
    lines.send_both(channel, 49, Messages, LineSpacing);
    lines.r.wait_idle();

    // records in position order, with GAP records where the model finds the positions lost
    foreach (lines.tap.seen[i])
      if (lines.tap.seen[i].channel == channel) begin
        case (lines.tap.seen[i].kind)
          KindSession: sessions++;
          KindGap: begin
            if (lines.tap.seen[i].position != next)
              fail($sformatf(
                   "%s: GAP record [%0d, %0d] after position %0d",
                   what,
                   lines.tap.seen[i].position,
                   lines.tap.seen[i].last_position,
                   next - 1
                   ));
            if (lines.tap.seen[i].position <= 48 && lines.tap.seen[i].last_position >= 33)
              cut_lost = 1;
            lost = {
              lost,
              $sformatf(" [%0d, %0d]", lines.tap.seen[i].position, lines.tap.seen[i].last_position)
            };
            gaps++;
            next = lines.tap.seen[i].last_position + 1;
          end
          KindMessage: begin
            if (lines.tap.seen[i].position != next)
              fail($sformatf(
                   "%s: message record at %0d from line %s, expected %0d",
                   what,
                   lines.tap.seen[i].position,
                   lines.line_name(
                       lines.tap.seen[i].line
                   ),
                   next
                   ));
            next++;
          end
          default: fail($sformatf("%s: record of kind %0d", what, lines.tap.seen[i].kind));
        endcase
      end
    $display("%s: up to position %0d, GAP records%s", what, next - 1, lost);
    if (want_gaps != "" && lost != want_gaps)
      fail($sformatf("%s: GAP records%s, expected%s", what, lost, want_gaps));
    if (!cut_lost) fail($sformatf("%s: no GAP record covers part of 33 to 48", what));
    if (sessions != 1 || next != 65 || gaps == 0)
      fail($sformatf(
           "%s: %0d SESSION records, %0d GAP records, positions up to %0d",
           what,
           sessions,
           gaps,
           next - 1
           ));
    if (want_refused >= 0) begin
      logic [31:0] refused;
      h.reg_read(h.channel_base(channel) + h.ChannelRefused, refused);
      if (refused != 32'(want_refused))
        fail($sformatf("%s: REFUSED %0d, expected %0d", what, refused, want_refused));
    end
    lines.expect_no_drops(what);

    // the model runs up to the current cycle in the record check, so it must come first
    h.check_records(0);
    $display("%s: the model has DUP_B %0d REFUSED %0d GAPS %0d LOST %0d", what, hfh_top_stat(
             channel, StatDupB), hfh_top_stat(channel, StatRefused), hfh_top_stat(channel, StatGaps
             ), hfh_top_stat(channel, StatLost));
    h.check_stats(channel);
  endtask

  initial
    if (h.selected("seq_second_copy_refused")) begin
      lines.start(200_000);
      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16);
      h.enable_ports(4'b0011);

      run(Short, 24, 24, " [17, 32] [34, 48]", 15, "24-byte messages");
      run(Long, 64, 64, "", 0, "64-byte messages");

      lines.finish();
    end

endmodule
