module tb_ram_tiles;

  localparam int unsigned Checks = 10;
  localparam int unsigned WatchdogCycles = 400000;

  logic              clk;
  logic [Checks-1:0] done;
  int                seed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // cycle watchdog
  int cycle;
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // register file tilings: 128x64, 64x64 and 32x46, with split rows and padded columns
  tiles_1r1w_check #(
      .DEPTH  (136),
      .WIDTH  (64),
      .MACRO  (0),
      .ROWS   (2),
      .COLUMNS(1)
  ) u_1r1w_136x64 (
      .clk_i (clk),
      .done_o(done[0])
  );

  tiles_1r1w_check #(
      .DEPTH  (64),
      .WIDTH  (100),
      .MACRO  (1),
      .ROWS   (1),
      .COLUMNS(2)
  ) u_1r1w_64x100 (
      .clk_i (clk),
      .done_o(done[1])
  );

  tiles_1r1w_check #(
      .DEPTH  (32),
      .WIDTH  (150),
      .MACRO  (2),
      .ROWS   (1),
      .COLUMNS(4)
  ) u_1r1w_32x150 (
      .clk_i (clk),
      .done_o(done[2])
  );

  tiles_1r1w_check #(
      .DEPTH  (300),
      .WIDTH  (20),
      .MACRO  (0),
      .ROWS   (3),
      .COLUMNS(1)
  ) u_1r1w_300x20 (
      .clk_i (clk),
      .done_o(done[3])
  );

  // a small array whose tiles take less area than flops
  tiles_1r1w_check #(
      .DEPTH  (128),
      .WIDTH  (28),
      .MACRO  (0),
      .ROWS   (1),
      .COLUMNS(1)
  ) u_1r1w_128x28 (
      .clk_i (clk),
      .done_o(done[9])
  );

  // single-port tilings: every macro
  tiles_sp_check #(
      .DEPTH  (256),
      .WIDTH  (256),
      .MACRO  (0),
      .ROWS   (1),
      .COLUMNS(1)
  ) u_sp_256x256 (
      .clk_i (clk),
      .done_o(done[4])
  );

  tiles_sp_check #(
      .DEPTH  (64),
      .WIDTH  (256),
      .MACRO  (1),
      .ROWS   (1),
      .COLUMNS(1)
  ) u_sp_64x256 (
      .clk_i (clk),
      .done_o(done[5])
  );

  tiles_sp_check #(
      .DEPTH  (300),
      .WIDTH  (64),
      .MACRO  (2),
      .ROWS   (3),
      .COLUMNS(1)
  ) u_sp_300x64 (
      .clk_i (clk),
      .done_o(done[6])
  );

  tiles_sp_check #(
      .DEPTH  (200),
      .WIDTH  (70),
      .MACRO  (3),
      .ROWS   (1),
      .COLUMNS(3)
  ) u_sp_200x70 (
      .clk_i (clk),
      .done_o(done[7])
  );

  tiles_sp_check #(
      .DEPTH  (4096),
      .WIDTH  (39),
      .MACRO  (4),
      .ROWS   (2),
      .COLUMNS(1)
  ) u_sp_4096x39 (
      .clk_i (clk),
      .done_o(done[8])
  );

  // wide and shallow arrays stay in flops
  // these two only show the tiling decision, so their read data is never looked at
  /* verilator lint_off UNUSEDSIGNAL */
  logic [299:0] flops_1r1w_data;
  logic [299:0] flops_sp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  hfh_ram_1r1w #(
      .DEPTH(8),
      .WIDTH(300)
  ) u_flops_1r1w (
      .clk_i       (clk),
      .write_i     (1'b0),
      .write_addr_i('0),
      .write_data_i('0),
      .read_i      (1'b0),
      .read_addr_i ('0),
      .read_data_o (flops_1r1w_data)
  );

  hfh_ram_sp #(
      .DEPTH(8),
      .WIDTH(300)
  ) u_flops_sp (
      .clk_i       (clk),
      .enable_i    (1'b0),
      .write_i     (1'b0),
      .addr_i      ('0),
      .write_data_i('0),
      .read_data_o (flops_sp_data)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));

    if (u_flops_1r1w.Tiled || u_flops_sp.Tiled) begin
      $display("TEST FAILED: an 8x300 array was tiled");
      $fatal(1);
    end

    wait (&done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
