module tb_seq_second_copy_above_cap;
  import hfh_tb_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 10;
  localparam int Tick = 256;
  localparam int Window = 40;
  localparam int LineSpacing = 60;
  localparam int CutLead = 4;
  localparam int ShortBytes = 5;
  localparam int Channel = 50;
  localparam string What = "above the cap";

  hfh_tb_two_lines #(
      .Profile         (Profile),
      .Ring            (Ring),
      .UdpBase         (37000),
      .GroupOctet      (26),
      .Session         (64'h4341_5043_454c_0000),
      .SessionByChannel(0),
      .Window          (Window),
      .LineSpacing     (LineSpacing)
  ) lines ();

  // Positions 1 to 8 on both lines and 9 to 16 lost on both, so 17 to 56 wait behind the gap in
  // 40 cells, far above the cap of 16. Line A's copy of 57 to 64 ends five bytes short with a MAC
  // error and line B's whole copy starts four cycles later, then 65 to 72 follow on both lines.
  task automatic run();
    logic [31:0] cells;

    lines.set_up(Channel, h.RecoverNone, 1, 16, 1);

    for (longint s = 1; s <= 72; s++) lines.length_of[s] = $urandom_range(24, 60);
    h.wait_cycles(100);

    lines.send_both(Channel, 1, 8, LineSpacing);
    for (longint s = 17; s <= 56; s += 8) lines.send_both(Channel, s, 8, LineSpacing);
    h.wait_cycles(100);
    h.reg_read(h.channel_base(Channel) + h.ChannelCellsUsed, cells);
    $display("CELLS_USED %0d behind the gap", cells);
    if (cells != 40) fail($sformatf("CELLS_USED %0d behind the gap, expected 40", cells));

    lines.send_both(Channel, 57, 8, CutLead, ShortBytes);
    lines.send_both(Channel, 65, 8, LineSpacing);
    h.wait_cycles((Window + 2) * Tick);
    lines.r.wait_idle();

    // GAP [9, 16] alone, then every position once, 57 to 64 from line B
    lines.expect_positions(Channel, 72, 9, 16, 1, 57, 64, What);

    // line B's copies of every position but 57 to 64 are the only duplicates
    lines.expect_counters(Channel, 0, 56, 0, 1, 1, What);
    lines.expect_no_drops(What);

    h.check_records(0);
    lines.expect_model(Channel, StatDupB, "DUP_B", 56, What);
    lines.expect_model(Channel, StatRefused, "REFUSED", 0, What);
    lines.expect_model(Channel, StatLost, "LOST", 1, What);
    h.check_stats(Channel);
  endtask

  initial
    if (h.selected("seq_second_copy_above_cap")) begin
      lines.start(200_000);
      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16);
      h.enable_ports(4'b0011);

      run();

      lines.expect_mac_errors(1);
      lines.finish();
    end

endmodule
