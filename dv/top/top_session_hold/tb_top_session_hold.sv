module tb_top_session_hold;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 6;
  localparam int UdpBase = 38000;
  localparam int Length = 40;
  localparam int Idle = 160;

  localparam int Timed = 44;
  localparam int LongHold = 45;
  localparam int Neighbour = 46;
  localparam int HeartbeatEnd = 47;

  localparam int ShortWindow = 8;
  localparam int LongWindow = 1000;
  localparam int LagCycles = 6000;

  localparam longint OldSession = 64'h484f_4c44_0000_0001;
  localparam longint NewSession = 64'h484f_4c44_0000_0002;

  int channels[4] = '{Timed, LongHold, Neighbour, HeartbeatEnd};

  hfh_tb_recov_lines #(
      .Profile(Profile),
      .Ring(Ring),
      .UdpBase(UdpBase),
      .GroupOctet(10),
      .Length(Length),
      .Idle(Idle)
  ) lines ();

  initial
    if (h.selected("top_session_hold")) begin
      lines.bring_up(400_000, 16);
      lines.set_up(Timed, 0, 1, h.ArbAb, ShortWindow);
      lines.set_up(HeartbeatEnd, 0, 1, h.ArbAb, LongWindow);
      lines.set_up(LongHold, 2, 3, h.ArbAb, LongWindow);
      lines.set_up(Neighbour, 2, 3, h.ArbAOnly, LongWindow);
      h.enable_ports(4'b1111);

      // the old session on both lines of every channel
      lines.send_range(Timed, h.LineA, OldSession, 1, 20);
      lines.send_range(Timed, h.LineB, OldSession, 1, 20);
      lines.send_range(HeartbeatEnd, h.LineA, OldSession, 1, 10);
      lines.send_range(HeartbeatEnd, h.LineB, OldSession, 1, 10);
      h.wait_macs();

      // the window ends the hold of a channel whose line B stays silent
      lines.send_range(Timed, h.LineA, NewSession, 1, 10);

      // a heartbeat of the new id on line B ends the hold
      lines.send_range(HeartbeatEnd, h.LineA, NewSession, 1, 10);
      h.wait_macs();
      h.wait_cycles(400);
      lines.send(HeartbeatEnd, h.LineB, NewSession, 11, 0);

      // a hold of several thousand cycles while another channel keeps its port busy
      h.mac[3].wire_free = (h.cycle + LagCycles) * WireUnitsPerCycle;
      lines.send_range(LongHold, h.LineA, OldSession, 1, 100);
      lines.send_range(LongHold, h.LineB, OldSession, 1, 100);
      lines.send_range(LongHold, h.LineA, NewSession, 1, 50);
      for (longint s = 1; s <= 400; s += 5) lines.send(Neighbour, h.LineA, OldSession, s, 5);
      lines.send_range(LongHold, h.LineA, NewSession, 51, 150);
      lines.send_range(LongHold, h.LineB, NewSession, 1, 150);
      h.wait_macs();
      h.wait_cycles((ShortWindow + 2) * 320);

      // both lines on the new session, and a late old copy is stale
      lines.send_range(Timed, h.LineA, NewSession, 11, 15);
      lines.send_range(Timed, h.LineB, NewSession, 11, 15);
      lines.send(Timed, h.LineB, OldSession, 21, 1);
      h.wait_quiet();

      h.check_records(1);
      foreach (channels[i]) begin
        h.check_stats(channels[i]);
        $display("channel %0d: messages %0d stale %0d epoch %0d", channels[i], hfh_top_stat(
                 channels[i], StatMessages), hfh_top_stat(channels[i], StatStale), hfh_top_epoch(
                 channels[i]));
      end
      if (hfh_top_epoch(
              Timed
          ) != 2 || hfh_top_epoch(
              LongHold
          ) != 2 || hfh_top_epoch(
              HeartbeatEnd
          ) != 2)
        fail("the model did not change the session of every channel");
      if (hfh_top_stat(Neighbour, StatMessages) != 400)
        fail("the model lost messages of the channel beside the hold");
      lines.finish();
    end

endmodule
