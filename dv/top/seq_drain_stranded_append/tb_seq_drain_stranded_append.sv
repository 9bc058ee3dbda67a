module tb_seq_drain_stranded_append;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 11;
  localparam int UdpBase = 36600;
  localparam int Window = 100;
  localparam int Packets = 60;
  localparam int LostPacket = 2;

  localparam int LaneZero = 57;
  localparam int LaneOne = 58;

  localparam longint Session = 64'h5354_524e_0000_0001;

  int lags[4] = '{100, 250, 400, 550};

  hfh_tb_recov_lines #(
      .Profile(Profile),
      .Ring(Ring),
      .UdpBase(UdpBase),
      .GroupOctet(14)
  ) lines ();

  initial
    if (h.selected("seq_drain_stranded_append")) begin
      automatic longint next = 1;
      automatic longint lost = 0;
      automatic longint total;

      lines.bring_up(600_000, 18);
      lines.set_up(LaneZero, 0, 1, h.ArbAb, Window);
      lines.set_up(LaneOne, 2, 3, h.ArbAb, Window);
      h.enable_ports(4'b1111);

      // Each round ends a drain at another point of line A's stream: the lag sets how long the
      // held run grows, and the packet size and idle bytes where A's next message falls.
      for (int per_packet = 1; per_packet <= 5; per_packet += 2)
      foreach (lags[i]) begin
        automatic int idle = 8 * i;
        h.wait_macs();
        lines.fill_behind(LaneZero, Session, next, Packets, LostPacket, lags[i], idle, per_packet);
        lines.fill_behind(LaneOne, Session, next, Packets, LostPacket + 1, lags[i] + 37, idle,
                          per_packet);
        next += longint'(Packets) * per_packet;
        lost += per_packet;
      end
      h.wait_quiet();

      total = next - 1;
      h.check_records(1);
      h.check_stats(LaneZero);
      h.check_stats(LaneOne);
      lines.expect_model(LaneZero, StatMessages, "MESSAGES", total);
      lines.expect_model(LaneOne, StatMessages, "MESSAGES", total);
      lines.expect_model(LaneZero, StatLost, "LOST", 0);
      lines.expect_model(LaneOne, StatLost, "LOST", 0);
      if (hfh_top_stat(
              LaneZero, StatDupA
          ) + hfh_top_stat(
              LaneZero, StatDupB
          ) != total - lost || hfh_top_stat(
              LaneOne, StatDupA
          ) + hfh_top_stat(
              LaneOne, StatDupB
          ) != total - lost)
        fail("the model did not see one duplicate per position sent on both lines");
      lines.finish();
    end

endmodule
