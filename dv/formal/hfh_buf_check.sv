module hfh_buf_check #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned FreeCountW = $clog2(CFG.num_cells / CFG.num_banks) + 2
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           cell_write_valid_i[   CFG.num_lanes],
    input logic                      [hfh_pkg::CellW-1:0] cell_write_cell_o [   CFG.num_lanes],
    input logic                                           cell_free_valid_i [   CFG.num_lanes],
    input hfh_pkg::hfh_cell_free_t                        cell_free_i       [   CFG.num_lanes],
    input logic                                           quota_valid_i     [   CFG.num_lanes],
    input hfh_pkg::hfh_quota_req_t                        quota_i           [   CFG.num_lanes],
    input logic                                           quota_grant_o     [   CFG.num_lanes],
    input hfh_pkg::hfh_channel_cfg_t                      channel_cfg_i     [CFG.num_channels],
    input logic                      [  hfh_pkg::CellW:0] channel_cells_o   [CFG.num_channels],
    input logic                      [    FreeCountW-1:0] bank_free_count   [   CFG.num_banks],
    input logic                      [ CFG.num_banks-1:0] head_valid,
    input logic                      [    FreeCountW-3:0] head_row          [   CFG.num_banks]
);

  import hfh_pkg::*;

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumChannels = CFG.num_channels;
  localparam int unsigned NumCells = CFG.num_cells;
  localparam int unsigned NumBanks = CFG.num_banks;
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned CountW = CellW + 2;

  // cells handed out and not yet freed, seen at the ports
  logic [NumCells-1:0] allocated_q;
  logic [  CountW-1:0] allocated_count_q;
  logic [  CountW-1:0] reserve_top_q     [NumChannels];
  logic [  CountW-1:0] cap_top_q         [NumChannels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q       <= '0;
      allocated_count_q <= '0;
    end else begin
      logic [NumCells-1:0] map;
      logic [  CountW-1:0] count;
      map   = allocated_q;
      count = allocated_count_q;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (cell_free_valid_i[l]) begin
          map[cell_free_i[l].address] = 1'b0;
          count = count - 1'b1;
        end
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (cell_write_valid_i[l]) begin
          map[cell_write_cell_o[l]] = 1'b1;
          count = count + 1'b1;
        end
      end
      allocated_q       <= map;
      allocated_count_q <= count;
    end
  end

  // largest reserve and cap committed for each channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        reserve_top_q[c] <= '0;
        cap_top_q[c]     <= '0;
      end
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (quota_valid_i[l] && quota_i[l].op == QUOTA_COMMIT &&
            32'(quota_i[l].channel) < NumChannels) begin
          if (CountW'(channel_cfg_i[quota_i[l].channel].reserve_cells) >
              reserve_top_q[quota_i[l].channel]) begin
            reserve_top_q[quota_i[l].channel] <=
                CountW'(channel_cfg_i[quota_i[l].channel].reserve_cells);
          end
          if (CountW'(channel_cfg_i[quota_i[l].channel].cap_cells) >
              cap_top_q[quota_i[l].channel]) begin
            cap_top_q[quota_i[l].channel] <= CountW'(channel_cfg_i[quota_i[l].channel].cap_cells);
          end
        end
      end
    end
  end

  logic [CountW-1:0] free_total;

  always_comb begin
    free_total = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      free_total = free_total + CountW'(bank_free_count[b]);
    end
  end

  // pool
  buf_cells_add_up_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(allocated_count_q) + 32'(free_total) == NumCells);

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    buf_write_takes_free_cell_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !cell_write_valid_i[l] ||
        (32'(cell_write_cell_o[l]) < NumCells && !allocated_q[cell_write_cell_o[l]]));
  end

  buf_lanes_take_distinct_cells_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cell_write_valid_i[0] && cell_write_valid_i[NumLanes-1] &&
        cell_write_cell_o[0] == cell_write_cell_o[NumLanes-1]));

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    buf_head_is_free_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !head_valid[b] || !allocated_q[{head_row[b], BankW'(b)}]);
  end

  for (genvar c = 0; c < NumChannels; c++) begin : gen_channel
    buf_use_within_limit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        CountW'(channel_cells_o[c]) <= reserve_top_q[c] + cap_top_q[c]);
  end

endmodule
