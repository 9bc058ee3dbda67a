module tb_seq_cut_copy_channel_start;
  import hfh_tb_pkg::*;

  localparam int Profile = 3;
  localparam int Ring = 8;
  localparam int RingSizeLog2 = 20;
  localparam int Packets = 150;
  localparam int MaxLead = 30;
  localparam int CutPercent = 25;

  // three packets on channel 46, the random run on channel 47
  localparam int Fixed = 46;
  localparam int Random = 47;

  hfh_tb_two_lines #(
      .Profile   (Profile),
      .Ring      (Ring),
      .UdpBase   (36800),
      .GroupOctet(24),
      .Session   (64'h5354_4152_5443_0000)
  ) lines ();

  // no gap, refusal, loss or ring drop, and the counters as the model gives them
  task automatic expect_clean(input int channel, input longint dup_b, input string what);
    lines.expect_counters(channel, 0, dup_b, 0, 0, 0, what);
    lines.expect_no_drops(what);
    h.check_records(0);
    lines.expect_model(channel, StatRefused, "REFUSED", 0, what);
    lines.expect_model(channel, StatGaps, "GAPS", 0, what);
    lines.expect_model(channel, StatLost, "LOST", 0, what);
    h.check_stats(channel);
  endtask

  // Line A cuts a quarter of its copies, its first one always, and line B brings each packet
  // whole up to 30 cycles after line A's copy starts.
  task automatic random_run();
    int counts[$];
    bit from_b[$];
    int cuts = 0;
    lines.set_up(Random, h.RecoverNone, 3, 16, 128);
    h.wait_cycles(100);
    for (int k = 0; k < Packets; k++) begin
      int lengths  [$];
      int cut = -1;
      lines.random_lengths(lengths, $urandom_range(1, 8));
      if (k == 0 || $urandom_range(99) < CutPercent) begin
        cut = $urandom_range(lengths.size() - 1);
        cuts++;
      end
      counts.push_back(lengths.size());
      from_b.push_back(k == 0);
      lines.send_packet(Random, h.LineA, k + 1, lengths, cut);
      h.wait_cycles($urandom_range(MaxLead));
      lines.send_packet(Random, h.LineB, k + 1, lengths);
      h.wait_macs();
      h.wait_cycles($urandom_range(20, 200));
    end
    lines.r.wait_idle();
    $display("random run: %0d packets, %0d cut on line A", Packets, cuts);
    lines.expect_packets(Random, counts, from_b, "random run");
    expect_clean(Random, -1, "random run");
  endtask

  initial
    if (h.selected("seq_cut_copy_channel_start")) begin
      lines.start(400_000);
      h.set_profile(Profile, 20, 0, 10, 10, 8, 1, 18, 2, 1, 0, 2, 1, 2, 1, 1);
      h.set_ring(Ring, RingSizeLog2);
      h.enable_ports(4'b0011);

      lines.set_up(Fixed, h.RecoverNone, 3, 16, 128);
      lines.first_packet_cut(Fixed, "first packet cut on line A");
      expect_clean(Fixed, 7, "first packet cut on line A");
      random_run();

      lines.finish();
    end

endmodule
