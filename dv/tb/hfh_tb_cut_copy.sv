module hfh_tb_cut_copy #(
    parameter string Name = "",
    parameter int Ring = 0,
    parameter int UdpBase = 0,
    parameter int GroupOctet = 0,
    parameter longint Session = 0,
    parameter int NoRecovery = 0,
    parameter int Requested = 0,
    parameter int ReserveKib = 16,
    parameter int CapKib = 128
);
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Profile = 2;
  localparam int LineSpacing = 300;
  localparam int CutLead = 4;
  localparam int ShortBytes = 5;

  hfh_tb_two_lines #(
      .Profile    (Profile),
      .Ring       (Ring),
      .UdpBase    (UdpBase),
      .GroupOctet (GroupOctet),
      .Session    (Session),
      .LineSpacing(LineSpacing),
      .Answer     (1)
  ) lines ();

  // Positions 1 to 8 and 25 to 32 on both lines, 9 to 16 lost on both. Line A's copy of 17 to 24
  // ends five bytes short with a MAC error, and line B's whole copy starts four cycles later.
  task automatic run(input int channel, input int recovery, input string what);
    int requests = lines.r.server.requests.size();

    lines.set_up(channel, recovery, 1, ReserveKib, CapKib);
    void'(lines.r.feed.open_session(channel, lines.session_of(channel), 16'h0));

    lines.length_of.delete();
    for (longint s = 1; s <= 32; s++) lines.length_of[s] = $urandom_range(24, 60);
    h.wait_cycles(100);

    lines.send_both(channel, 1, 8, LineSpacing);
    lines.send_both(channel, 17, 8, CutLead, ShortBytes);
    lines.send(channel, h.LineA, 25, 8);
    h.wait_cycles(LineSpacing);
    lines.send(channel, h.LineB, 25, 8);
    lines.r.wait_idle();

    // GAP [9, 16] without recovery, every position once with it, and 17 to 24 from line B
    lines.expect_positions(channel, 32, 9, 16, recovery == h.RecoverNone, 17, 24, what);
    $display("%s: %0d requests", what, lines.r.server.requests.size() - requests);
    if (recovery == h.RecoverNone) begin
      if (lines.r.server.requests.size() != requests)
        fail($sformatf("%s: %0d request records", what, lines.r.server.requests.size() - requests));
    end else begin
      if (lines.r.server.requests.size() != requests + 1)
        fail($sformatf(
             "%s: %0d request records, expected 1", what, lines.r.server.requests.size() - requests
             ));
      lines.r.expect_request(requests, channel, 9, 16, RequestRetransmit, what);
    end

    // line B's copies of 1 to 8 and 25 to 32 are the only duplicates
    lines.expect_counters(channel, 0, 16, 0, 1, recovery == h.RecoverNone ? 1 : 0, what);
    lines.expect_counter(channel, h.ChannelRecovered, "RECOVERED",
                         recovery == h.RecoverNone ? 0 : 8, what);
    lines.expect_no_drops(what);

    h.check_records(0);
    lines.expect_model(channel, StatDupA, "DUP_A", 0, what);
    lines.expect_model(channel, StatDupB, "DUP_B", 16, what);
    lines.expect_model(channel, StatRefused, "REFUSED", 0, what);
    lines.expect_model(channel, StatGaps, "GAPS", 1, what);
    h.check_stats(channel);
  endtask

  initial
    if (h.selected(Name)) begin
      lines.start(200_000);
      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16);
      lines.r.request_ring();
      h.enable_ports(4'b0011);

      run(NoRecovery, h.RecoverNone, "recovery NONE");
      run(Requested, h.RecoverRequest, "recovery REQUEST");

      lines.expect_mac_errors(2);
      lines.finish();
    end

endmodule
