module tb_top_reset_cells;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Total = HFH_CFG.num_cells;
  localparam int Profile = 3;
  localparam int Ring = 9;
  localparam int Window = 300;
  localparam int FirstChannel = 40;
  localparam int BigLength = 1024;
  localparam int BigCells = BigLength / 64;
  localparam int FillMessages = Total / BigCells / Ports;
  localparam int Beyond = 4;

  // channel k is fed on port k alone, lines A and B alternating
  function automatic int unsigned group_of(input int channel);
    return h.ip($sformatf("239.9.%0d.%0d", channel % 2, channel));
  endfunction

  task automatic configure();
    h.set_profile_mold(Profile);
    h.set_ring(Ring, 20);
    for (int k = 0; k < Ports; k++) begin
      automatic int channel = FirstChannel + k;
      h.map_group(k, group_of(channel), 39000 + channel, channel, k % 2);
      h.set_channel(channel, Profile, h.ArbAb, Window, h.RecoverNone, 3, 0, Total / 16);
      h.subscribe(Ring, channel, 1, h.UrgentGap);
      hfh_top_session(channel, 64'h5253_4345_4c4c_0000 | (h.cycle + k), 16'h0);
    end
    h.enable_ports(4'b1111);
  endtask

  // position 1 synchronizes, 2 is lost, and the run from 3 is held
  task automatic feed(input int first_port, input int last_port, input int count);
    for (int k = first_port; k <= last_port; k++) begin
      automatic int channel = FirstChannel + k;
      h.mac[k].push(h.packet(
                    k, channel, k % 2, Profile, 1, 1, 64, group_of(channel), 39000 + channel), 12);
      for (int i = 0; i < count; i++)
      h.mac[k].push(
          h.packet(
          k, channel, k % 2, Profile, 3 + i, 1, BigLength, group_of(channel), 39000 + channel), 12);
    end
  endtask

  task automatic cell_counts(output int committed, output int used, output int refused);
    logic [31:0] data;
    used = 0;
    refused = 0;
    h.reg_read(h.GlobalCommittedCells, data);
    committed = int'(data);
    for (int c = 0; c < HFH_CFG.num_channels; c++) begin
      h.reg_read(h.channel_base(c) + h.ChannelCellsUsed, data);
      used += int'(data);
      h.reg_read(h.channel_base(c) + h.ChannelRefused, data);
      refused += int'(data);
    end
  endtask

  initial
    if (h.selected("top_reset_cells")) begin
      automatic int seed;
      automatic int committed;
      automatic int used;
      automatic int refused;

      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      h.watchdog_limit = 600_000;
      hfh_top_reset();
      h.power_on();
      h.flush_ports();

      // a reset while every port is sending and the runs hold cells
      configure();
      feed(0, Ports - 1, 80);
      h.wait_cycles(6000);
      cell_counts(committed, used, refused);
      $display("before the reset: COMMITTED_CELLS %0d, CELLS_USED %0d in all", committed, used);
      if (used < Ports * 10 * BigCells)
        fail($sformatf("the runs hold only %0d cells before the reset", used));
      h.check_records(0);
      h.block_reset(5);
      h.wait_macs();
      cell_counts(committed, used, refused);
      if (committed != 0 || used != 0 || refused != 0)
        fail($sformatf(
             "after the reset COMMITTED_CELLS %0d, CELLS_USED %0d, REFUSED %0d in all",
             committed,
             used,
             refused
             ));

      // every cell is free again: three runs take three quarters of the pool, and the fourth fills it
      // to the total, beyond which its last messages are refused
      configure();
      feed(0, Ports - 2, FillMessages);
      h.wait_macs();
      feed(Ports - 1, Ports - 1, FillMessages + Beyond);
      h.wait_macs();
      h.wait_cycles(500);
      cell_counts(committed, used, refused);
      $display("after the fill: COMMITTED_CELLS %0d, CELLS_USED %0d, REFUSED %0d in all",
               committed, used, refused);
      if (committed != Total || used != Total || refused != Beyond)
        fail($sformatf(
             "the fill after the reset holds %0d cells of %0d, refused %0d", used, Total, refused));

      // the windows run out and every run drains
      h.wait_cycles((Window + 10) * 320);
      h.wait_quiet();
      h.check_records(1);
      for (int k = 0; k < Ports; k++) h.check_stats(FirstChannel + k);
      for (int p = 0; p < Ports; p++) h.check_port(p);
      h.check_ring(Ring);
      h.reg_expect(h.GlobalCommittedCells, 0, "COMMITTED_CELLS after the drains");
      h.finish();
    end

endmodule
