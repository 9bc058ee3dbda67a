module tb_ram_1r1w;

  localparam int unsigned Depth = 48;
  localparam int unsigned Width = 37;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 30000;

  logic             clk;
  logic             write;
  logic [AddrW-1:0] write_addr;
  logic [Width-1:0] write_data;
  logic             read;
  logic [AddrW-1:0] read_addr;
  logic [Width-1:0] read_data;

  hfh_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) dut (
      .clk_i       (clk),
      .write_i     (write),
      .write_addr_i(write_addr),
      .write_data_i(write_data),
      .read_i      (read),
      .read_addr_i (read_addr),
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
  logic [Width-1:0] model          [Depth];
  bit               known          [Depth];

  // run statistics
  int               seed;
  int               checks = 0;
  int               collisions = 0;
  int               forwarded = 0;

  // read issued in the previous cycle
  bit               expect_valid;
  bit               expect_known;
  logic [Width-1:0] expected;

  function automatic logic [AddrW-1:0] random_addr(input int unsigned span);
    return AddrW'($urandom_range(span - 1));
  endfunction

  function automatic logic [Width-1:0] random_data();
    return Width'({$urandom, $urandom});
  endfunction

  task automatic step(input bit do_write, input logic [AddrW-1:0] waddr, input bit do_read,
                      input logic [AddrW-1:0] raddr);
    @(negedge clk);

    // check the read issued in the previous cycle
    if (expect_valid && expect_known) begin
      if (read_data !== expected) begin
        $display("TEST FAILED: cycle %0d read data %h, expected %h", cycle, read_data, expected);
        $fatal(1);
      end
      checks++;
    end

    write = do_write;
    write_addr = waddr;
    write_data = random_data();
    read = do_read;
    read_addr = raddr;

    // a read sees the contents before this cycle's write
    expect_valid = do_read;
    expect_known = do_read && known[raddr];
    expected = model[raddr];
    if (do_read && do_write && raddr == waddr) collisions++;
    if (do_write) begin
      model[waddr] = write_data;
      known[waddr] = 1'b1;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));

    write = 1'b0;
    read = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;
    expect_valid = 1'b0;
    expect_known = 1'b0;
    expected = '0;
    for (int i = 0; i < Depth; i++) known[i] = 1'b0;

    // fill every address once
    for (int i = 0; i < Depth; i++) step(1'b1, AddrW'(i), 1'b0, '0);

    // write followed by a read of the same address
    for (int i = 0; i < 200; i++) begin
      logic [AddrW-1:0] addr;
      addr = random_addr(Depth);
      step(1'b1, addr, 1'b0, '0);
      step(1'b0, '0, 1'b1, addr);
      forwarded++;
    end

    // random traffic on a narrow window to force collisions
    for (int i = 0; i < Cycles / 2; i++) begin
      step($urandom_range(1) == 1, random_addr(4), $urandom_range(1) == 1, random_addr(4));
    end

    // random traffic on the whole depth
    for (int i = 0; i < Cycles / 2; i++) begin
      step($urandom_range(3) != 0, random_addr(Depth), $urandom_range(3) != 0, random_addr(Depth));
    end

    step(1'b0, '0, 1'b0, '0);
    step(1'b0, '0, 1'b0, '0);

    $display("checks %0d, read during write %0d, write then read %0d", checks, collisions,
             forwarded);
    if (checks < Cycles / 2 || collisions < 100) begin
      $display("TEST FAILED: too few checks");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
