module hfh_ram_sp #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             enable_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] write_data_i,
    output logic [WIDTH-1:0] read_data_o
);

  // synthesis with HFH_MACROS tiles large arrays with macros
`ifdef HFH_MACROS
  // single-port macros, footprint in um2 including the 2 um placement halo
  localparam int unsigned Macros = 5;
  localparam int unsigned MacroDepth[Macros] = '{256, 64, 128, 256, 2048};
  localparam int unsigned MacroWidth[Macros] = '{256, 256, 64, 32, 39};
  localparam int unsigned MacroFootprint[Macros] = '{3278, 1892, 530, 569, 4151};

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

    // behavioral model, one-cycle read latency, a write leaves the read data unchanged
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (write_i) begin
          mem[addr_i] <= write_data_i;
        end else begin
          read_data_o <= mem[addr_i];
        end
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

    logic [WordW-1:0] word;
    logic [RowW-1:0] row_select;
    logic [Rows-1:0] row_enable;
    logic [PaddedW-1:0] write_data;
    logic [Rows-1:0][PaddedW-1:0] row_data;

    // address split
    if (Rows > 1) begin : gen_split
      assign word = addr_i[WordW-1:0];
      assign row_select = addr_i[AddrW-1:WordW];
    end else begin : gen_single
      assign row_select = '0;
      if (AddrW < WordW) begin : gen_extend
        assign word = WordW'(addr_i);
      end else begin : gen_exact
        assign word = addr_i;
      end
    end

    if (PaddedW > WIDTH) begin : gen_pad
      assign write_data = PaddedW'(write_data_i);
    end else begin : gen_unpadded
      assign write_data = write_data_i;
    end

    // macro array
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      assign row_enable[row] = enable_i && row_select == RowW'(row);

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (Macro == 0) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[row]),
              .we_in  (write_i),
              .addr_in(word),
              .wd_in  (write_data[column*TileWidth+:TileWidth]),
              .rd_out (row_data[row][column*TileWidth+:TileWidth])
          );
        end else if (Macro == 1) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[row]),
              .we_in  (write_i),
              .addr_in(word),
              .wd_in  (write_data[column*TileWidth+:TileWidth]),
              .rd_out (row_data[row][column*TileWidth+:TileWidth])
          );
        end else if (Macro == 2) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[row]),
              .we_in  (write_i),
              .addr_in(word),
              .wd_in  (write_data[column*TileWidth+:TileWidth]),
              .rd_out (row_data[row][column*TileWidth+:TileWidth])
          );
        end else if (Macro == 3) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[row]),
              .we_in  (write_i),
              .addr_in(word),
              .wd_in  (write_data[column*TileWidth+:TileWidth]),
              .rd_out (row_data[row][column*TileWidth+:TileWidth])
          );
        end else begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[row]),
              .we_in  (write_i),
              .addr_in(word),
              .wd_in  (write_data[column*TileWidth+:TileWidth]),
              .rd_out (row_data[row][column*TileWidth+:TileWidth])
          );
        end
      end
    end

    // read data
    // The macro output changes on a write (to the old word) and is not defined after a disabled
    // cycle, so the last word read is kept in flops and shown until the next read. read_q has no
    // reset because the read data is undefined until the first read anyway.
    logic read_q;
    logic [RowW-1:0] row_q;
    logic [WIDTH-1:0] fresh_data;
    logic [WIDTH-1:0] held_q;

    always_ff @(posedge clk_i) begin
      read_q <= enable_i && !write_i;
      row_q  <= row_select;
    end

    assign fresh_data = row_data[row_q][WIDTH-1:0];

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
    addr_in_range_a :
    assert property (@(posedge clk_i) enable_i |-> 32'(addr_i) < DEPTH);
  end
`endif

endmodule
