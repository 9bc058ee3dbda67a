module hfh_buf_formal
  import hfh_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 8,
    parameter int unsigned NUM_BANKS = 2
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         cell_write_valid_i[2],
    input hfh_cell_write_t              cell_write_i      [2],
    input logic                         link_write_valid_i[2],
    input hfh_link_write_t              link_write_i      [2],
    input logic                         cell_read_valid_i [2],
    input logic             [CellW-1:0] cell_read_cell_i  [2],
    input logic                         cell_free_valid_i [2],
    input hfh_cell_free_t               cell_free_i       [2],
    input logic                         quota_valid_i     [2],
    input hfh_quota_req_t               quota_i           [2],
    input logic                         quota_second_i    [2],
    input hfh_channel_cfg_t             channel_cfg_i     [2]
);

  localparam hfh_cfg_t Small = '{
      num_ports: 4,
      num_lanes: 2,
      num_channels: 2,
      num_rings: 4,
      num_cells: NUM_CELLS,
      num_banks: NUM_BANKS,
      queue_beats: 128,
      num_contexts: 16,
      group_sets: 64,
      group_ways: 4,
      stash_entries: 8,
      max_gaps: 4,
      num_profiles: 8,
      write_slots: 256,
      max_bursts: 64,
      port_desc_depth: 64,
      port_beat_depth: 128
  };
  localparam int unsigned NumCells = NUM_CELLS;
  localparam int unsigned BankW = $clog2(NUM_BANKS);

  logic      [CellW-1:0] cell_write_cell [2];
  logic                  cell_read_ready [2];
  logic      [CellW-1:0] cell_link       [2];
  logic                  cell_data_valid [2];
  hfh_cell_t             cell_data       [2];
  logic                  quota_grant     [2];
  logic      [  CellW:0] committed_cells;
  logic      [  CellW:0] channel_cells   [2];

  hfh_buf #(
      .CFG(Small)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_write_valid_i(cell_write_valid_i),
      .cell_write_i      (cell_write_i),
      .cell_write_cell_o (cell_write_cell),
      .link_write_valid_i(link_write_valid_i),
      .link_write_i      (link_write_i),
      .cell_read_valid_i (cell_read_valid_i),
      .cell_read_cell_i  (cell_read_cell_i),
      .cell_read_ready_o (cell_read_ready),
      .cell_link_o       (cell_link),
      .cell_data_valid_o (cell_data_valid),
      .cell_data_o       (cell_data),
      .cell_free_valid_i (cell_free_valid_i),
      .cell_free_i       (cell_free_i),
      .quota_valid_i     (quota_valid_i),
      .quota_i           (quota_i),
      .quota_second_i    (quota_second_i),
      .quota_grant_o     (quota_grant),
      .channel_cfg_i     (channel_cfg_i),
      .committed_cells_o (committed_cells),
      .channel_cells_o   (channel_cells)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // cells granted and not yet written, and the lane that wrote each allocated cell
  logic [CellW+1:0] granted_q[2];
  logic [NumCells-1:0] written_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < 2; l++) begin
        granted_q[l] <= '0;
        written_q[l] <= '0;
      end
    end else begin
      for (int l = 0; l < 2; l++) begin
        logic [CellW+1:0] granted;
        logic [NumCells-1:0] written;
        granted = granted_q[l];
        written = written_q[l];
        if (quota_valid_i[l] && quota_i[l].op == QUOTA_HOLD && quota_grant[l]) begin
          granted = granted + (CellW + 2)'(quota_i[l].cells);
        end
        if (cell_write_valid_i[l]) begin
          granted = granted - 1'b1;
        end
        if (cell_free_valid_i[l]) begin
          written[cell_free_i[l].address] = 1'b0;
        end
        if (cell_write_valid_i[l]) begin
          written[cell_write_cell[l]] = 1'b1;
        end
        granted_q[l] <= granted;
        written_q[l] <= written;
      end
    end
  end

  // Rules of the neighbours and registers: a lane serves its own channel, writes only cells granted
  // to it in an earlier cycle and frees only cells it wrote, two frees of a cycle name distinct
  // banks, settings stay within the pool, and cell numbers are in range. Holds above twice the
  // pool are left out, because every larger hold is refused alike.
  always_comb begin
    if (rst_ni) begin
      for (int l = 0; l < 2; l++) begin
        assume (quota_i[l].channel == ChannelW'(l));
        assume (32'(quota_i[l].cells) <= 2 * NumCells + 1);
        assume (32'(channel_cfg_i[l].reserve_cells) <= NumCells);
        assume (32'(channel_cfg_i[l].cap_cells) <= NumCells);
        assume (!cell_write_valid_i[l] || granted_q[l] != '0);
        assume (!cell_free_valid_i[l] ||
                (32'(cell_free_i[l].address) < NumCells && written_q[l][cell_free_i[l].address] &&
                 cell_free_i[l].channel == ChannelW'(l)));
        assume (!cell_read_valid_i[l] || 32'(cell_read_cell_i[l]) < NumCells);
        assume (!link_write_valid_i[l] ||
                (32'(link_write_i[l].address) < NumCells && 32'(link_write_i[l].next) < NumCells));
        assume (!cell_write_i[l].link_valid || 32'(cell_write_i[l].link_address) < NumCells);
        assume (cell_write_i[l].content == '0);
      end
      assume (!(cell_free_valid_i[0] && cell_free_valid_i[1] &&
                cell_free_i[0].address[BankW-1:0] == cell_free_i[1].address[BankW-1:0]));
    end
  end

endmodule
