module tb_ram_sp;

  localparam int unsigned Depth = 40;
  localparam int unsigned Width = 29;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 30000;

  logic             clk;
  logic             enable;
  logic             write;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] write_data;
  logic [Width-1:0] read_data;

  hfh_ram_sp #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) dut (
      .clk_i       (clk),
      .enable_i    (enable),
      .write_i     (write),
      .addr_i      (addr),
      .write_data_i(write_data),
      .read_data_o (read_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // cycle watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // reference contents, valid once written
  logic [Width-1:0] model             [Depth];
  bit               known             [Depth];

  // run statistics
  int               seed;
  int               read_checks = 0;
  int               hold_checks = 0;

  // what the previous cycle asked of the port
  bit               last_read;
  bit               last_write;
  bit               last_known;
  logic [Width-1:0] expected;
  logic [Width-1:0] data_before_write;

  function automatic logic [AddrW-1:0] random_addr(input int unsigned span);
    return AddrW'($urandom_range(span - 1));
  endfunction

  task automatic step(input bit do_enable, input bit do_write, input logic [AddrW-1:0] address);
    @(negedge clk);

    // one-cycle read, and a write leaves the read data alone
    if (last_read && last_known) begin
      if (read_data !== expected) begin
        $display("TEST FAILED: cycle %0d read data %h, expected %h", cycle, read_data, expected);
        $fatal(1);
      end
      read_checks++;
    end
    if (last_write) begin
      if (read_data !== data_before_write) begin
        $display("TEST FAILED: cycle %0d write changed read data from %h to %h", cycle,
                 data_before_write, read_data);
        $fatal(1);
      end
      hold_checks++;
    end

    enable = do_enable;
    write = do_write;
    addr = address;
    write_data = Width'({$urandom, $urandom});

    last_read = do_enable && !do_write;
    last_write = do_enable && do_write;
    last_known = known[address];
    expected = model[address];
    data_before_write = read_data;
    if (do_enable && do_write) begin
      model[address] = write_data;
      known[address] = 1'b1;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));

    enable = 1'b0;
    write = 1'b0;
    addr = '0;
    write_data = '0;
    last_read = 1'b0;
    last_write = 1'b0;
    last_known = 1'b0;
    expected = '0;
    data_before_write = '0;
    for (int i = 0; i < Depth; i++) known[i] = 1'b0;

    // fill every address once
    for (int i = 0; i < Depth; i++) step(1'b1, 1'b1, AddrW'(i));

    // read, write the same address, read again
    for (int i = 0; i < 200; i++) begin
      logic [AddrW-1:0] address;
      address = random_addr(Depth);
      step(1'b1, 1'b0, address);
      step(1'b1, 1'b1, address);
      step(1'b1, 1'b0, address);
    end

    // random traffic on a narrow window, then on the whole depth
    for (int i = 0; i < Cycles / 2; i++) begin
      step($urandom_range(3) != 0, $urandom_range(1) == 1, random_addr(4));
    end
    for (int i = 0; i < Cycles / 2; i++) begin
      step($urandom_range(3) != 0, $urandom_range(2) == 0, random_addr(Depth));
    end

    step(1'b0, 1'b0, '0);
    step(1'b0, 1'b0, '0);

    $display("read checks %0d, write hold checks %0d", read_checks, hold_checks);
    if (read_checks < Cycles / 4 || hold_checks < Cycles / 4) begin
      $display("TEST FAILED: too few checks");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
