module tb_seq_session_lagging_line;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 8;
  localparam int UdpBase = 36200;
  localparam int Window = 1000;

  // line A leads on ports 0 and 1, line B leads on ports 2 and 3
  localparam int LeadA = 52;
  localparam int LeadB = 53;
  localparam int LastOnly = 54;

  localparam longint OldSession = 64'h4c41_4747_0000_0001;
  localparam longint NewSession = 64'h4c41_4747_0000_0002;

  int channels[3] = '{LeadA, LeadB, LastOnly};

  hfh_tb_recov_lines #(
      .Profile(Profile),
      .Ring(Ring),
      .UdpBase(UdpBase),
      .GroupOctet(12)
  ) lines ();

  initial
    if (h.selected("seq_session_lagging_line")) begin
      lines.bring_up(400_000, 16);
      lines.set_up(LeadA, 0, 1, h.ArbAb, Window);
      lines.set_up(LastOnly, 0, 1, h.ArbAb, Window);
      lines.set_up(LeadB, 2, 3, h.ArbAb, Window);
      h.enable_ports(4'b1111);

      // the lagging ports start well behind, so the leading line reaches the new id first
      h.mac[1].wire_free = (h.cycle + 1500) * WireUnitsPerCycle;
      h.mac[2].wire_free = (h.cycle + 1500) * WireUnitsPerCycle;

      // the leading line loses the last two packets of the old session
      lines.send_range(LeadA, h.LineA, OldSession, 1, 20);
      lines.send_range(LeadA, h.LineB, OldSession, 1, 30);
      lines.send_range(LeadB, h.LineB, OldSession, 1, 20);
      lines.send_range(LeadB, h.LineA, OldSession, 1, 30);

      // only the closing message is lost on the leading line
      lines.send_range(LastOnly, h.LineA, OldSession, 1, 14);
      lines.send_range(LastOnly, h.LineB, OldSession, 1, 15);

      lines.send_range(LeadA, h.LineA, NewSession, 1, 20);
      lines.send_range(LeadB, h.LineB, NewSession, 1, 20);
      lines.send_range(LastOnly, h.LineA, NewSession, 1, 10);
      lines.send_range(LeadA, h.LineB, NewSession, 1, 20);
      lines.send_range(LeadB, h.LineA, NewSession, 1, 20);
      lines.send_range(LastOnly, h.LineB, NewSession, 1, 10);
      h.wait_quiet();

      h.check_records(1);
      foreach (channels[i]) begin
        h.check_stats(channels[i]);
        lines.expect_epoch(channels[i], 2);
        lines.expect_model(channels[i], StatStale, "STALE", 0);
        lines.expect_model(channels[i], StatLost, "LOST", 0);
      end
      lines.expect_model(LeadA, StatMessages, "MESSAGES", 50);
      lines.expect_model(LeadB, StatMessages, "MESSAGES", 50);
      lines.expect_model(LastOnly, StatMessages, "MESSAGES", 25);
      lines.finish();
    end

endmodule
