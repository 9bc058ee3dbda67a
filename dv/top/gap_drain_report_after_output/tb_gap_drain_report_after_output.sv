module tb_gap_drain_report_after_output;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 12;
  localparam int UdpBase = 36800;
  localparam int Window = 100;
  localparam int Packets = 60;
  localparam int LostPacket = 2;
  localparam int WriteReadyPercent = 30;

  localparam int Channel = 59;

  localparam longint Session = 64'h5041_5553_0000_0001;

  int lags[4] = '{150, 300, 450, 600};

  hfh_tb_recov_lines #(
      .Profile(Profile),
      .Ring(Ring),
      .UdpBase(UdpBase),
      .GroupOctet(15)
  ) lines ();

  initial
    if (h.selected("gap_drain_report_after_output")) begin
      automatic longint next = 1;
      automatic longint total;

      lines.bring_up(800_000, 18);
      lines.set_up(Channel, 0, 1, h.ArbAb, Window);
      h.enable_ports(4'b0011);

      // The host takes W beats in three cycles of ten, about 19 bytes per cycle, below the
      // drain's record rate and above line A's live rate. The ring's queue then fills during
      // each drain, so the drain pauses with an item in its output register.
      h.host.w_ready_percent = WriteReadyPercent;
      foreach (lags[i]) begin
        h.wait_macs();
        lines.fill_behind(Channel, Session, next, Packets, LostPacket, lags[i], 12 * i);
        next += longint'(Packets) * 5;
      end
      h.wait_quiet();
      h.host.w_ready_percent = 100;

      total = next - 1;
      h.check_records(1);
      h.check_stats(Channel);
      lines.expect_model(Channel, StatMessages, "MESSAGES", total);
      lines.expect_model(Channel, StatLost, "LOST", 0);
      lines.finish();
    end

endmodule
