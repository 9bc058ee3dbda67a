module tb_top_quota_change;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Total = HFH_CFG.num_cells;
  localparam int Profile = 3;
  localparam int Ring = 9;
  localparam int Window = 100;
  localparam int Holder = 40;
  localparam int Raiser = 41;
  localparam int BigLength = 1024;
  localparam int BigCells = BigLength / 64;
  localparam int HeldMessages = 100;
  localparam int ReservedMessages = 20;
  localparam int ReserveBit = 6;
  localparam int ValueBit = 3;

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.7.%0d.%0d", line, channel));
  endfunction

  function automatic int port_of(input int channel, input int line);
    return (channel == Holder ? 0 : 2) + line;
  endfunction

  task automatic send(input int channel, input int line, input longint first, input int count,
                      input int length);
    int port = port_of(channel, line);
    int frame = h.packet(
        port, channel, line, Profile, first, count, length, group_of(channel, line), 37000 + channel
    );
    h.mac[port].push(frame, 12);
  endtask

  task automatic expect_register(input int address, input int value, input string what);
    logic [31:0] data;
    h.reg_read(address, data);
    if (int'(data) != value) fail($sformatf("%s reads %0d, expected %0d", what, data, value));
    $display("%s: %0d", what, data);
  endtask

  // a commit of a reservation, answered OKAY or refused with RESERVE
  task automatic commit_reserve(input int channel, input int reserve, input bit refused);
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] errors;

    // the model takes every arrival so far under the old settings
    h.check_records(0);
    h.reg_write(h.channel_base(channel) + h.ChannelReserve, reserve);
    h.reg_access(1, h.channel_base(channel) + h.ChannelCommit, 1, data, resp);
    if (refused) begin
      if (resp != RespSlvErr)
        fail($sformatf(
             "a raise of channel %0d to %0d was answered %0d, not SLVERR", channel, reserve, resp));
      h.reg_read(h.GlobalErrorStatus, errors);
      if (!errors[ReserveBit] || errors[ValueBit])
        fail($sformatf("ERROR_STATUS %h after a refused raise", errors));
      h.reg_write(h.GlobalErrorStatus, errors);
      h.reg_expect(h.GlobalErrorStatus, 0, "ERROR_STATUS after its clear");
      h.reg_expect(h.channel_base(channel) + h.ChannelCommit, 0, "COMMIT after a refused raise");
    end else begin
      int polls = 0;
      if (resp != RespOkay)
        fail($sformatf("a commit of channel %0d at %0d was answered %0d", channel, reserve, resp));
      do begin
        h.reg_read(h.channel_base(channel) + h.ChannelCommit, data);
        if (++polls > 1000) fail($sformatf("commit of channel %0d stays pending", channel));
      end while (data[1]);
      hfh_top_channel(channel, 1, Profile, h.ArbAb, h.RecoverNone, Window, 0, reserve, Total);
    end
  endtask

  // the committed count falls once the lowered reservation meets the use
  task automatic wait_committed(input int value, input string what);
    logic [31:0] data;
    int polls = 0;
    do begin
      h.reg_read(h.GlobalCommittedCells, data);
      if (++polls > 200)
        fail($sformatf("%s: COMMITTED_CELLS stays at %0d, not %0d", what, data, value));
    end while (int'(data) != value);
    $display("%s: COMMITTED_CELLS %0d after %0d reads", what, data, polls);
  endtask

  initial
    if (h.selected("top_quota_change")) begin
      automatic int seed;
      automatic int in_use;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 400_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      h.set_profile_mold(Profile);
      h.set_ring(Ring, 20);
      for (int k = 0; k < 2; k++) begin
        automatic int channel = k == 0 ? Holder : Raiser;
        h.map_group(port_of(channel, 0), group_of(channel, 0), 37000 + channel, channel, h.LineA);
        h.map_group(port_of(channel, 1), group_of(channel, 1), 37000 + channel, channel, h.LineB);
        h.set_channel(channel, Profile, h.ArbAb, Window, h.RecoverNone, 3, 0, Total / 16);
        h.subscribe(Ring, channel, 1, h.UrgentGap);
        hfh_top_session(channel, 64'h5155_4f54_4100_0000 | longint'(channel), 16'h0);
      end
      h.enable_ports(4'b1111);

      // the holder keeps a run behind a one-message gap
      send(Holder, h.LineA, 1, 1, 64);
      send(Holder, h.LineB, 1, 1, 64);
      send(Raiser, h.LineA, 1, 1, 64);
      send(Raiser, h.LineB, 1, 1, 64);
      h.wait_macs();
      h.wait_cycles(500);
      for (int i = 0; i < HeldMessages; i++) send(Holder, h.LineA, 3 + i, 1, BigLength);
      h.wait_macs();
      h.wait_cycles(500);
      in_use = HeldMessages * BigCells;
      expect_register(h.channel_base(Holder) + h.ChannelCellsUsed, in_use,
                      "CELLS_USED of the holder");
      expect_register(h.GlobalCommittedCells, in_use, "COMMITTED_CELLS with the run held");

      // a raise one cell beyond the total less the committed count is refused, one at it is taken
      commit_reserve(Raiser, Total - in_use + 1, 1);
      expect_register(h.GlobalCommittedCells, in_use, "COMMITTED_CELLS after the refused raise");
      commit_reserve(Raiser, Total - in_use, 0);
      h.wait_cycles(10);
      expect_register(h.GlobalCommittedCells, Total, "COMMITTED_CELLS after the raise");

      // the pool is committed: the holder is refused, the raised reservation is granted
      send(Holder, h.LineA, 3 + HeldMessages, 1, BigLength);
      for (int i = 0; i < ReservedMessages; i++) send(Raiser, h.LineA, 3 + i, 1, BigLength);
      h.wait_macs();
      h.wait_cycles(500);
      expect_register(h.channel_base(Holder) + h.ChannelRefused, 1, "REFUSED of the holder");
      expect_register(h.channel_base(Raiser) + h.ChannelCellsUsed, ReservedMessages * BigCells,
                      "CELLS_USED within the raised reservation");
      expect_register(h.channel_base(Raiser) + h.ChannelRefused, 0, "REFUSED of the raiser");
      expect_register(h.GlobalCommittedCells, Total, "COMMITTED_CELLS at the total");

      // a lowered reservation follows the use down, and the holder is granted again
      commit_reserve(Raiser, 0, 0);
      wait_committed(in_use + ReservedMessages * BigCells, "lowered reservation");
      send(Holder, h.LineA, 4 + HeldMessages, 1, BigLength);
      h.wait_macs();
      h.wait_cycles(500);
      expect_register(h.channel_base(Holder) + h.ChannelCellsUsed, in_use + BigCells,
                      "CELLS_USED of the holder after the lowering");
      h.check_records(0);

      // the windows run out, the runs drain and the gaps end in GAP records
      h.wait_cycles((Window + 10) * 320);
      h.wait_quiet();
      h.check_records(1);
      h.check_stats(Holder);
      h.check_stats(Raiser);
      for (int p = 0; p < Ports; p++) h.check_port(p);
      h.check_ring(Ring);
      expect_register(h.GlobalCommittedCells, 0, "COMMITTED_CELLS after the drains");
      h.finish();
    end

endmodule
