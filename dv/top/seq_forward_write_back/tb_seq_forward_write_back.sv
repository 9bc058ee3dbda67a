module tb_seq_forward_write_back;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 9;
  localparam int UdpBase = 36400;
  localparam int Window = 1000;
  localparam int Skews = 12;
  localparam int Packets = 4;
  localparam int PerPacket = 4;

  // line A on the first port of lane 0, and on the second port of lane 1
  localparam int LaneZero = 55;
  localparam int LaneOne = 56;

  localparam longint Session = 64'h4657_4442_0000_0001;

  hfh_tb_recov_lines #(
      .Profile(Profile),
      .Ring(Ring),
      .UdpBase(UdpBase),
      .GroupOctet(13)
  ) lines ();

  initial
    if (h.selected("seq_forward_write_back")) begin
      automatic longint next = 1;
      automatic longint total;

      lines.bring_up(400_000, 18);
      lines.set_up(LaneZero, 0, 1, h.ArbAb, Window);
      lines.set_up(LaneOne, 3, 2, h.ArbAb, Window);
      h.enable_ports(4'b1111);

      // Both lines carry the same packets back to back, the second copy trailing the first by
      // 0 to 11 cycles. The second copy of a position then reaches classification from one to
      // a few cycles after the first copy's write-back, for 24-byte and 64-byte messages.
      for (int length = 24; length <= 64; length += 40)
      for (int skew = 0; skew < Skews; skew++) begin
        h.wait_macs();
        h.mac[0].wire_free = (h.cycle + 20) * WireUnitsPerCycle;
        h.mac[1].wire_free = (h.cycle + 20 + skew) * WireUnitsPerCycle;
        h.mac[3].wire_free = (h.cycle + 20) * WireUnitsPerCycle;
        h.mac[2].wire_free = (h.cycle + 20 + skew) * WireUnitsPerCycle;
        for (int k = 0; k < Packets; k++) begin
          for (int line = 0; line < 2; line++) begin
            lines.send(LaneZero, line, Session, next, PerPacket, 0, 0, length);
            lines.send(LaneOne, line, Session, next, PerPacket, 0, 0, length);
          end
          next += PerPacket;
        end
      end
      h.wait_quiet();

      total = next - 1;
      h.check_records(1);
      h.check_stats(LaneZero);
      h.check_stats(LaneOne);
      lines.expect_model(LaneZero, StatMessages, "MESSAGES", total);
      lines.expect_model(LaneOne, StatMessages, "MESSAGES", total);
      if (hfh_top_stat(
              LaneZero, StatDupA
          ) + hfh_top_stat(
              LaneZero, StatDupB
          ) != total || hfh_top_stat(
              LaneOne, StatDupA
          ) + hfh_top_stat(
              LaneOne, StatDupB
          ) != total)
        fail("the model did not see one duplicate per position on each channel");
      lines.finish();
    end

endmodule
