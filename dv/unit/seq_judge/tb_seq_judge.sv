module tb_seq_judge #(
    parameter bit PacketRulesOnly = 1'b0,
    parameter bit RecoveredPacketOnly = 1'b0,
    parameter bit DrainLostPartOnly = 1'b0
);
  import hfh_pkg::*;
  import hfh_ref_seq_pkg::*;

  localparam logic [SessionW-1:0] SessionOne = 80'h3130_3030_3030_4E4F_4953;
  localparam int LineA = 0;
  localparam int LineB = 1;
  localparam int RandomChannels = 6;
  localparam int RandomMessages = 400;
  localparam int LossPercent = 6;

  hfh_tb_seq_bench #(.WatchdogCycles(4000000)) bench ();

  int seed = 1;

  function automatic int send(input int at, input int port, input int ch, input int line,
                              input longint position, input int count, input int length = 24,
                              input int abort_after = -1);
    return bench.add_packet(at, port, ch, line, SessionOne, position, count, length, abort_after);
  endfunction

  task automatic enable(input int ch, input int profile, input int arb, input int gap_window);
    bench.commit(ch, 1'b1, profile, arb, RefNone, gap_window);
  endtask

  // synchronization, cut-through, duplicates of both lines, a copy a cycle behind the first
  task automatic case_order();
    int t;
    if (bench.skipped("order")) return;
    $display("case order");
    enable(1, 0, RefAb, 4);
    bench.begin_phase();
    t = send(0, 0, 1, LineA, 1, 3);
    void'(send(5, 1, 1, LineB, 1, 2));
    void'(send(30, 1, 1, LineB, 3, 3));
    void'(send(40, 0, 1, LineA, 4, 2));
    void'(send(60, 0, 1, LineA, 6, 3));
    void'(send(61, 1, 1, LineB, 6, 3));
    bench.run_phase();
  endtask

  // provisional run, fills at the bottom, top and middle of gaps, a whole gap, then the drain
  task automatic case_fill();
    if (bench.skipped("fill")) return;
    $display("case fill");
    enable(2, 0, RefAb, 40);
    bench.begin_phase();
    void'(send(0, 0, 2, LineA, 1, 4));
    void'(send(40, 0, 2, LineA, 13, 4));
    void'(send(100, 1, 2, LineB, 1, 4));
    void'(send(140, 1, 2, LineB, 6, 2));
    void'(send(170, 1, 2, LineB, 10, 3));
    void'(send(200, 1, 2, LineB, 13, 4));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, 2, LineA, 9, 1));
    void'(send(20, 0, 2, LineA, 8, 1));
    void'(send(40, 0, 2, LineA, 5, 1));
    bench.run_phase();
  endtask

  // four gaps open, a fifth is refused and H stays below it
  task automatic case_fifth_gap();
    if (bench.skipped("fifth gap")) return;
    $display("case fifth gap");
    enable(3, 0, RefAb, 40);
    bench.begin_phase();
    for (int k = 0; k < 6; k++) void'(send(10 * k, 0, 3, LineA, 1 + 2 * k, 1));
    void'(send(200, 1, 3, LineB, 1, 13));
    bench.run_phase();
  endtask

  // heartbeat at E, a repeat of it, a heartbeat above H whose gap expires and is lost
  task automatic case_heartbeat();
    if (bench.skipped("heartbeat")) return;
    $display("case heartbeat");
    enable(4, 0, RefAb, 3);
    bench.begin_phase();
    void'(send(0, 0, 4, LineA, 1, 3));
    void'(send(40, 0, 4, LineA, 4, 0));
    void'(send(60, 1, 4, LineB, 1, 3));
    void'(send(100, 1, 4, LineB, 4, 0));
    void'(send(140, 0, 4, LineA, 7, 0));
    bench.run_phase();
    bench.settle();
    bench.ticks(4);
    bench.begin_phase();
    void'(send(0, 0, 4, LineA, 7, 2));
    void'(send(40, 1, 4, LineB, 9, 0));
    bench.run_phase();
  endtask

  // packets cut by framing: provisional messages are discarded, messages at E stand
  task automatic case_abort();
    if (bench.skipped("abort")) return;
    $display("case abort");
    enable(5, 0, RefAb, 40);
    bench.begin_phase();
    void'(send(0, 0, 5, LineA, 1, 2));
    void'(send(20, 0, 5, LineA, 5, 4, 24, 2));
    void'(send(60, 1, 5, LineB, 1, 8));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, 5, LineA, 9, 3, 24, 2));
    void'(send(40, 1, 5, LineB, 9, 4));
    bench.run_phase();
  endtask

  // packet sequencing with packets cut by framing: a part of a packet above E is refused, and the
  // whole packet from the other line fills the gap
  task automatic case_packet_abort();
    if (bench.skipped("packet abort")) return;
    $display("case packet abort");
    enable(9, 2, RefAb, 40);
    bench.begin_phase();
    void'(send(0, 0, 9, LineA, 1, 3));
    void'(send(20, 0, 9, LineA, 3, 4, 24, 2));
    void'(send(60, 0, 9, LineA, 5, 3));
    void'(send(100, 1, 9, LineB, 1, 3));
    void'(send(120, 1, 9, LineB, 2, 2));
    void'(send(140, 1, 9, LineB, 3, 4));
    void'(send(160, 1, 9, LineB, 4, 2, 24, 1));
    void'(send(180, 1, 9, LineB, 5, 3));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, 9, LineA, 4, 2));
    void'(send(20, 0, 9, LineA, 6, 2));
    bench.run_phase();
  endtask

  // a packet above H holds 512 provisional messages, and the rest are refused
  task automatic case_provisional_limit();
    if (bench.skipped("provisional limit")) return;
    $display("case provisional limit");
    enable(6, 0, RefAb, 200);
    bench.begin_phase();
    void'(send(0, 0, 6, LineA, 1, 2));
    void'(send(20, 0, 6, LineA, 10, 520));
    bench.run_phase();
    bench.begin_phase();
    for (int k = 0; k < 14; k++) void'(send(40 * k, 1, 6, LineB, 1 + 40 * k, 40));
    bench.run_phase();
  endtask

  // a long message ahead of a short one on A, and a packet boundary before it on B
  task automatic case_long_short();
    int t;
    if (bench.skipped("long message ahead of a short one")) return;
    $display("case long message ahead of a short one");
    enable(7, 0, RefAb, 40);
    bench.begin_phase();
    void'(send(0, 0, 7, LineA, 1, 9));
    void'(send(0, 1, 7, LineB, 1, 9));
    bench.run_phase();
    bench.begin_phase();
    bench.next_lengths = '{1000, 24};
    void'(send(0, 0, 7, LineA, 10, 2));
    t = send(92, 1, 7, LineB, 9, 2);
    void'(send(103, 1, 7, LineB, 11, 1));
    bench.run_phase();
  endtask

  // A and B aligned at one message per cycle, and B two cycles behind A
  task automatic case_aligned_burst();
    if (bench.skipped("aligned burst")) return;
    $display("case aligned burst");
    enable(8, 0, RefAb, 40);
    bench.force_spacing = 1;
    bench.begin_phase();
    for (int k = 0; k < 5; k++) begin
      void'(send(60 * k, 0, 8, LineA, 1 + 40 * k, 40));
      void'(send(60 * k, 1, 8, LineB, 1 + 40 * k, 40));
    end
    bench.run_phase();
    bench.begin_phase();
    for (int k = 0; k < 5; k++) begin
      void'(send(60 * k, 0, 8, LineA, 201 + 40 * k, 40));
      void'(send(60 * k + 2, 1, 8, LineB, 201 + 40 * k, 40));
    end
    bench.run_phase();
    bench.force_spacing = 0;
  endtask

  function automatic void expect_item(input int ch, input int kind, input int line,
                                      input longint position, input int index = 0,
                                      input longint tag = 0);
    bench.own_items[ch].push_back('{kind, line, position, index, tag, SessionOne});
  endfunction

  // Packet sequencing, a quota refusal of message 0 of packet E while the channel drains. The
  // later messages of packet E on that line find index 0 still expected and are refused too,
  // so the packet stays missing and line B delivers it whole.
  task automatic case_index_ahead();
    localparam int Ch = 10;
    longint tag_a;
    longint tag_b;
    if (bench.skipped("index ahead")) return;
    $display("case index ahead of E");
    bench.own_channel[Ch] = 1'b1;
    bench.commit(Ch, 1'b1, 2, RefAb, RefNone, 40, 0, 0, 1);
    bench.neighbour.drain_hold = 1'b1;
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(20, 0, Ch, LineA, 2, 3));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_a);
    fork
      bench.run_phase();
      begin
        repeat (300) @(posedge bench.clk);
        bench.neighbour.drain_hold = 1'b0;
      end
    join
    bench.begin_phase();
    tag_b = bench.next_tag;
    void'(send(0, 1, Ch, LineB, 2, 3));
    for (int k = 0; k < 3; k++) expect_item(Ch, RefMessage, LineB, 2, k, tag_b + k);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 4;
    bench.own_counters[Ch][RefRefused]  = 3;
  endtask

  // Packet sequencing, line A's packet 3 is provisional above H when line B delivers packet 2
  // and message 0 of packet 3 and then breaks off. A's later messages continue its run, and the
  // close drops message 0 as a duplicate and drains messages 1 to 3.
  task automatic case_part_delivered_run();
    localparam int Ch = 11;
    longint tag_s;
    longint tag_a;
    longint tag_b;
    if (bench.skipped("part delivered run")) return;
    $display("case part delivered run");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 40);
    bench.begin_phase();
    tag_s = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    bench.run_phase();
    bench.begin_phase();
    bench.next_lengths = '{24, 24, 600, 24};
    tag_a = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 3, 4, 0));
    tag_b = bench.next_tag;
    void'(send(10, 1, Ch, LineB, 2, 1));
    void'(send(20, 1, Ch, LineB, 3, 4, 24, 1));
    expect_item(Ch, RefMessage, LineB, 2, 0, tag_b);
    expect_item(Ch, RefMessage, LineB, 3, 0, tag_b + 1);
    for (int k = 1; k < 4; k++) expect_item(Ch, RefMessage, LineA, 3, k, tag_a + k);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 6;
    bench.own_counters[Ch][RefDupA] = 1;
  endtask

  // Packet sequencing, line B delivers messages 0 and 1 of packet 2 and breaks off, and the
  // server resends packet 2 from message 0 on line R. Messages 0 and 1 are duplicates there, and
  // messages 2 and 3 complete the packet and drain packet 3 behind the gap.
  task automatic case_recovery_resend();
    localparam int Ch = 14;
    if (bench.skipped("recovery resend")) return;
    $display("case recovery resend");
    enable(Ch, 2, RefAb, 200);
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(20, 0, Ch, LineA, 3, 1));
    void'(send(60, 1, Ch, LineB, 2, 4, 24, 2));
    bench.run_phase();
    bench.begin_phase();
    for (int k = 0; k < 4; k++)
      void'(bench.add_recovery(10 * k, Ch, KIND_MESSAGE, SessionOne, 2, k, 24, k == 3));
    bench.run_phase();
  endtask

  // A snapshot up to 11 while gap [5, 9] waits with run 10..14 behind it. The cut at 12 closes
  // the gap and drains the run from 12, and the cut ends there, so the next packet at 15 is
  // delivered at once.
  task automatic case_snapshot_cut();
    localparam int Ch = 12;
    longint tag_a;
    longint tag_c;
    if (bench.skipped("snapshot cut")) return;
    $display("case snapshot cut");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 0, RefAb, 200);
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 4));
    expect_item(Ch, RefSession, 3, 1);
    for (int k = 0; k < 4; k++) expect_item(Ch, RefMessage, LineA, 1 + k, k, tag_a + k);
    tag_a = bench.next_tag;
    void'(send(60, 0, Ch, LineA, 10, 5));
    bench.run_phase();
    bench.begin_phase();
    void'(bench.add_recovery(0, Ch, KIND_SNAP_BEGIN, SessionOne, 11));
    void'(bench.add_recovery(10, Ch, KIND_SNAP_MESSAGE, SessionOne, 8));
    void'(bench.add_recovery(20, Ch, KIND_SNAP_MESSAGE, SessionOne, 11));
    void'(bench.add_recovery(40, Ch, KIND_SNAP_END, SessionOne, 11));
    expect_item(Ch, int'(KIND_SNAP_BEGIN), 0, 5);
    expect_item(Ch, int'(KIND_SNAP_MESSAGE), 0, 8);
    expect_item(Ch, int'(KIND_SNAP_MESSAGE), 0, 11);
    expect_item(Ch, int'(KIND_SNAP_END), 0, 11);
    for (int k = 2; k < 5; k++) expect_item(Ch, RefMessage, LineA, 10 + k, k, tag_a + k);
    bench.run_phase();
    bench.begin_phase();
    tag_c = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 15, 2));
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineA, 15 + k, k, tag_c + k);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages]  = 11;
    bench.own_counters[Ch][RefRecovered] = 2;
    bench.own_counters[Ch][RefGaps]      = 1;
  endtask

  // Packet sequencing, line A's packet 3 lies in gap [2, 3] and skips message 2, which is
  // refused. Messages 0 and 1 stand as for a cut copy, the gap splits into [2, 2] and [3, 3] with
  // index 2 held, and line B's packets 2 and 3 then complete packet 3 from message 2, so packet 4
  // drains behind it.
  task automatic case_gap_close_part();
    localparam int Ch = 13;
    longint tag_s;
    longint tag_a;
    longint tag_c;
    longint tag_b;
    if (bench.skipped("gap close part")) return;
    $display("case gap close part");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 200);
    bench.begin_phase();
    tag_s = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    tag_a = bench.next_tag;
    void'(send(20, 0, Ch, LineA, 4, 2));
    bench.run_phase();
    bench.begin_phase();
    tag_c = bench.next_tag;
    void'(bench.add_indices(0, 0, Ch, LineA, SessionOne, 3, '{0, 1, 3}));
    bench.run_phase();
    bench.begin_phase();
    tag_b = bench.next_tag;
    void'(send(0, 1, Ch, LineB, 2, 1));
    void'(send(20, 1, Ch, LineB, 3, 4));
    expect_item(Ch, RefMessage, LineB, 2, 0, tag_b);
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineA, 3, k, tag_c + k);
    for (int k = 2; k < 4; k++) expect_item(Ch, RefMessage, LineB, 3, k, tag_b + 1 + k);
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineA, 4, k, tag_a + k);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 8;
    bench.own_counters[Ch][RefRefused]  = 1;
    bench.own_counters[Ch][RefDupB]     = 2;
    bench.own_counters[Ch][RefGaps]     = 1;
  endtask

  // Packet sequencing, line A delivers messages 0 and 1 of packet 2 cut-through once the drain
  // of the synchronizing packet is done, and breaks off, and line B loses the packet. Packet 3 from line A opens a gap over packet 2 alone, whose window expires
  // with recovery mode NONE, so the rest of packet 2 is lost, packet 3 drains, and line B's late
  // copies of packets 2 and 3 are duplicates.
  task automatic case_lost_part();
    localparam int Ch = 15;
    if (bench.skipped("lost part")) return;
    $display("case lost part of packet E");
    enable(Ch, 2, RefAb, 3);
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 1, 1));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 2, 4, 24, 2));
    void'(send(60, 0, Ch, LineA, 3, 2));
    bench.run_phase();
    bench.settle();
    bench.ticks(4);
    bench.begin_phase();
    void'(send(0, 1, Ch, LineB, 2, 4));
    void'(send(60, 1, Ch, LineB, 3, 2));
    void'(send(100, 1, Ch, LineB, 4, 1));
    bench.run_phase();
  endtask

  // Both lines carry the same three packets of six one-cell messages in the same cycles, and the
  // channel has a reservation of eight cells and no cap. Line A's run holds each packet, and line
  // B's copies are second copies. Each packet has a flit bound of 9, so with line A's message
  // judged just before, a copy asks for its cell beside line A's use and rest, 10 cells in all.
  // Every copy is refused, which makes it a duplicate, and nothing is refused.
  task automatic case_both_lines_provisional();
    localparam int Ch = 40;
    longint tag_a;
    if (bench.skipped("both lines provisional")) return;
    $display("case both lines provisional");
    bench.own_channel[Ch] = 1'b1;
    bench.commit(Ch, 1'b1, 0, RefAb, RefNone, 40, 0, 8, 0);
    expect_item(Ch, RefSession, 3, 1);
    for (int p = 0; p < 3; p++) begin
      bench.begin_phase();
      tag_a = bench.next_tag;
      void'(send(0, 0, Ch, LineA, 1 + 6 * p, 6));
      void'(send(0, 1, Ch, LineB, 1 + 6 * p, 6));
      for (int k = 0; k < 6; k++) expect_item(Ch, RefMessage, LineA, 1 + 6 * p + k, k, tag_a + k);
      bench.run_phase();
    end

    bench.own_counters[Ch][RefMessages] = 18;
    bench.own_counters[Ch][RefDupB] = 18;
  endtask

  // Line B's copy of the first packet of a channel starts later with shorter messages and takes
  // the lead at position 4. Both lines hold every position, line B's run closes first and
  // synchronizes the channel at position 1, and line A's copies are duplicates at its close.
  task automatic case_lead_change();
    localparam int Ch = 41;
    longint tag_b;
    if (bench.skipped("lead change")) return;
    $display("case lead change inside a first packet");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 0, RefAb, 40);
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 1, 6, 40));
    tag_b = bench.next_tag;
    void'(send(3, 1, Ch, LineB, 1, 6, 24));
    expect_item(Ch, RefSession, 3, 1);
    for (int k = 0; k < 6; k++) expect_item(Ch, RefMessage, LineB, 1 + k, k, tag_b + k);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 6;
    bench.own_counters[Ch][RefDupA] = 6;
  endtask

  // Packet sequencing, message 0 of packet 4 joins the drain list of packet 3, and the rest of
  // packet 4 is lost on both lines. The gap that packet 5 opens over packet 4 expires with
  // recovery mode NONE once the drain has run empty, so packet 4 is reported lost and packet 5
  // drains.
  task automatic case_drain_lost_part();
    localparam int Ch = 16;
    if (bench.skipped("drain lost part")) return;
    $display("case lost part of packet E on the drain list");
    enable(Ch, 2, RefAb, 3);
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(20, 0, Ch, LineA, 3, 1));
    bench.run_phase();
    bench.neighbour.drain_hold = 1'b1;
    bench.begin_phase();
    void'(send(0, 1, Ch, LineB, 2, 1));
    void'(send(40, 0, Ch, LineA, 4, 3, 24, 1));
    fork
      bench.run_phase();
      begin
        repeat (300) @(posedge bench.clk);
        bench.neighbour.drain_hold = 1'b0;
      end
    join
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 5, 1));
    bench.run_phase();
    bench.settle();
    bench.ticks(4);
    bench.begin_phase();
    void'(send(0, 1, Ch, LineB, 4, 3));
    void'(send(60, 1, Ch, LineB, 5, 1));
    void'(send(100, 1, Ch, LineB, 6, 1));
    bench.run_phase();
  endtask

  // Packet sequencing, line A delivers messages 0 and 1 of packet 2 and breaks off, and line B
  // loses the packet. The abort opens [2, 2] at once, which is not counted in GAPS, and with
  // recovery mode NONE its window ends in loss with no later packet to expose it. Line B's late
  // copy of packet 2 is then duplicate.
  task automatic case_abort_at_e();
    localparam int Ch = 44;
    longint tag_s;
    longint tag_a;
    longint tag_b;
    if (bench.skipped("abort at E")) return;
    $display("case abort of a part delivered packet E");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 3);
    bench.begin_phase();
    tag_s = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    bench.run_phase();
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 2, 4, 24, 2));
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineA, 2, k, tag_a + k);
    bench.run_phase();
    expect_item(Ch, RefGap, 3, 2);
    bench.settle();
    bench.ticks(4);
    bench.begin_phase();
    void'(send(0, 1, Ch, LineB, 2, 4));
    tag_b = bench.next_tag;
    void'(send(60, 1, Ch, LineB, 3, 1));
    expect_item(Ch, RefMessage, LineB, 3, 0, tag_b);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 4;
    bench.own_counters[Ch][RefDupB]     = 4;
    bench.own_counters[Ch][RefLost]     = 1;
  endtask

  // Packet sequencing, line A's packet 2 skips message 2 after delivering messages 0 and 1, so
  // message 3 is a duplicate, and line A then sends only a heartbeat at 3. The heartbeat opens
  // [2, 2] over the rest of packet 2, uncounted, whose window ends in loss, and line B's packet 3
  // follows the GAP record.
  task automatic case_heartbeat_after_part();
    localparam int Ch = 45;
    longint tag_s;
    longint tag_a;
    longint tag_b;
    if (bench.skipped("heartbeat after part")) return;
    $display("case heartbeat after a part delivered packet E");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 3);
    bench.begin_phase();
    tag_s = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    bench.run_phase();
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(bench.add_indices(0, 0, Ch, LineA, SessionOne, 2, '{0, 1, 3}));
    void'(send(60, 0, Ch, LineA, 3, 0));
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineA, 2, k, tag_a + k);
    bench.run_phase();
    expect_item(Ch, RefGap, 3, 2);
    bench.settle();
    bench.ticks(4);
    bench.begin_phase();
    tag_b = bench.next_tag;
    void'(send(0, 1, Ch, LineB, 3, 1));
    expect_item(Ch, RefMessage, LineB, 3, 0, tag_b);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 4;
    bench.own_counters[Ch][RefDupA]     = 1;
    bench.own_counters[Ch][RefLost]     = 1;
  endtask

  // Packet sequencing, line R resends packets into gaps behind the head gap: packet 4 fills the
  // whole gap [4, 4], packet 6 the bottom of gap [6, 7] and packet 7 the rest of it, each with
  // several messages. Every recovered packet is delivered whole once line B fills the head gap.
  task automatic case_recovered_packet();
    localparam int Ch = 15;
    longint tag_a[4];
    longint tag_b;
    longint tag_r[3];
    longint position_r[3] = '{4, 6, 7};
    int count_r[3] = '{3, 2, 2};
    if (bench.skipped("recovered packet")) return;
    $display("case recovered packet behind the head gap");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 200);
    // tags in staging order: line A, line R, then line B
    for (int p = 0; p < 4; p++) tag_a[p] = bench.next_tag + p;
    for (int p = 0; p < 3; p++) tag_r[p] = bench.next_tag + 4 + (p == 0 ? 0 : p == 1 ? 3 : 5);
    tag_b = bench.next_tag + 11;
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_a[0]);
    expect_item(Ch, RefMessage, LineB, 2, 0, tag_b);
    expect_item(Ch, RefMessage, LineA, 3, 0, tag_a[1]);
    for (int k = 0; k < 3; k++) expect_item(Ch, RefMessage, RefLineR, 4, k, tag_r[0] + k);
    expect_item(Ch, RefMessage, LineA, 5, 0, tag_a[2]);
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, RefLineR, 6, k, tag_r[1] + k);
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, RefLineR, 7, k, tag_r[2] + k);
    expect_item(Ch, RefMessage, LineA, 8, 0, tag_a[3]);

    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(20, 0, Ch, LineA, 3, 1));
    void'(send(40, 0, Ch, LineA, 5, 1));
    void'(send(60, 0, Ch, LineA, 8, 1));
    bench.run_phase();
    bench.begin_phase();
    for (int p = 0; p < 3; p++) begin
      for (int k = 0; k < count_r[p]; k++)
      void'(bench.add_recovery(
          40 * p + 10 * k, Ch, KIND_MESSAGE, SessionOne, position_r[p], k, 24, k == count_r[p] - 1
      ));
    end
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 1, Ch, LineB, 2, 1));
    bench.run_phase();

    bench.own_counters[Ch][RefMessages]  = 12;
    bench.own_counters[Ch][RefRecovered] = 7;
    bench.own_counters[Ch][RefGaps]      = 3;
  endtask

  // Packet sequencing against the model: line B fills packet 4 while line R's copy of it is still
  // provisional, so the close of the recovery run frees it as duplicates, and line R's packet 5
  // fills a whole gap. Line B's packet 2 then fills the head gap.
  task automatic case_recovered_duplicate();
    localparam int Ch = 17;
    if (bench.skipped("recovered duplicate")) return;
    $display("case recovered packet filled by the other line");
    enable(Ch, 2, RefAb, 200);
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(20, 0, Ch, LineA, 3, 1));
    void'(send(40, 0, Ch, LineA, 6, 1));
    bench.run_phase();
    bench.begin_phase();
    for (int k = 0; k < 3; k++)
      void'(bench.add_recovery(100 * k, Ch, KIND_MESSAGE, SessionOne, 4, k, 24, k == 2));
    void'(send(50, 1, Ch, LineB, 4, 1));
    for (int k = 0; k < 2; k++)
      void'(bench.add_recovery(300 + 10 * k, Ch, KIND_MESSAGE, SessionOne, 5, k, 24, k == 1));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 1, Ch, LineB, 2, 1));
    bench.run_phase();
  endtask

  // Messages first to first + count - 1 of a packet-sequenced packet, none of them its last, and
  // with cut set the aborted descriptor after them, as hfh_frame sends them. Returns the tag of
  // the first message.
  function automatic longint send_part(input int at, input int port, input int ch, input int line,
                                       input longint position, input int first, input int count,
                                       input bit cut);
    hfh_message_t desc;
    longint tag;
    int when;
    tag = bench.next_tag;
    when = bench.phase_base + at;
    desc = '0;
    desc.channel = ChannelW'(ch);
    desc.line = hfh_line_e'(line);
    desc.session = SessionOne;
    desc.packet_mode = 1'b1;
    desc.position = PositionW'(position);
    for (int k = first; k < first + count; k++) begin
      when += bench.spacing_of(24);
      desc.kind = KIND_MESSAGE;
      desc.index = IndexW'(k);
      desc.length = LengthW'(24);
      desc.first_in_packet = k == 0;
      desc.packet_flits = k == 0 ? PacketFlitsW'(count) : '0;
      desc.timestamp = TimeW'(when) * TimeW'(bench.TimeStep);
      bench.stage(when, port, desc, bench.next_tag);
      bench.next_tag++;
    end
    if (cut) begin
      desc.kind = KIND_NONE;
      desc.aborted = 1'b1;
      desc.index = IndexW'(first + count);
      desc.length = '0;
      desc.first_in_packet = 1'b0;
      desc.packet_flits = '0;
      bench.stage(when + 1, port, desc, 0);
    end
    return tag;
  endfunction

  // Packet sequencing, line B's copy of packet 3 releases messages 0 and 1 inside the gap [2, 3]
  // and is cut. They stand, and the gap splits into [2, 2] and [3, 3] with index 2 held for
  // packet 3. Line A then delivers packet 2, E moves to packet 3 at index 2, and A's copy of
  // packet 3 completes it from message 2 with messages 0 and 1 as duplicates.
  task automatic case_abort_in_gap_split();
    localparam int Ch = 46;
    longint tag_s;
    longint tag_a;
    longint tag_b;
    if (bench.skipped("abort in gap split")) return;
    $display("case abort inside a gap, split");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 200);
    bench.begin_phase();
    tag_s = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(20, 0, Ch, LineA, 4, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    bench.run_phase();
    bench.begin_phase();
    tag_b = send_part(0, 1, Ch, LineB, 3, 0, 2, 1'b1);
    bench.run_phase();
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 2, 1));
    void'(send(20, 0, Ch, LineA, 3, 4));
    expect_item(Ch, RefMessage, LineA, 2, 0, tag_a);
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineB, 3, k, tag_b + k);
    for (int k = 2; k < 4; k++) expect_item(Ch, RefMessage, LineA, 3, k, tag_a + 1 + k);
    expect_item(Ch, RefMessage, LineA, 4, 0, tag_s + 1);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 7;
    bench.own_counters[Ch][RefDupA]     = 2;
    bench.own_counters[Ch][RefGaps]     = 1;
  endtask

  // Packet sequencing, line B's cut copy of packet 4 fills the whole gap [4, 4] with message 0,
  // which joins the run behind [2, 2] while the gap stays with index 1 held. Line A's copy, cut
  // after message 2, frees message 0 as a duplicate and raises the index to 3 with messages 1
  // and 2. A's whole copy then frees messages 0 to 2 and closes the gap with messages 3 and 4.
  task automatic case_abort_in_gap_join();
    localparam int Ch = 47;
    longint tag_s;
    longint tag_a;
    longint tag_b;
    longint tag_w;
    longint tag_e;
    if (bench.skipped("abort in gap join")) return;
    $display("case abort inside a gap, whole gap");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 200);
    bench.begin_phase();
    tag_s = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(20, 0, Ch, LineA, 3, 1));
    void'(send(40, 0, Ch, LineA, 5, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    bench.run_phase();
    bench.begin_phase();
    tag_b = send_part(0, 1, Ch, LineB, 4, 0, 1, 1'b1);
    bench.run_phase();
    bench.begin_phase();
    tag_a = send_part(0, 0, Ch, LineA, 4, 0, 3, 1'b1);
    bench.run_phase();
    bench.begin_phase();
    tag_w = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 4, 5));
    bench.run_phase();
    bench.begin_phase();
    tag_e = bench.next_tag;
    void'(send(0, 1, Ch, LineB, 2, 1));
    expect_item(Ch, RefMessage, LineB, 2, 0, tag_e);
    expect_item(Ch, RefMessage, LineA, 3, 0, tag_s + 1);
    expect_item(Ch, RefMessage, LineB, 4, 0, tag_b);
    for (int k = 1; k < 3; k++) expect_item(Ch, RefMessage, LineA, 4, k, tag_a + k);
    for (int k = 3; k < 5; k++) expect_item(Ch, RefMessage, LineA, 4, k, tag_w + k);
    expect_item(Ch, RefMessage, LineA, 5, 0, tag_s + 2);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 9;
    bench.own_counters[Ch][RefDupA]     = 4;
    bench.own_counters[Ch][RefGaps]     = 2;
  endtask

  // Packet sequencing, recovery mode NONE, line B's cut copy of packet 4 leaves messages 0 and 1
  // held in the gap [4, 4]. Both gaps expire. The GAP record of [2, 2] comes first, then packet 3
  // and the held messages of packet 4, then the GAP record of [4, 4] and packet 5.
  task automatic case_abort_in_gap_lost();
    localparam int Ch = 48;
    longint tag_s;
    longint tag_b;
    if (bench.skipped("abort in gap lost")) return;
    $display("case abort inside a gap, lost");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 3);
    bench.begin_phase();
    tag_s = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(20, 0, Ch, LineA, 3, 1));
    void'(send(40, 0, Ch, LineA, 5, 1));
    tag_b = send_part(50, 1, Ch, LineB, 4, 0, 2, 1'b1);
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    expect_item(Ch, RefGap, 3, 2);
    expect_item(Ch, RefMessage, LineA, 3, 0, tag_s + 1);
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineB, 4, k, tag_b + k);
    expect_item(Ch, RefGap, 3, 4);
    expect_item(Ch, RefMessage, LineA, 5, 0, tag_s + 2);
    bench.run_phase();
    bench.settle();
    bench.ticks(6);

    bench.own_counters[Ch][RefMessages] = 5;
    bench.own_counters[Ch][RefLost]     = 2;
    bench.own_counters[Ch][RefGaps]     = 2;
  endtask

  // Packet sequencing, line R's copy of packet 4 releases messages 0 to 2 inside the gap [4, 4]
  // and is cut. The whole copy that follows frees them as duplicates and completes the packet
  // from message 3, and line B then fills the head gap.
  task automatic case_abort_in_gap_recovered();
    localparam int Ch = 49;
    longint tag_s;
    longint tag_r;
    longint tag_w;
    longint tag_e;
    if (bench.skipped("abort in gap recovered")) return;
    $display("case abort of a recovered packet inside a gap");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 200);
    bench.begin_phase();
    tag_s = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(20, 0, Ch, LineA, 3, 1));
    void'(send(40, 0, Ch, LineA, 5, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    bench.run_phase();
    bench.begin_phase();
    tag_r = send_part(0, bench.Recovery, Ch, RefLineR, 4, 0, 3, 1'b1);
    tag_w = bench.next_tag;
    for (int k = 0; k < 5; k++)
      void'(bench.add_recovery(100 + 10 * k, Ch, KIND_MESSAGE, SessionOne, 4, k, 24, k == 4));
    bench.run_phase();
    bench.begin_phase();
    tag_e = bench.next_tag;
    void'(send(0, 1, Ch, LineB, 2, 1));
    expect_item(Ch, RefMessage, LineB, 2, 0, tag_e);
    expect_item(Ch, RefMessage, LineA, 3, 0, tag_s + 1);
    for (int k = 0; k < 3; k++) expect_item(Ch, RefMessage, RefLineR, 4, k, tag_r + k);
    for (int k = 3; k < 5; k++) expect_item(Ch, RefMessage, RefLineR, 4, k, tag_w + k);
    expect_item(Ch, RefMessage, LineA, 5, 0, tag_s + 2);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages]  = 9;
    bench.own_counters[Ch][RefRecovered] = 5;
    bench.own_counters[Ch][RefDupR]      = 3;
    bench.own_counters[Ch][RefGaps]      = 2;
  endtask

  // Packet sequencing, line R's copy of packet 4 stops after messages 0 and 1, and the first
  // message of packet 6 follows it. The run of packet 4 stands with index 2 held for the gap
  // [4, 4], and packet 6 is refused, because the message that cut a run cannot start one. Whole
  // copies of packets 4 and 6 then complete them, and line B fills the head gap.
  task automatic case_recovery_run_cut();
    localparam int Ch = 52;
    longint tag_s;
    longint tag_r;
    longint tag_w;
    longint tag_x;
    longint tag_e;
    if (bench.skipped("recovery run cut")) return;
    $display("case recovered packet cut by the next packet");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 200);
    bench.begin_phase();
    tag_s = bench.next_tag;
    for (int p = 0; p < 4; p++) void'(send(20 * p, 0, Ch, LineA, 1 + 2 * p, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    bench.run_phase();
    bench.begin_phase();
    tag_r = send_part(0, bench.Recovery, Ch, RefLineR, 4, 0, 2, 1'b0);
    for (int k = 0; k < 3; k++)
      void'(bench.add_recovery(40 + 10 * k, Ch, KIND_MESSAGE, SessionOne, 6, k, 24, k == 2));
    bench.run_phase();
    bench.begin_phase();
    tag_w = bench.next_tag;
    for (int k = 0; k < 4; k++)
      void'(bench.add_recovery(10 * k, Ch, KIND_MESSAGE, SessionOne, 4, k, 24, k == 3));
    tag_x = bench.next_tag;
    for (int k = 0; k < 3; k++)
      void'(bench.add_recovery(100 + 10 * k, Ch, KIND_MESSAGE, SessionOne, 6, k, 24, k == 2));
    bench.run_phase();
    bench.begin_phase();
    tag_e = bench.next_tag;
    void'(send(0, 1, Ch, LineB, 2, 1));
    expect_item(Ch, RefMessage, LineB, 2, 0, tag_e);
    expect_item(Ch, RefMessage, LineA, 3, 0, tag_s + 1);
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, RefLineR, 4, k, tag_r + k);
    for (int k = 2; k < 4; k++) expect_item(Ch, RefMessage, RefLineR, 4, k, tag_w + k);
    expect_item(Ch, RefMessage, LineA, 5, 0, tag_s + 2);
    for (int k = 0; k < 3; k++) expect_item(Ch, RefMessage, RefLineR, 6, k, tag_x + k);
    expect_item(Ch, RefMessage, LineA, 7, 0, tag_s + 3);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages]  = 12;
    bench.own_counters[Ch][RefRecovered] = 7;
    bench.own_counters[Ch][RefDupR]      = 2;
    bench.own_counters[Ch][RefRefused]   = 3;
    bench.own_counters[Ch][RefGaps]      = 3;
  endtask

  // Packet sequencing, four gaps are open when line B's cut copy of packet 3 would split [2, 3]
  // below it, so its two messages are refused and packet 3 stays missing whole. Line B's whole
  // copies then fill every gap.
  task automatic case_abort_in_gap_no_slot();
    localparam int Ch = 50;
    longint tag_s;
    longint tag_b;
    if (bench.skipped("abort in gap no slot")) return;
    $display("case abort inside a gap without a free slot");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 200);
    bench.begin_phase();
    tag_s = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(20, 0, Ch, LineA, 4, 1));
    void'(send(40, 0, Ch, LineA, 6, 1));
    void'(send(60, 0, Ch, LineA, 8, 1));
    void'(send(80, 0, Ch, LineA, 10, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    bench.run_phase();
    bench.begin_phase();
    void'(send_part(0, 1, Ch, LineB, 3, 0, 2, 1'b1));
    bench.run_phase();
    bench.begin_phase();
    tag_b = bench.next_tag;
    void'(send(0, 1, Ch, LineB, 2, 1));
    void'(send(20, 1, Ch, LineB, 3, 3));
    void'(send(60, 1, Ch, LineB, 5, 1));
    void'(send(80, 1, Ch, LineB, 7, 1));
    void'(send(100, 1, Ch, LineB, 9, 1));
    expect_item(Ch, RefMessage, LineB, 2, 0, tag_b);
    for (int k = 0; k < 3; k++) expect_item(Ch, RefMessage, LineB, 3, k, tag_b + 1 + k);
    for (int p = 0; p < 3; p++) begin
      expect_item(Ch, RefMessage, LineA, 4 + 2 * p, 0, tag_s + 1 + p);
      expect_item(Ch, RefMessage, LineB, 5 + 2 * p, 0, tag_b + 4 + p);
    end
    expect_item(Ch, RefMessage, LineA, 10, 0, tag_s + 4);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 12;
    bench.own_counters[Ch][RefRefused]  = 2;
    bench.own_counters[Ch][RefGaps]     = 4;
  endtask

  // Packet sequencing, line B's run of packet 3 starts inside the gap [2, 3], and line A then
  // delivers packet 2, so packet 3 is E under the head gap [3, 3] when B's copy is cut after
  // message 2. Its messages drain from index 0, and A's whole copy completes the packet from
  // message 3.
  task automatic case_abort_under_head_gap();
    localparam int Ch = 51;
    longint tag_s;
    longint tag_a;
    longint tag_b;
    longint tag_c;
    if (bench.skipped("abort under head gap")) return;
    $display("case abort of a run that E reached under the head gap");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 200);
    bench.begin_phase();
    tag_s = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(20, 0, Ch, LineA, 4, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    bench.run_phase();
    bench.begin_phase();
    tag_b = send_part(0, 1, Ch, LineB, 3, 0, 2, 1'b0);
    bench.run_phase();
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 2, 1));
    expect_item(Ch, RefMessage, LineA, 2, 0, tag_a);
    bench.run_phase();
    bench.begin_phase();
    tag_c = send_part(0, 1, Ch, LineB, 3, 2, 1, 1'b1);
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineB, 3, k, tag_b + k);
    expect_item(Ch, RefMessage, LineB, 3, 2, tag_c);
    bench.run_phase();
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 3, 4));
    expect_item(Ch, RefMessage, LineA, 3, 3, tag_a + 3);
    expect_item(Ch, RefMessage, LineA, 4, 0, tag_s + 1);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 7;
    bench.own_counters[Ch][RefDupA]     = 3;
    bench.own_counters[Ch][RefGaps]     = 1;
  endtask

  // Packet sequencing on a channel with no reservation and a cap of two cells. Line A's packet 3
  // of four one-cell messages lies above H, so message 2 is refused by the quota, messages 0 and 1
  // are discarded with it, and the last message is refused as the rest of the packet. Packet 3
  // stays uncovered until packet 4 opens [2, 3] over it, and line B then delivers packets 2 and
  // 3 whole, so packet 4 drains.
  task automatic case_quota_in_packet();
    localparam int Ch = 53;
    longint refused;
    longint gaps;
    longint messages;
    if (bench.skipped("quota in packet")) return;
    $display("case quota refusal inside a provisional packet");
    bench.commit(Ch, 1'b1, 2, RefAb, RefNone, 200, 0, 0, 2);
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 1, 1));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 3, 4));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 4, 1));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 1, Ch, LineB, 2, 1));
    void'(send(20, 1, Ch, LineB, 3, 4));
    bench.run_phase();
    bench.settle();

    // the model must have taken the refusal inside the packet, or the case tests nothing
    refused = hfh_ref_seq_counter(Ch, RefRefused);
    gaps = hfh_ref_seq_counter(Ch, RefGaps);
    messages = hfh_ref_seq_counter(Ch, RefMessages);
    if (refused != 4 || gaps != 1 || messages != 7)
      bench.fail($sformatf(
                 "channel %0d: the model counts REFUSED %0d, GAPS %0d, MESSAGES %0d",
                 Ch,
                 refused,
                 gaps,
                 messages
                 ));
  endtask

  // Line A's packet 5 to 10 above H is cut after four messages, and line B's whole copy
  // starts two cycles later. Both lines hold the positions, so line B's copies stand after
  // line A's run is discarded, its close opens [3, 4], and line A's packet 3 to 4 drains them.
  task automatic case_other_line_aborted();
    localparam int Ch = 54;
    longint tag_a;
    longint tag_b;
    longint tag_c;
    if (bench.skipped("other line aborted")) return;
    $display("case other line aborted");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 0, RefAb, 200);
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 2));
    void'(send(2, 1, Ch, LineB, 1, 2));
    expect_item(Ch, RefSession, 3, 1);
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineA, 1 + k, k, tag_a + k);
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 5, 6, 24, 4));
    tag_b = bench.next_tag;
    void'(send(2, 1, Ch, LineB, 5, 6));
    bench.run_phase();
    bench.begin_phase();
    tag_c = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 3, 2));
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineA, 3 + k, k, tag_c + k);
    for (int k = 0; k < 6; k++) expect_item(Ch, RefMessage, LineB, 5 + k, k, tag_b + k);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 10;
    bench.own_counters[Ch][RefDupB] = 2;
    bench.own_counters[Ch][RefGaps] = 1;
  endtask

  // Packet sequencing, the same with packet 3 above H: line B's copy of packet 3 is held whole
  // beside line A's cut copy and stands after the abort.
  task automatic case_other_line_aborted_packet();
    localparam int Ch = 55;
    longint tag_a;
    longint tag_b;
    longint tag_c;
    if (bench.skipped("packet copy aborted")) return;
    $display("case packet copy aborted on the other line");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 200);
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    void'(send(2, 1, Ch, LineB, 1, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_a);
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 3, 6, 24, 4));
    tag_b = bench.next_tag;
    void'(send(2, 1, Ch, LineB, 3, 6));
    bench.run_phase();
    bench.begin_phase();
    tag_c = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 2, 2));
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineA, 2, k, tag_c + k);
    for (int k = 0; k < 6; k++) expect_item(Ch, RefMessage, LineB, 3, k, tag_b + k);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 9;
    bench.own_counters[Ch][RefDupB] = 1;
    bench.own_counters[Ch][RefGaps] = 1;
  endtask

  // The first packet of an unsynchronized channel, cut on line A after four messages and whole
  // on line B four cycles later, synchronizes the channel from line B's copy, in packet and in
  // message sequencing.
  task automatic case_first_packet_aborted();
    localparam int ChPacket = 56;
    localparam int ChMessage = 57;
    longint tag_b;
    longint tag_m;
    longint tag_a;
    if (bench.skipped("first packet aborted")) return;
    $display("case first packet aborted on the other line");
    bench.own_channel[ChPacket]  = 1'b1;
    bench.own_channel[ChMessage] = 1'b1;
    enable(ChPacket, 2, RefAb, 200);
    enable(ChMessage, 0, RefAb, 200);
    bench.begin_phase();
    void'(send(0, 0, ChPacket, LineA, 1, 7, 24, 4));
    tag_b = bench.next_tag;
    void'(send(4, 1, ChPacket, LineB, 1, 7));
    expect_item(ChPacket, RefSession, 3, 1);
    for (int k = 0; k < 7; k++) expect_item(ChPacket, RefMessage, LineB, 1, k, tag_b + k);
    void'(send(60, 0, ChMessage, LineA, 1, 6, 24, 3));
    tag_m = bench.next_tag;
    void'(send(62, 1, ChMessage, LineB, 1, 6));
    expect_item(ChMessage, RefSession, 3, 1);
    for (int k = 0; k < 6; k++) expect_item(ChMessage, RefMessage, LineB, 1 + k, k, tag_m + k);
    bench.run_phase();
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(send(0, 0, ChPacket, LineA, 2, 2));
    void'(send(2, 1, ChPacket, LineB, 2, 2));
    for (int k = 0; k < 2; k++) expect_item(ChPacket, RefMessage, LineA, 2, k, tag_a + k);
    bench.run_phase();

    bench.own_counters[ChPacket][RefMessages] = 9;
    bench.own_counters[ChPacket][RefDupB] = 2;
    bench.own_counters[ChMessage][RefMessages] = 6;
  endtask

  // Packet sequencing, a channel that starts in the middle of a packet: the messages of
  // packet 1 from index 2 on start no run and are refused, and packet 2 synchronizes it.
  task automatic case_first_packet_late_start();
    localparam int Ch = 60;
    longint tag_a;
    if (bench.skipped("first packet late start")) return;
    $display("case first packet late start");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 2, RefAb, 200);
    bench.begin_phase();
    void'(bench.add_indices(0, 0, Ch, LineA, SessionOne, 1, '{2, 3, 4}));
    tag_a = bench.next_tag;
    void'(send(40, 0, Ch, LineA, 2, 3));
    expect_item(Ch, RefSession, 3, 2);
    for (int k = 0; k < 3; k++) expect_item(Ch, RefMessage, LineA, 2, k, tag_a + k);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 3;
    bench.own_counters[Ch][RefRefused]  = 3;
  endtask

  // The first packet of a new session id, cut on line A after three messages and whole on
  // line B two cycles later. Line B's close starts the change, line A's next packet of the new
  // id ends the hold, and the new session starts with line B's copy.
  task automatic case_new_id_aborted();
    localparam int Ch = 58;
    localparam logic [SessionW-1:0] SessionTwo = 80'h3230_3030_3030_4E4F_4953;
    longint tag_a;
    longint tag_b;
    longint tag_c;
    if (bench.skipped("new id aborted")) return;
    $display("case new id aborted on the other line");
    bench.own_channel[Ch] = 1'b1;
    enable(Ch, 0, RefAb, 200);
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 2));
    void'(send(2, 1, Ch, LineB, 1, 2));
    expect_item(Ch, RefSession, 3, 1);
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineA, 1 + k, k, tag_a + k);
    bench.run_phase();
    bench.begin_phase();
    void'(bench.add_packet(0, 0, Ch, LineA, SessionTwo, 1, 6, 24, 3));
    tag_b = bench.next_tag;
    void'(bench.add_packet(2, 1, Ch, LineB, SessionTwo, 1, 6, 24));
    bench.run_phase();
    bench.begin_phase();
    tag_c = bench.next_tag;
    void'(bench.add_packet(0, 0, Ch, LineA, SessionTwo, 7, 2, 24));
    bench.own_items[Ch].push_back('{RefSession, 3, 1, 0, 0, SessionTwo});
    for (int k = 0; k < 6; k++) expect_item(Ch, RefMessage, LineB, 1 + k, k, tag_b + k);
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineA, 7 + k, k, tag_c + k);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 10;
    bench.own_counters[Ch][RefDupB] = 2;
  endtask

  // A channel of four cells. Line A's packet 3 to 8 above H holds 3 to 6 and is refused for 7
  // and 8. Line B's copy comes later, so its holds of 3 and 4 find the quota spent while line
  // A's run holds those positions, and they are duplicates instead of refused. Its copies of 5
  // and 6 lie below H once line A's run closed, and its copies of 7 and 8 are refused, because
  // no run holds them. Line A's packets 2 and 7 to 8 then complete the channel.
  task automatic case_quota_other_holds();
    localparam int Ch = 59;
    longint tag_s;
    longint tag_a;
    longint tag_c;
    longint tag_d;
    if (bench.skipped("quota other holds")) return;
    $display("case quota refusal of a position the other line holds");
    bench.own_channel[Ch] = 1'b1;
    bench.commit(Ch, 1'b1, 0, RefAb, RefNone, 200, 0, 4, 0);
    bench.begin_phase();
    tag_s = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 1, 1));
    expect_item(Ch, RefSession, 3, 1);
    expect_item(Ch, RefMessage, LineA, 1, 0, tag_s);
    bench.run_phase();
    bench.begin_phase();
    tag_a = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 3, 6));
    void'(send(10, 1, Ch, LineB, 3, 6));
    bench.run_phase();
    bench.begin_phase();
    tag_c = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 2, 1));
    expect_item(Ch, RefMessage, LineA, 2, 0, tag_c);
    for (int k = 0; k < 4; k++) expect_item(Ch, RefMessage, LineA, 3 + k, k, tag_a + k);
    bench.run_phase();
    bench.begin_phase();
    tag_d = bench.next_tag;
    void'(send(0, 0, Ch, LineA, 7, 2));
    for (int k = 0; k < 2; k++) expect_item(Ch, RefMessage, LineA, 7 + k, k, tag_d + k);
    bench.run_phase();

    bench.own_counters[Ch][RefMessages] = 8;
    bench.own_counters[Ch][RefDupB] = 4;
    bench.own_counters[Ch][RefRefused] = 4;
    bench.own_counters[Ch][RefGaps] = 1;
  endtask

  // the model's counters of a second-copy case against those worked out from the rule, so that a
  // case whose model outcome drifted does not pass on the design alone
  task automatic expect_model(input int ch, input longint messages, input longint dup_a,
                              input longint dup_b, input longint refused, input longint gaps);
    longint seen[5];
    longint want[5];
    bench.settle();
    seen = '{
        hfh_ref_seq_counter(ch, RefMessages),
        hfh_ref_seq_counter(ch, RefDupA),
        hfh_ref_seq_counter(ch, RefDupB),
        hfh_ref_seq_counter(ch, RefRefused),
        hfh_ref_seq_counter(ch, RefGaps)
    };
    want = '{messages, dup_a, dup_b, refused, gaps};
    if (seen != want)
      bench.fail($sformatf(
                 "channel %0d: the model counts MESSAGES, DUP_A, DUP_B, REFUSED, GAPS %p, the rule %p",
                 ch,
                 seen,
                 want
                 ));
  endtask

  // Line A's packet 5 to 10 above H has a flit bound of 9 and is cut after four messages, and
  // line B's whole copy follows two cycles behind, on a channel with the given reservation and no
  // cap. Until the cut, line B's copy of position 5 + n asks for its cell and line A's rest of
  // 8 - n cells beside the channel's use, which holds line A's n + 1 messages and the copies of
  // line B held so far. That is n + 10 cells while every copy is held, and 10 while none is. Line
  // A's packets 3 to 4 and 5 to 10 then complete the channel.
  task automatic second_copy_cut(input int ch, input int reserve);
    bench.commit(ch, 1'b1, 0, RefAb, RefNone, 200, 0, reserve, 0);
    bench.begin_phase();
    void'(send(0, 0, ch, LineA, 1, 2));
    void'(send(2, 1, ch, LineB, 1, 2));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, ch, LineA, 5, 6, 24, 4));
    void'(send(2, 1, ch, LineB, 5, 6));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, ch, LineA, 3, 2));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, ch, LineA, 5, 6));
    bench.run_phase();
  endtask

  // With a reservation of 12 every second copy fits, the last at exactly 12 cells, and line B's
  // copy of 5 to 10 stands after line A's cut.
  task automatic case_second_copy_fits();
    localparam int Ch = 38;
    if (bench.skipped("second copy fits")) return;
    $display("case second copy beside the rest of the other packet");
    second_copy_cut(Ch, 12);
    expect_model(Ch, 10, 6, 2, 0, 1);
  endtask

  // With a reservation of 9 line B's first copy asks for 10 cells, although its own cell would
  // fit. Copies 5 to 7 are duplicates, since line B's packet holds nothing yet, line B's copies
  // from 8 on follow the cut and stand, and line A's packet 5 to 10 fills 5 to 7.
  task automatic case_second_copy_refused();
    localparam int Ch = 39;
    if (bench.skipped("second copy refused")) return;
    $display("case second copy refused beside the rest of the other packet");
    second_copy_cut(Ch, 9);
    expect_model(Ch, 10, 3, 5, 0, 1);
  endtask

  // With a reservation of 11 line B's copies of 5 and 6 are held and its copy of 7 asks for 12
  // cells. It continues line B's run, so it is refused with the rest of the packet, four
  // messages in REFUSED, and line B's close holds 5 and 6 alone.
  task automatic case_second_copy_run_refused();
    localparam int Ch = 42;
    if (bench.skipped("second copy run refused")) return;
    $display("case second copy refused inside its own run");
    second_copy_cut(Ch, 11);
    expect_model(Ch, 10, 2, 2, 4, 1);
  endtask

  // Line A's packet 5 to 131 of 64-byte messages has a flit bound of exactly 255 and is cut after
  // three messages, so line B's copies of 5 and 6 are refused although the channel has room, and
  // are duplicates. Line B's copies from 7 on follow the cut and stand. On a second channel the
  // last message is 24 bytes long and the bound is 254, which leaves 253 cells of rest beside
  // line B's first copy, so every copy is held.
  task automatic case_second_copy_unbounded();
    localparam int Ch = 43;
    localparam int ChBounded = 61;
    localparam int Count = 127;
    if (bench.skipped("second copy unbounded")) return;
    $display("case second copy beside a packet without a bound");
    enable(Ch, 0, RefAb, 200);
    enable(ChBounded, 0, RefAb, 200);
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 1, 2));
    void'(send(40, 0, ChBounded, LineA, 1, 2));
    bench.run_phase();

    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 5, Count, 64, 3));
    void'(send(2, 1, Ch, LineB, 5, Count, 64));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 3, 4));
    bench.run_phase();

    bench.begin_phase();
    for (int line = 0; line < 2; line++) begin
      for (int k = 0; k < Count - 1; k++) bench.next_lengths.push_back(64);
      bench.next_lengths.push_back(24);
      void'(send(2 * line, line, ChBounded, line, 5, Count, 64, line == 0 ? 3 : -1));
    end
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, ChBounded, LineA, 3, 2));
    bench.run_phase();

    expect_model(Ch, 2 + 4 + Count - 2, 0, 2, 0, 1);
    expect_model(ChBounded, 2 + 2 + Count, 0, 0, 0, 1);
  endtask

  // A channel of reservation 2 and cap 11 holds packet 5 to 8 behind gap [3, 4]. Line A's packet
  // 9 to 14, cut after four messages, and line B's copy two cycles behind follow. Line B's copy
  // of 9 + n asks for its cell, the 5 + n cells in use and line A's rest of 8 - n cells, 14 in
  // all against the 13 of reserve and cap, so copies 9 to 11 are duplicates although the cell
  // alone fits the cap. Line B's copies from 12 on follow the cut and stand.
  task automatic case_second_copy_cap();
    localparam int Ch = 62;
    if (bench.skipped("second copy cap")) return;
    $display("case second copy refused at the cap");
    bench.commit(Ch, 1'b1, 0, RefAb, RefNone, 200, 0, 2, 11);
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 1, 2));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 5, 4));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 9, 6, 24, 4));
    void'(send(2, 1, Ch, LineB, 9, 6));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 3, 2));
    bench.run_phase();
    bench.begin_phase();
    void'(send(0, 0, Ch, LineA, 9, 3));
    bench.run_phase();
    expect_model(Ch, 14, 0, 3, 0, 2);
  endtask

  // random A/B feeds with skew, loss and different packet boundaries on both lines
  typedef struct {
    int at;
    int port;
    int ch;
    int line;
    longint position;
    int count;
  } request_t;

  task automatic case_random(input int round);
    int arb[RandomChannels] = '{RefAb, RefAb, RefAb, RefAOnly, RefAb, RefBOnly};
    int profile_of[RandomChannels] = '{0, 1, 0, 0, 2, 0};
    longint first[RandomChannels];
    request_t requests[$];
    int sizes[$];
    int ch;
    if (bench.skipped("random")) return;
    $display("case random, round %0d", round);
    if (bench.skipped("packet sequencing")) profile_of[4] = 0;
    for (int n = 0; n < RandomChannels; n++) begin
      ch = 16 + 8 * round + n;
      enable(ch, profile_of[n], arb[n], 3);
      first[n] = profile_of[n] == 1 ? 64'h0000_0000_FFFF_FF00 + longint'($urandom_range(200)) :
          longint'($urandom_range(1000000));
    end
    for (int n = 0; n < RandomChannels; n++) begin
      bit packet_mode;
      int skew;
      ch = 16 + 8 * round + n;
      packet_mode = profile_of[n] == 2;
      skew = $urandom_range(300);

      // packet mode shares one packet layout between the lines
      sizes.delete();
      for (int total = 0; total < RandomMessages;) begin
        int size;
        size = $urandom_range(1, 6);
        sizes.push_back(size);
        total += size;
      end
      for (int line = 0; line < 2; line++) begin
        int t;
        int port;
        longint position;
        int k;
        t = (line == 0) == ($urandom_range(1) == 0) ? 0 : skew;
        port = (line + n) % 2;
        position = first[n];
        k = 0;
        for (int total = 0; total < RandomMessages;) begin
          int size;
          size = packet_mode ? sizes[k] : $urandom_range(1, 6);
          k++;
          if ($urandom_range(99) >= LossPercent)
            requests.push_back('{t, port, ch, line, position, size});
          t += 12 * size + $urandom_range(60);
          position += packet_mode ? 1 : size;
          total += size;
          if ($urandom_range(99) < 5) begin
            requests.push_back('{t, port, ch, line, position, 0});
            t += 5;
          end
        end
        requests.push_back('{t + 20, port, ch, line, position, 0});
      end
    end
    requests.sort() with (item.at);
    bench.begin_phase();
    foreach (requests[k])
      void'(send(
          requests[k].at,
          requests[k].port,
          requests[k].ch,
          requests[k].line,
          requests[k].position,
          requests[k].count,
          0
      ));
    bench.run_phase(200);
    bench.settle();
    bench.ticks(4);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    bench.reset_bench(seed);
    bench.set_profile(0, 8, 1'b0, 1);
    bench.set_profile(1, 4, 1'b0, 1);
    bench.set_profile(2, 8, 1'b1, 1);

    // seq_packet_rules runs the cases of the two packet sequencing rules alone. The other cases
    // sit in the else branch because this process runs on after $finish until it waits.
    if (DrainLostPartOnly) begin
      case_drain_lost_part();
      bench.check_all();
      bench.summary("seq_drain_lost_part");
      $display("TEST PASSED");
      $finish;
    end else if (RecoveredPacketOnly) begin
      case_recovered_packet();
      case_recovered_duplicate();
      bench.check_all();
      bench.summary("seq_recovered_packet");
      $display("TEST PASSED");
      $finish;
    end else if (PacketRulesOnly) begin
      case_index_ahead();
      case_part_delivered_run();
      bench.check_all();
      bench.summary("seq_packet_rules");
      $display("TEST PASSED");
      $finish;
    end else begin
      run_judge();
    end
  end

  task automatic run_judge();
    case_order();
    case_fill();
    case_fifth_gap();
    case_heartbeat();
    case_abort();
    case_packet_abort();
    case_provisional_limit();
    case_long_short();
    case_aligned_burst();
    case_recovery_resend();
    case_snapshot_cut();
    case_gap_close_part();
    case_lost_part();
    case_both_lines_provisional();
    case_lead_change();
    case_abort_at_e();
    case_heartbeat_after_part();
    case_abort_in_gap_split();
    case_abort_in_gap_join();
    case_abort_in_gap_lost();
    case_abort_in_gap_recovered();
    case_recovery_run_cut();
    case_abort_in_gap_no_slot();
    case_abort_under_head_gap();
    case_quota_in_packet();
    case_other_line_aborted();
    case_other_line_aborted_packet();
    case_first_packet_aborted();
    case_first_packet_late_start();
    case_new_id_aborted();
    case_quota_other_holds();
    case_second_copy_fits();
    case_second_copy_refused();
    case_second_copy_run_refused();
    case_second_copy_unbounded();
    case_second_copy_cap();
    bench.check_all();

    bench.beat_stall_percent = 10;
    bench.neighbour.drain_pause_percent = 30;
    bench.neighbour.command_stall_percent = 20;
    for (int round = 0; round < 3; round++) begin
      case_random(round);
      bench.check_all();
    end

    bench.summary("seq_judge");
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
