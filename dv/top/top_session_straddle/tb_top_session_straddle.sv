module tb_top_session_straddle;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 13;
  localparam int UdpBase = 36400;
  localparam int Window = 8;
  localparam int Tick = 320;

  // channels, one per case
  localparam int NewerOnB = 56;
  localparam int NewerOnA = 57;
  localparam int OlderFirst = 58;

  localparam longint Older = 64'h5354_5244_0000_0001;
  localparam longint Newer = 64'h5354_5244_0000_0002;

  int channels[3] = '{NewerOnB, NewerOnA, OlderFirst};

  hfh_tb_recov_lines #(
      .Profile(Profile),
      .Ring(Ring),
      .UdpBase(UdpBase),
      .GroupOctet(13)
  ) lines ();

  function automatic int other(input int line);
    return line == h.LineA ? h.LineB : h.LineA;
  endfunction

  // The leading line synchronizes the channel on the newer id while the lagging line still
  // sends the older id and a heartbeat of it. The older id must start no hold, so the newer
  // packets that follow the hold window are delivered.
  task automatic newer_first(input int channel, input int leading);
    int lagging = other(leading);
    lines.send_range(channel, leading, Newer, 1, 10);
    h.wait_macs();
    h.wait_cycles(300);
    lines.send_range(channel, lagging, Older, 41, 45);
    lines.send(channel, lagging, Older, 46, 0);
    h.wait_macs();
    h.wait_cycles((Window + 4) * Tick);
    lines.send_range(channel, leading, Newer, 11, 15);
    h.wait_macs();
    h.wait_cycles(300);

    // the lagging line joins the newer session, then both lines carry it
    lines.send_range(channel, lagging, Newer, 1, 15);
    h.wait_macs();
    lines.send_range(channel, h.LineA, Newer, 16, 25);
    lines.send_range(channel, h.LineB, Newer, 16, 25);
    h.wait_macs();
  endtask

  initial
    if (h.selected("top_session_straddle")) begin
      lines.bring_up(400_000, 16);
      lines.set_up(NewerOnB, 0, 1, h.ArbAb, Window);
      lines.set_up(NewerOnA, 2, 3, h.ArbAb, Window);
      lines.set_up(OlderFirst, 0, 1, h.ArbAb, Window);
      h.enable_ports(4'b1111);

      newer_first(NewerOnB, h.LineB);
      newer_first(NewerOnA, h.LineA);

      // Line A synchronizes on the older id, and line B, which has not carried it, sends the
      // newer id first. B's packets are stale until A starts the change, and B's next packet
      // of the newer id then ends the hold.
      lines.send_range(OlderFirst, h.LineA, Older, 1, 10);
      h.wait_macs();
      h.wait_cycles(300);
      lines.send_range(OlderFirst, h.LineB, Newer, 1, 10);
      h.wait_macs();
      h.wait_cycles(300);
      lines.send_range(OlderFirst, h.LineA, Newer, 1, 15);
      h.wait_macs();
      lines.send_range(OlderFirst, h.LineB, Newer, 11, 20);
      lines.send_range(OlderFirst, h.LineA, Newer, 16, 20);
      h.wait_quiet();

      h.check_records(1);
      foreach (channels[i]) h.check_stats(channels[i]);
      lines.expect_epoch(NewerOnB, 1);
      lines.expect_epoch(NewerOnA, 1);
      lines.expect_model(NewerOnB, StatStale, "STALE", 5);
      lines.expect_model(NewerOnA, StatStale, "STALE", 5);
      lines.expect_model(NewerOnB, StatMessages, "MESSAGES", 25);
      lines.expect_model(NewerOnA, StatMessages, "MESSAGES", 25);
      lines.expect_epoch(OlderFirst, 2);
      lines.expect_model(OlderFirst, StatStale, "STALE", 10);
      lines.expect_model(OlderFirst, StatMessages, "MESSAGES", 30);
      foreach (channels[i]) lines.expect_model(channels[i], StatLost, "LOST", 0);
      lines.finish();
    end

endmodule
