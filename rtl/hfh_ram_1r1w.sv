module hfh_ram_1r1w #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] write_addr_i,
    input  logic [WIDTH-1:0] write_data_i,
    input  logic             read_i,
    input  logic [AddrW-1:0] read_addr_i,
    output logic [WIDTH-1:0] read_data_o
);

  // synthesis with HFH_MACROS tiles large arrays with macros
`ifdef HFH_MACROS
  // register file macros, footprint in um2 including the 2 um placement halo
  localparam int unsigned Macros = 3;
  localparam int unsigned MacroDepth[Macros] = '{128, 64, 32};
  localparam int unsigned MacroWidth[Macros] = '{64, 64, 46};
  localparam int unsigned MacroFootprint[Macros] = '{465, 396, 210};

  function automatic int unsigned tiling_cost(input int unsigned depth, input int unsigned width,
                                              input int unsigned footprint);
    return ((DEPTH + depth - 1) / depth) * ((WIDTH + width - 1) / width) * footprint;
  endfunction

  function automatic int unsigned cheapest_macro();
    int unsigned best = 0;
    int unsigned best_cost = '1;
    for (int unsigned macro = 0; macro < Macros; macro++) begin
      int unsigned cost;
      cost = tiling_cost(MacroDepth[macro], MacroWidth[macro], MacroFootprint[macro]);
      if (cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned Macro = cheapest_macro();
  localparam int unsigned TilingCost = tiling_cost(
      MacroDepth[Macro], MacroWidth[Macro], MacroFootprint[Macro]
  );
  localparam int unsigned Bits = DEPTH * WIDTH;

  // Arrays above the flow's 4,096-bit limit are tiled, and so are arrays above 2,048 bits whose
  // tiles take less area than flops, which need about 0.4 um2 per bit with their muxes.
  localparam bit Tiled = Bits > 4096 || (Bits > 2048 && 5 * TilingCost < 2 * Bits);
`else
  localparam bit Tiled = 1'b0;
`endif

  if (!Tiled) begin : gen_flops

    // behavioral model, one-cycle read latency, read during write of the same address returns old data
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem[write_addr_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_o <= mem[read_addr_i];
      end
    end
  end

`ifdef HFH_MACROS
  if (Tiled) begin : gen_tiles

    localparam int unsigned TileDepth = MacroDepth[Macro];
    localparam int unsigned TileWidth = MacroWidth[Macro];
    localparam int unsigned WordW = $clog2(TileDepth);
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedW = Columns * TileWidth;

    logic [WordW-1:0] write_word;
    logic [WordW-1:0] read_word;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [Rows-1:0] row_write;
    logic [Rows-1:0] row_read;
    logic [PaddedW-1:0] write_data;
    logic [Rows-1:0][PaddedW-1:0] row_data;

    // address split
    if (Rows > 1) begin : gen_split
      assign write_word = write_addr_i[WordW-1:0];
      assign read_word  = read_addr_i[WordW-1:0];
      assign write_row  = write_addr_i[AddrW-1:WordW];
      assign read_row   = read_addr_i[AddrW-1:WordW];
    end else begin : gen_single
      assign write_row = '0;
      assign read_row  = '0;
      if (AddrW < WordW) begin : gen_extend
        assign write_word = WordW'(write_addr_i);
        assign read_word  = WordW'(read_addr_i);
      end else begin : gen_exact
        assign write_word = write_addr_i;
        assign read_word  = read_addr_i;
      end
    end

    if (PaddedW > WIDTH) begin : gen_pad
      assign write_data = PaddedW'(write_data_i);
    end else begin : gen_unpadded
      assign write_data = write_data_i;
    end

    // macro array
    // The Liberty views leave a read of the word being written open. The platform's Verilog
    // views of the fakeram family return the old word, and the wrapper relies on that.
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      assign row_write[row] = write_i && write_row == RowW'(row);
      assign row_read[row]  = read_i && read_row == RowW'(row);

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (Macro == 0) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_write[row]),
              .waddr_in (write_word),
              .wdata_in (write_data[column*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_read[row]),
              .raddr_in (read_word),
              .rdata_out(row_data[row][column*TileWidth+:TileWidth])
          );
        end else if (Macro == 1) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_write[row]),
              .waddr_in (write_word),
              .wdata_in (write_data[column*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_read[row]),
              .raddr_in (read_word),
              .rdata_out(row_data[row][column*TileWidth+:TileWidth])
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_write[row]),
              .waddr_in (write_word),
              .wdata_in (write_data[column*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_read[row]),
              .raddr_in (read_word),
              .rdata_out(row_data[row][column*TileWidth+:TileWidth])
          );
        end
      end
    end

    // read data
    // A macro output is not defined after a cycle without a read, so the last word read is kept
    // in flops and shown until the next read. read_q has no reset because the read data is
    // undefined until the first read anyway.
    logic read_q;
    logic [RowW-1:0] read_row_q;
    logic [WIDTH-1:0] fresh_data;
    logic [WIDTH-1:0] held_q;

    always_ff @(posedge clk_i) begin
      read_q <= read_i;
      read_row_q <= read_row;
    end

    assign fresh_data = row_data[read_row_q][WIDTH-1:0];

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        held_q <= fresh_data;
      end
    end

    assign read_data_o = read_q ? fresh_data : held_q;
  end
`endif

`ifndef SYNTHESIS
  // only a depth below the address range can be overrun
  if (DEPTH < (1 << AddrW)) begin : gen_range_check
    write_addr_in_range_a :
    assert property (@(posedge clk_i) write_i |-> 32'(write_addr_i) < DEPTH);

    read_addr_in_range_a :
    assert property (@(posedge clk_i) read_i |-> 32'(read_addr_i) < DEPTH);
  end
`endif

endmodule
