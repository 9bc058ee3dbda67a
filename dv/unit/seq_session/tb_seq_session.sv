module tb_seq_session;
  import hfh_pkg::*;
  import hfh_ref_seq_pkg::*;

  localparam logic [SessionW-1:0] SessionOne = 80'h3130_3030_3030_4E4F_4953;
  localparam logic [SessionW-1:0] SessionTwo = 80'h3230_3030_3030_4E4F_4953;
  localparam logic [SessionW-1:0] SessionThree = 80'h3330_3030_3030_4E4F_4953;
  localparam logic [SessionW-1:0] SessionCorrupt = 80'h3130_3030_3031_4E4F_4953;
  localparam int LineA = 0;
  localparam int LineB = 1;

  hfh_tb_seq_bench #(.WatchdogCycles(3000000)) bench ();

  int seed = 1;

  function automatic int send(input int at, input int port, input int ch, input int line,
                              input logic [SessionW-1:0] session, input longint position,
                              input int count, input int abort_after = -1);
    return bench.add_packet(at, port, ch, line, session, position, count, 24, abort_after);
  endfunction

  // both lines carry positions first to last of a session in packets of size, from at
  function automatic int feed(input int at, input int port, input int ch, input int line,
                              input logic [SessionW-1:0] session, input longint first,
                              input longint last, input int size);
    int t;
    t = at;
    for (longint p = first; p <= last; p += size)
    t = send(t + 4, port, ch, line, session, p, int'(last - p + 1 < size ? last - p + 1 : size));
    return t;
  endfunction

  // A loses the end of the session and changes at once, B lags and still carries it
  task automatic case_lagging_line();
    if (bench.skipped("lagging line")) return;
    $display("case lagging line");
    bench.commit(1, 1'b1, 0, RefAb, RefNone, 20);
    bench.begin_phase();
    void'(feed(0, 0, 1, LineA, SessionOne, 1, 25, 5));
    void'(feed(300, 0, 1, LineA, SessionTwo, 1, 10, 5));
    void'(feed(400, 1, 1, LineB, SessionOne, 1, 30, 5));
    void'(feed(900, 1, 1, LineB, SessionTwo, 1, 10, 5));
    void'(send(1100, 1, 1, LineB, SessionOne, 31, 1));
    bench.run_phase();
  endtask

  // the hold ends when the session timer expires
  task automatic case_timer();
    if (bench.skipped("hold ended by the timer")) return;
    $display("case hold ended by the timer");
    bench.commit(2, 1'b1, 0, RefAb, RefNone, 3);
    bench.begin_phase();
    void'(feed(0, 0, 2, LineA, SessionOne, 1, 10, 5));
    void'(feed(10, 1, 2, LineB, SessionOne, 1, 10, 5));
    void'(feed(300, 0, 2, LineA, SessionTwo, 1, 5, 5));
    bench.run_phase();
    bench.settle();
    bench.ticks(4);
    bench.begin_phase();
    void'(feed(0, 0, 2, LineA, SessionTwo, 6, 8, 3));
    void'(feed(0, 1, 2, LineB, SessionTwo, 1, 8, 4));
    bench.run_phase();
  endtask

  // the hold ends when the other line goes down, and a gap opened then skips its window
  task automatic case_line_down();
    if (bench.skipped("hold ended by line down")) return;
    $display("case hold ended by line down");
    bench.commit(3, 1'b1, 0, RefAb, RefNone, 50, 3);
    bench.begin_phase();
    void'(feed(0, 0, 3, LineA, SessionOne, 1, 10, 5));
    void'(feed(10, 1, 3, LineB, SessionOne, 1, 10, 5));
    void'(feed(300, 0, 3, LineA, SessionTwo, 1, 5, 5));
    bench.run_phase();
    bench.settle();
    bench.ticks(4);
    bench.begin_phase();
    void'(send(0, 0, 3, LineA, SessionTwo, 8, 2));
    bench.run_phase();
  endtask

  // a third id during the hold is stale, the old session is still served
  task automatic case_stale_in_hold();
    if (bench.skipped("stale ids during the hold")) return;
    $display("case stale ids during the hold");
    bench.commit(4, 1'b1, 0, RefAb, RefNone, 50);
    bench.begin_phase();
    void'(feed(0, 0, 4, LineA, SessionOne, 1, 10, 5));
    void'(feed(10, 1, 4, LineB, SessionOne, 1, 10, 5));
    void'(feed(300, 0, 4, LineA, SessionTwo, 1, 3, 3));
    void'(send(400, 1, 4, LineB, SessionThree, 1, 2));
    void'(send(450, 1, 4, LineB, SessionOne, 11, 2));
    void'(feed(500, 1, 4, LineB, SessionTwo, 1, 3, 3));
    void'(send(600, 1, 4, LineB, SessionOne, 13, 1));
    bench.run_phase();
  endtask

  // the pending session opens its own gap, filled by the other line after the change
  task automatic case_pending_gap();
    if (bench.skipped("gap in the pending session")) return;
    $display("case gap in the pending session");
    bench.commit(5, 1'b1, 0, RefAb, RefNone, 50);
    bench.begin_phase();
    void'(feed(0, 0, 5, LineA, SessionOne, 1, 10, 5));
    void'(feed(10, 1, 5, LineB, SessionOne, 1, 10, 5));
    void'(send(300, 0, 5, LineA, SessionTwo, 1, 3));
    void'(send(340, 0, 5, LineA, SessionTwo, 7, 3));
    void'(send(500, 1, 5, LineB, SessionTwo, 1, 2));
    void'(send(540, 1, 5, LineB, SessionTwo, 3, 7));
    bench.run_phase();
  endtask

  // a change while a gap has a request outstanding reports it lost and cancels the contexts
  task automatic case_request_outstanding();
    if (bench.skipped("change with a request outstanding")) return;
    $display("case change with a request outstanding");
    bench.commit(6, 1'b1, 0, RefAb, RefRequest, 2);
    bench.begin_phase();
    void'(feed(0, 0, 6, LineA, SessionOne, 1, 10, 5));
    void'(feed(10, 1, 6, LineB, SessionOne, 1, 10, 5));
    void'(send(200, 0, 6, LineA, SessionOne, 13, 3));
    void'(send(210, 1, 6, LineB, SessionOne, 13, 3));
    bench.run_phase();
    bench.settle();
    bench.ticks(3);
    if (bench.neighbour.recov_events[RECOV_PENDING] == 0)
      bench.fail("no RECOV_PENDING for an expired gap of a REQUEST channel");
    bench.begin_phase();
    void'(send(0, 0, 6, LineA, SessionTwo, 1, 3));
    void'(send(40, 1, 6, LineB, SessionTwo, 1, 3));
    bench.run_phase();
    if (bench.neighbour.recov_events[RECOV_CANCEL] == 0)
      bench.fail("no RECOV_CANCEL at the session change");
  endtask

  // a change while a long run drains waits for it
  task automatic case_change_draining();
    if (bench.skipped("change while draining")) return;
    $display("case change while draining");
    bench.commit(7, 1'b1, 0, RefAb, RefNone, 50);
    bench.begin_phase();
    void'(send(0, 0, 7, LineA, SessionOne, 1, 5));
    void'(feed(60, 0, 7, LineA, SessionOne, 9, 80, 8));
    void'(send(900, 1, 7, LineB, SessionOne, 1, 8));
    void'(send(940, 0, 7, LineA, SessionTwo, 1, 4));
    void'(send(945, 1, 7, LineB, SessionTwo, 1, 4));
    bench.run_phase();
  endtask

  // single-line modes change at once, lose gaps at once and ignore the other line
  task automatic case_single_line();
    if (bench.skipped("A only")) return;
    $display("case A only");
    bench.commit(8, 1'b1, 0, RefAOnly, RefNone, 50);
    bench.begin_phase();
    void'(send(0, 0, 8, LineA, SessionOne, 1, 7));
    void'(send(60, 0, 8, LineA, SessionOne, 10, 3));
    void'(feed(10, 1, 8, LineB, SessionOne, 1, 12, 4));
    void'(send(200, 0, 8, LineA, SessionTwo, 1, 3));
    void'(send(260, 1, 8, LineB, SessionTwo, 1, 3));
    bench.run_phase();
  endtask

  // a frame whose session id is corrupted is aborted before it can change or start a session
  task automatic case_corrupted_session();
    if (bench.skipped("corrupted session frame")) return;
    $display("case corrupted session frame");
    bench.commit(9, 1'b1, 0, RefAb, RefNone, 50);
    bench.commit(10, 1'b1, 0, RefAb, RefNone, 50);
    bench.begin_phase();
    void'(feed(0, 0, 9, LineA, SessionOne, 1, 5, 5));
    void'(feed(10, 1, 9, LineB, SessionOne, 1, 5, 5));
    void'(send(100, 0, 9, LineA, SessionCorrupt, 6, 3, 2));
    void'(send(160, 1, 9, LineB, SessionOne, 6, 3));
    void'(send(200, 0, 9, LineA, SessionOne, 9, 2));
    void'(send(300, 0, 10, LineA, SessionCorrupt, 1, 4, 1));
    void'(send(360, 0, 10, LineA, SessionOne, 1, 3));
    void'(send(380, 1, 10, LineB, SessionOne, 1, 4));
    bench.run_phase();
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    bench.reset_bench(seed);
    bench.set_profile(0, 8, 1'b0, 1);

    case_lagging_line();
    case_timer();
    case_line_down();
    case_stale_in_hold();
    case_pending_gap();
    case_request_outstanding();
    case_change_draining();
    case_single_line();
    case_corrupted_session();
    bench.check_all();

    bench.summary("seq_session");
    $display("TEST PASSED");
    $finish;
  end

endmodule
