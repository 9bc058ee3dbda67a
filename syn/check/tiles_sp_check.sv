module tiles_sp_check #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 39,
    parameter int unsigned MACRO = 4,
    parameter int unsigned ROWS = 1,
    parameter int unsigned COLUMNS = 1,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             enable;
  logic             write;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;

  hfh_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk_i       (clk_i),
      .enable_i    (enable),
      .write_i     (write),
      .addr_i      (addr),
      .write_data_i(write_data),
      .read_data_o (read_data)
  );

  // reference contents
  logic [WIDTH-1:0] model           [DEPTH];
  bit               known           [DEPTH];

  // read issued in the previous cycle, and the data shown before it
  bit               expect_read;
  bit               expect_known;
  logic [WIDTH-1:0] expected;
  bit               shown_known;
  logic [WIDTH-1:0] shown;

  int               read_checks = 0;
  int               hold_checks = 0;
  int               write_holds = 0;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] data;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      data[bit_index] = 1'($urandom);
    end
    return data;
  endfunction

  task automatic step(input bit do_enable, input bit do_write, input int unsigned address);
    if (address >= DEPTH) begin
      $display("TEST FAILED: %0dx%0d address %0d out of range", DEPTH, WIDTH, address);
      $fatal(1);
    end
    @(negedge clk_i);

    // a read shows the word, and a write or an idle cycle keeps the data
    if (expect_read) begin
      if (expect_known) begin
        if (read_data !== expected) begin
          $display("TEST FAILED: %0dx%0d read data %h, expected %h", DEPTH, WIDTH, read_data,
                   expected);
          $fatal(1);
        end
        read_checks++;
      end
      shown_known = expect_known;
      shown = read_data;
    end else if (shown_known) begin
      if (read_data !== shown) begin
        $display("TEST FAILED: %0dx%0d read data changed from %h to %h without a read", DEPTH,
                 WIDTH, shown, read_data);
        $fatal(1);
      end
      hold_checks++;
    end

    enable = do_enable;
    write = do_write;
    addr = AddrW'(address);
    write_data = random_data();

    expect_read = do_enable && !do_write;
    expect_known = expect_read && known[address];
    expected = model[address];
    if (do_enable && do_write) begin
      if (shown_known) write_holds++;
      model[address] = write_data;
      known[address] = 1'b1;
    end
  endtask

  initial begin
    done_o = 1'b0;
    enable = 1'b0;
    write = 1'b0;
    addr = '0;
    write_data = '0;
    expect_read = 1'b0;
    expect_known = 1'b0;
    shown_known = 1'b0;
    for (int i = 0; i < DEPTH; i++) known[i] = 1'b0;

    // tiling chosen by the wrapper
    if (dut.Macro != MACRO || dut.gen_tiles.Rows != ROWS || dut.gen_tiles.Columns != COLUMNS) begin
      $display("TEST FAILED: %0dx%0d tiled with macro %0d in %0d x %0d, expected %0d in %0d x %0d",
               DEPTH, WIDTH, dut.Macro, dut.gen_tiles.Rows, dut.gen_tiles.Columns, MACRO, ROWS,
               COLUMNS);
      $fatal(1);
    end

    // fill
    for (int i = 0; i < DEPTH; i++) step(1'b1, 1'b1, i);

    // narrow window at each row boundary
    for (int i = 0; i < CYCLES / 2; i++) begin
      int unsigned boundary;
      int unsigned base;
      boundary = $urandom_range(ROWS - 1) * dut.gen_tiles.TileDepth;
      base = (boundary < 2) ? 0 : (boundary + 2 > DEPTH) ? DEPTH - 4 : boundary - 2;
      step($urandom_range(3) != 0, $urandom_range(1) == 1, base + $urandom_range(3));
    end

    // whole depth
    for (int i = 0; i < CYCLES / 2; i++) begin
      step($urandom_range(3) != 0, $urandom_range(1) == 1, $urandom_range(DEPTH - 1));
    end

    step(1'b0, 1'b0, 0);
    step(1'b0, 1'b0, 0);

    $display("hfh_ram_sp %0dx%0d: read checks %0d, hold checks %0d, of them after a write %0d",
             DEPTH, WIDTH, read_checks, hold_checks, write_holds);
    if (read_checks < CYCLES / 4 || hold_checks < CYCLES / 4 || write_holds < CYCLES / 8) begin
      $display("TEST FAILED: %0dx%0d too few checks", DEPTH, WIDTH);
      $fatal(1);
    end
    done_o = 1'b1;
  end

endmodule
