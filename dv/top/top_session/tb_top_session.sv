module tb_top_session;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 5;
  localparam int UdpBase = 35000;
  localparam int GapWindow = 1000;
  localparam int Length = 40;
  localparam int Idle = 160;

  // channels, one per case
  localparam int Lagging = 40;
  localparam int GapOpen = 41;
  localparam int SingleLine = 42;
  localparam int Leading = 43;

  localparam longint OldSession = 64'h5345_5353_0000_0001;
  localparam longint NewSession = 64'h5345_5353_0000_0002;

  int channels[4] = '{Lagging, GapOpen, SingleLine, Leading};

  hfh_tb_recov_lines #(
      .Profile(Profile),
      .Ring(Ring),
      .UdpBase(UdpBase),
      .GroupOctet(7),
      .Length(Length),
      .Idle(Idle)
  ) lines ();

  initial
    if (h.selected("top_session")) begin
      lines.bring_up(400_000, 16);
      lines.set_up(Lagging, 0, 1, h.ArbAb, GapWindow);
      lines.set_up(SingleLine, 0, 1, h.ArbAOnly, GapWindow);
      lines.set_up(GapOpen, 2, 3, h.ArbAb, GapWindow);
      lines.set_up(Leading, 3, 2, h.ArbAb, GapWindow);
      h.enable_ports(4'b1111);

      // ports 1 and 3 start behind ports 0 and 2
      h.mac[1].wire_free = (h.cycle + 1200) * WireUnitsPerCycle;
      h.mac[3].wire_free = (h.cycle + 400) * WireUnitsPerCycle;

      // the old session on both lines, line A loses its last two packets of it
      lines.send_range(Lagging, h.LineA, OldSession, 1, 40);
      lines.send_range(Lagging, h.LineB, OldSession, 1, 50);
      lines.send_range(SingleLine, h.LineA, OldSession, 1, 10);
      lines.send_range(SingleLine, h.LineA, OldSession, 14, 20);

      // 21 to 23 lost on both lines, so a gap is open at the change
      lines.send_range(GapOpen, h.LineA, OldSession, 1, 20);
      lines.send_range(GapOpen, h.LineA, OldSession, 24, 30);
      lines.send_range(GapOpen, h.LineB, OldSession, 1, 20);
      lines.send_range(GapOpen, h.LineB, OldSession, 24, 30);

      // line A of this channel sits on the lagging port, so line B leads the change
      lines.send_range(Leading, h.LineB, OldSession, 1, 30);
      lines.send_range(Leading, h.LineA, OldSession, 1, 30);

      // the new session, on the leading line first
      lines.send_range(Lagging, h.LineA, NewSession, 1, 30);
      lines.send_range(Lagging, h.LineB, NewSession, 1, 30);
      lines.send_range(SingleLine, h.LineA, NewSession, 1, 15);
      lines.send_range(GapOpen, h.LineA, NewSession, 1, 20);
      lines.send_range(GapOpen, h.LineB, NewSession, 1, 20);
      lines.send_range(Leading, h.LineB, NewSession, 1, 25);
      lines.send_range(Leading, h.LineA, NewSession, 1, 25);
      h.wait_macs();
      h.wait_cycles(2000);

      // a late copy of the old session on each line is stale
      lines.send(Lagging, h.LineB, OldSession, 51, 2);
      lines.send(Leading, h.LineA, OldSession, 31, 2);
      lines.send_range(Lagging, h.LineA, NewSession, 31, 40);
      lines.send_range(Lagging, h.LineB, NewSession, 31, 40);
      h.wait_quiet();

      h.check_records(1);
      foreach (channels[i]) begin
        h.check_stats(channels[i]);
        if (hfh_top_epoch(channels[i]) != 2)
          fail($sformatf(
               "the model left channel %0d at epoch %0d", channels[i], hfh_top_epoch(channels[i])));
      end
      lines.expect_model(Lagging, StatStale, "STALE", 2);
      lines.expect_model(Leading, StatStale, "STALE", 2);
      lines.expect_model(GapOpen, StatLost, "LOST", 1);
      lines.expect_model(SingleLine, StatLost, "LOST", 1);
      lines.expect_model(Lagging, StatMessages, "MESSAGES", 90);
      lines.finish();
    end

endmodule
