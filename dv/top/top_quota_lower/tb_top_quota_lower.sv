module tb_top_quota_lower;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Profile = 3;
  localparam int Window = 65535;
  localparam int CapChannel = 40;
  localparam int ReserveChannel = 41;
  localparam int MessageBytes = 24;
  localparam int PacketMessages = 40;
  localparam int FilledCells = 1024;
  localparam int SettleCycles = 16;
  localparam int WatchCycles = 4000;
  localparam int FillCycles = 50_000;

  bit streaming[64];
  longint next_sequence[64];

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.9.%0d.%0d", line, channel));
  endfunction

  function automatic int port_of(input int channel, input int line);
    return (channel == CapChannel ? 0 : 2) + line;
  endfunction

  function automatic void send(input int channel, input int line, input longint first,
                               input int count);
    int port = port_of(channel, line);
    h.mac[port].push(h.packet(
                     port,
                     channel,
                     line,
                     Profile,
                     first,
                     count,
                     MessageBytes,
                     group_of(
                         channel, line
                     ),
                     38000 + channel
                     ));
  endfunction

  // Lines A and B carry alternate packets at line rate, and every message above the gap is held.
  task automatic stream(input int channel);
    int line = 0;
    while (streaming[channel]) begin
      if (h.mac[port_of(channel, line)].queue.size() < 2) begin
        send(channel, line, next_sequence[channel], PacketMessages);
        next_sequence[channel] += PacketMessages;
        line = 1 - line;
      end
      @(posedge h.clk);
    end
  endtask

  task automatic cells(input int channel, output logic [31:0] used, output logic [31:0] refused);
    h.reg_read(h.channel_base(channel) + h.ChannelCellsUsed, used);
    h.reg_read(h.channel_base(channel) + 'h54, refused);
  endtask

  // fills the channel behind a gap, lowers its limit below the use, and watches the use
  task automatic lower(input int channel, input int reserve_kib, input int cap_kib,
                       input int lower_reserve_kib, input int lower_cap_kib, input string what);
    logic [31:0] used;
    logic [31:0] refused;
    logic [31:0] used_after;
    logic [31:0] refused_after;
    logic [31:0] used_start;
    logic [31:0] refused_start;
    longint start;
    longint watch_start;
    h.set_channel(channel, Profile, h.ArbAb, Window, h.RecoverNone, 3, reserve_kib, cap_kib);
    hfh_top_session(channel, 64'h4c4f_5752_0000_0000 | longint'(channel), 16'h0);
    send(channel, h.LineA, 1, PacketMessages);
    send(channel, h.LineB, 1, PacketMessages);
    next_sequence[channel] = 1 + 2 * PacketMessages;
    streaming[channel] = 1;
    fork
      stream(channel);
    join_none

    start = h.cycle;
    do begin
      h.wait_cycles(64);
      cells(channel, used, refused);
      if (h.cycle > start + FillCycles) begin
        logic [31:0] messages;
        logic [31:0] gaps;
        logic [31:0] lost;
        logic [31:0] state;
        h.reg_read(h.channel_base(channel) + h.ChannelMessages, messages);
        h.reg_read(h.channel_base(channel) + h.ChannelGaps, gaps);
        h.reg_read(h.channel_base(channel) + h.ChannelLost, lost);
        h.reg_read(h.channel_base(channel) + h.ChannelState, state);
        h.show_counts(ReserveChannel + 1, Ports);
        fail($sformatf(
             "%s: CELLS_USED %0d after %0d cycles of holds, short of %0d (REFUSED %0d, MESSAGES %0d, GAPS %0d, LOST %0d, STATE %h, next position %0d)",
             what,
             used,
             h.cycle - start,
             FilledCells,
             refused,
             messages,
             gaps,
             lost,
             state,
             next_sequence[channel]
             ));
      end
    end while (used < FilledCells);
    start = h.cycle;
    used_start = used;
    refused_start = refused;
    h.wait_cycles(1000);
    cells(channel, used, refused);
    $display("%s: %0d cells held and %0d refused in %0d cycles before the change", what,
             used - used_start, refused - refused_start, h.cycle - start);

    h.set_channel(channel, Profile, h.ArbAb, Window, h.RecoverNone, 3, lower_reserve_kib,
                  lower_cap_kib);
    h.wait_cycles(SettleCycles);
    cells(channel, used, refused);
    watch_start = h.cycle;
    h.wait_cycles(WatchCycles);
    cells(channel, used_after, refused_after);
    streaming[channel] = 0;
    $display("%s: CELLS_USED %0d to %0d and REFUSED %0d to %0d over %0d cycles after the commit",
             what, used, used_after, refused, refused_after, h.cycle - watch_start);
    if (refused_after == refused) fail($sformatf("%s: the channel stopped asking for cells", what));
    if (used_after != used)
      fail($sformatf(
           "%s: CELLS_USED grew from %0d to %0d above a limit of %0d cells after the commit",
           what,
           used,
           used_after,
           (lower_reserve_kib + lower_cap_kib) * 16
           ));
  endtask

  logic [31:0] port_drops_start[Ports][12];

  task automatic read_port_drops(output logic [31:0] drops[Ports][12]);
    for (int p = 0; p < Ports; p++)
      for (int reason = 0; reason < 12; reason++)
        h.reg_read(h.port_base(p) + 'h40 + 4 * reason, drops[p][reason]);
  endtask

  // 24-byte messages at line rate are handled on every port, so no frame may be dropped
  task automatic no_port_drops();
    logic [31:0] drops[Ports][12];
    read_port_drops(drops);
    for (int p = 0; p < Ports; p++)
      for (int reason = 0; reason < 12; reason++)
        if (drops[p][reason] != port_drops_start[p][reason])
          fail($sformatf(
               "port %0d drop counter %0d went from %0d to %0d",
               p,
               reason,
               port_drops_start[p][reason],
               drops[p][reason]
               ));
  endtask

  // The flush frees the held cells one at a time in the discard walker, so CELLS_USED falls to
  // 0 over about one cycle per cell after the commit.
  task automatic switch_off(input int channel);
    int base = h.channel_base(channel);
    logic [31:0] used;
    logic [31:0] refused;
    longint start;
    longint limit;
    cells(channel, used, refused);
    limit = 2 * longint'(used) + 1000;
    h.reg_write(base + h.ChannelControl, Profile << 4);
    start = h.cycle;
    h.commit_channel(channel);
    hfh_top_channel(channel, 0, Profile, h.ArbAb, h.RecoverNone, Window, 0, 0, 0);
    do begin
      cells(channel, used, refused);
      if (used != 0 && h.cycle > start + limit)
        fail($sformatf(
             "channel %0d CELLS_USED %0d at %0d cycles after the disable", channel, used, limit));
    end while (used != 0);
    $display("channel %0d: CELLS_USED 0 at %0d cycles after the disable", channel, h.cycle - start);
  endtask

  initial
    if (h.selected("top_quota_lower")) begin
      automatic int seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 400_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      for (int line = 0; line < 2; line++) begin
        h.map_group(port_of(CapChannel, line), group_of(CapChannel, line), 38000 + CapChannel,
                    CapChannel, line);
        h.map_group(port_of(ReserveChannel, line), group_of(ReserveChannel, line),
                    38000 + ReserveChannel, ReserveChannel, line);
      end
      h.enable_ports(4'b1111);
      read_port_drops(port_drops_start);

      // the cap lowered to zero above a reservation of 16 cells
      lower(CapChannel, 1, 256, 1, 0, "lowered cap");
      // the reservation lowered to 16 cells with no cap
      lower(ReserveChannel, 256, 0, 1, 0, "lowered reservation");

      h.wait_macs();
      no_port_drops();
      switch_off(CapChannel);
      switch_off(ReserveChannel);
      h.finish();
    end

endmodule
