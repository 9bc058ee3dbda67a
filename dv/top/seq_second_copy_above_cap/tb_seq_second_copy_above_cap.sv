module tb_seq_second_copy_above_cap;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;
  import hfh_tb_recov_pkg::*;

  localparam int Profile = 2;
  localparam int Ring = 10;
  localparam int UdpBase = 37000;
  localparam int Tick = 256;
  localparam int Window = 40;
  localparam int LineSpacing = 60;
  localparam int CutLead = 4;
  localparam int ShortBytes = 5;
  localparam int ReserveKib = 16;
  localparam int CapKib = 1;
  localparam int Channel = 50;
  localparam longint Session = 64'h4341_5043_454c_0000;

  hfh_tb_recov r ();
  hfh_tb_model_tap tap;

  int length_of[longint];

  always @(posedge h.clk) if (tap != null) tap.cycle = h.cycle;

  function automatic int unsigned group_of(input int line);
    return h.ip($sformatf("239.26.%0d.%0d", line, Channel));
  endfunction

  function automatic string line_name(input int line);
    return line == LineA ? "A" : line == LineB ? "B" : line == LineR ? "R" : "-";
  endfunction

  // one packet of count messages from first on a line, optionally ending short bytes into its last
  // message with a MAC error
  task automatic send(input int line, input longint first, input int count,
                      input int short_bytes = 0);
    int frame;
    hfh_top_session(Channel, Session, 16'h0);
    hfh_top_build_begin(line, Channel, line, Profile, first);
    for (int i = 0; i < count; i++)
      if (hfh_top_build_message(length_of[first+i]) == 0) fail("message does not fit");
    if (short_bytes > 0) hfh_top_build_split(count - 1, length_of[first+count-1] - short_bytes);
    frame = hfh_top_build_end(group_of(line), UdpBase + Channel, 0);
    h.mac[line].push(frame, 0, short_bytes > 0);
  endtask

  // line A's copy first, line B's after a lead
  task automatic send_both(input longint first, input int count, input int lead,
                           input int short_bytes = 0);
    send(h.LineA, first, count, short_bytes);
    h.wait_cycles(lead);
    send(h.LineB, first, count);
    h.wait_macs();
    h.wait_cycles(LineSpacing);
  endtask

  task automatic expect_counter(input int offset, input string name, input longint value);
    logic [31:0] seen;
    h.reg_read(h.channel_base(Channel) + offset, seen);
    if (seen != 32'(value)) fail($sformatf("%s %0d, expected %0d", name, seen, value));
  endtask

  // Positions 1 to 8 on both lines and 9 to 16 lost on both, so 17 to 56 wait behind the gap in
  // 40 cells, far above the cap of 16. Line A's copy of 57 to 64 ends five bytes short with a MAC
  // error and line B's whole copy starts four cycles later, then 65 to 72 follow on both lines.
  task automatic run();
    int gaps = 0;
    int sessions = 0;
    longint next = 1;
    logic [31:0] drops;
    logic [31:0] cells;

    for (int line = 0; line < 2; line++)
      h.map_group(line, group_of(line), UdpBase + Channel, Channel, line);
    h.set_channel(Channel, Profile, h.ArbAb, Window, h.RecoverNone, 1, ReserveKib, CapKib);
    h.subscribe(Ring, Channel, 2, 0);

    for (longint s = 1; s <= 72; s++) length_of[s] = $urandom_range(24, 60);
    h.wait_cycles(100);

    send_both(1, 8, LineSpacing);
    for (longint s = 17; s <= 56; s += 8) send_both(s, 8, LineSpacing);
    h.wait_cycles(100);
    h.reg_read(h.channel_base(Channel) + h.ChannelCellsUsed, cells);
    $display("CELLS_USED %0d behind the gap", cells);
    if (cells != 40) fail($sformatf("CELLS_USED %0d behind the gap, expected 40", cells));

    send_both(57, 8, CutLead, ShortBytes);
    send_both(65, 8, LineSpacing);
    h.wait_cycles((Window + 2) * Tick);
    r.wait_idle();

    // GAP [9, 16] alone, then every position once, 57 to 64 from line B
    foreach (tap.seen[i])
      if (tap.seen[i].channel == Channel) begin
        case (tap.seen[i].kind)
          KindSession: sessions++;
          KindGap: begin
            $display("GAP record [%0d, %0d]", tap.seen[i].position, tap.seen[i].last_position);
            if (gaps > 0 || tap.seen[i].position != 9 || tap.seen[i].last_position != 16 ||
                next != 9)
              fail($sformatf(
                   "GAP record [%0d, %0d] after position %0d",
                   tap.seen[i].position,
                   tap.seen[i].last_position,
                   next - 1
                   ));
            gaps++;
            next = 17;
          end
          KindMessage: begin
            automatic int want_line = next >= 57 && next <= 64 ? LineB : LineA;
            if (tap.seen[i].position != next || tap.seen[i].line != want_line)
              fail($sformatf(
                   "message record at %0d from line %s, expected %0d from line %s",
                   tap.seen[i].position,
                   line_name(
                       tap.seen[i].line
                   ),
                   next,
                   line_name(
                       want_line
                   )
                   ));
            next++;
          end
          default: fail($sformatf("record of kind %0d", tap.seen[i].kind));
        endcase
      end
    $display("up to position %0d, %0d GAP records", next - 1, gaps);
    if (sessions != 1 || next != 73 || gaps != 1)
      fail($sformatf(
           "%0d SESSION records, %0d GAP records, positions up to %0d", sessions, gaps, next - 1));

    // line B's copies of every position but 57 to 64 are the only duplicates
    expect_counter(h.ChannelDupA, "DUP_A", 0);
    expect_counter(h.ChannelDupB, "DUP_B", 56);
    expect_counter(h.ChannelRefused, "REFUSED", 0);
    expect_counter(h.ChannelGaps, "GAPS", 1);
    expect_counter(h.ChannelLost, "LOST", 1);
    h.reg_read(h.ring_base(Ring) + h.RingDrops, drops);
    if (drops != 0) fail($sformatf("ring %0d DROPS %0d", Ring, drops));

    // the model runs up to the current cycle in the record check, so it must come first
    h.check_records(0);
    if (hfh_top_stat(
            Channel, StatDupB
        ) != 56 || hfh_top_stat(
            Channel, StatRefused
        ) != 0 || hfh_top_stat(
            Channel, StatLost
        ) != 1)
      fail($sformatf(
           "the model predicts DUP_B %0d REFUSED %0d LOST %0d",
           hfh_top_stat(
               Channel, StatDupB
           ),
           hfh_top_stat(
               Channel, StatRefused
           ),
           hfh_top_stat(
               Channel, StatLost
           )
           ));
    h.check_stats(Channel);
  endtask

  initial
    if (h.selected("seq_second_copy_above_cap")) begin
      automatic int seed;
      automatic logic [31:0] mac_errors;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 200_000;
      r.bring_up(1);
      tap = new(r.server);
      h.host.tap = tap;
      r.server.model = 1;
      hfh_top_shadow(0);

      h.reg_write(h.GlobalTickPeriod, Tick);
      hfh_top_tick_period(Tick);
      h.reg_expect(h.GlobalTickPeriod, Tick, "TICK_PERIOD");
      h.set_profile_mold(Profile);
      h.set_ring(Ring, 16);
      h.enable_ports(4'b0011);

      run();

      h.reg_read(h.port_base(0) + 'h40 + 4 * 7, mac_errors);
      if (mac_errors != 1) fail($sformatf("port 0 MAC_ERROR %0d, expected 1", mac_errors));
      for (int p = 0; p < 2; p++) h.check_port(p);
      h.check_ring(Ring);
      h.finish();
    end

endmodule
