module tb_seq_corrupted_session_frame;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 7;
  localparam int UdpBase = 36000;
  localparam int Window = 1000;

  // channels, one per case
  localparam int Unsynced = 48;
  localparam int Synced = 49;
  localparam int SingleLine = 50;

  localparam longint TrueSession = 64'h434f_5252_0000_0001;
  localparam longint FalseSession = 64'h434f_5252_0400_0001;

  int channels[3] = '{Unsynced, Synced, SingleLine};

  hfh_tb_recov_lines #(
      .Profile(Profile),
      .Ring(Ring),
      .UdpBase(UdpBase),
      .GroupOctet(11)
  ) lines ();

  initial
    if (h.selected("seq_corrupted_session_frame")) begin
      automatic logic [31:0] errors_before[Ports];
      automatic logic [31:0] errors_after;

      lines.bring_up(400_000, 16);
      lines.set_up(Unsynced, 0, 1, h.ArbAb, Window);
      lines.set_up(Synced, 2, 3, h.ArbAb, Window);
      lines.set_up(SingleLine, 2, 3, h.ArbAOnly, Window);
      h.enable_ports(4'b1111);
      for (int p = 0; p < Ports; p++)
      h.reg_read(h.port_base(p) + h.PortDropMacError, errors_before[p]);

      // The first packet of the channel carries a bit error in its session id. Its first
      // messages leave hfh_frame before the MAC flags the frame at its last beat.
      lines.send(Unsynced, h.LineA, FalseSession, 1, 8, 160, 1);
      h.wait_macs();
      h.wait_cycles(200);
      lines.send_range(Unsynced, h.LineA, TrueSession, 1, 20);
      lines.send_range(Unsynced, h.LineB, TrueSession, 1, 20);

      // a synchronized channel sees the false id as a new session in mid-stream
      lines.send_range(Synced, h.LineA, TrueSession, 1, 20);
      lines.send_range(Synced, h.LineB, TrueSession, 1, 20);
      h.wait_macs();
      lines.send(Synced, h.LineA, FalseSession, 21, 8, 160, 1);
      lines.send_range(Synced, h.LineB, TrueSession, 21, 28);
      lines.send_range(Synced, h.LineA, TrueSession, 29, 40);
      lines.send_range(Synced, h.LineB, TrueSession, 29, 40);

      // in A_ONLY mode the change would start at once, without a hold
      lines.send_range(SingleLine, h.LineA, TrueSession, 1, 10);
      h.wait_macs();
      lines.send(SingleLine, h.LineA, FalseSession, 11, 8, 160, 1);
      h.wait_macs();
      lines.send_range(SingleLine, h.LineA, TrueSession, 11, 30);
      h.wait_quiet();

      h.check_records(1);
      foreach (channels[i]) begin
        h.check_stats(channels[i]);
        lines.expect_epoch(channels[i], 1);
      end
      lines.expect_model(Unsynced, StatMessages, "MESSAGES", 20);
      lines.expect_model(Synced, StatMessages, "MESSAGES", 40);
      lines.expect_model(SingleLine, StatMessages, "MESSAGES", 30);
      lines.expect_model(Unsynced, StatLost, "LOST", 0);
      lines.expect_model(Synced, StatLost, "LOST", 0);
      lines.expect_model(SingleLine, StatLost, "LOST", 0);

      // each corrupted frame counted once as a MAC error on its port
      h.reg_read(h.port_base(0) + h.PortDropMacError, errors_after);
      if (errors_after - errors_before[0] != 1)
        fail($sformatf("port 0 counted %0d MAC errors, expected 1", errors_after - errors_before[0]
             ));
      h.reg_read(h.port_base(2) + h.PortDropMacError, errors_after);
      if (errors_after - errors_before[2] != 2)
        fail($sformatf("port 2 counted %0d MAC errors, expected 2", errors_after - errors_before[2]
             ));
      lines.finish();
    end

endmodule
