module tb_seq_second_copy_packet_start;
  import hfh_tb_pkg::*;

  localparam int Profile = 3;
  localparam int Ring = 11;
  localparam int Channel = 51;
  localparam string What = "packet start";

  hfh_tb_two_lines #(
      .Profile         (Profile),
      .Ring            (Ring),
      .UdpBase         (37100),
      .GroupOctet      (27),
      .Session         (64'h5053_5441_5254_0000),
      .SessionByChannel(0)
  ) lines ();

  initial
    if (h.selected("seq_second_copy_packet_start")) begin
      lines.start(200_000);
      h.set_profile(Profile, 20, 0, 10, 10, 8, 1, 18, 2, 1, 0, 2, 1, 2, 1, 1);
      h.set_ring(Ring, 20);
      h.enable_ports(4'b0011);

      // the channel has 256 reserved cells and no cap
      lines.set_up(Channel, h.RecoverNone, 3, 16, 0);
      lines.first_packet_cut(Channel, What);

      // line B's copies of packets 2 and 3 are the only duplicates
      lines.expect_counters(Channel, 0, 7, 0, 0, 0, What);
      lines.expect_no_drops(What);
      h.check_records(0);
      lines.expect_model(Channel, StatDupB, "DUP_B", 7, What);
      lines.expect_model(Channel, StatRefused, "REFUSED", 0, What);
      lines.expect_model(Channel, StatGaps, "GAPS", 0, What);
      h.check_stats(Channel);

      lines.finish();
    end

endmodule
