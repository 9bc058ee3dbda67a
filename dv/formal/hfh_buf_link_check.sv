module hfh_buf_link_check #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          cell_write_valid_i[CFG.num_lanes],
    input hfh_pkg::hfh_cell_write_t                      cell_write_i      [CFG.num_lanes],
    input logic                     [hfh_pkg::CellW-1:0] cell_write_cell_o [CFG.num_lanes],
    input logic                                          link_write_valid_i[CFG.num_lanes],
    input hfh_pkg::hfh_link_write_t                      link_write_i      [CFG.num_lanes],
    input logic                                          cell_read_valid_i [CFG.num_lanes],
    input logic                     [hfh_pkg::CellW-1:0] cell_read_cell_i  [CFG.num_lanes],
    input logic                                          cell_read_ready_o [CFG.num_lanes],
    input logic                     [hfh_pkg::CellW-1:0] cell_link_o       [CFG.num_lanes]
);

  import hfh_pkg::*;

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumCells = CFG.num_cells;
  localparam int unsigned CellAddrW = $clog2(NumCells);

  // links set through the ports, and whether each is known
  logic [   CellW-1:0]            link_q        [NumCells];
  logic                           known_q       [NumCells];
  logic [NumLanes-1:0]            expect_q;
  logic [NumLanes-1:0][CellW-1:0] expected_q;

  // a cell named by two link writes of one cycle, or read in the cycle of its write, is left unknown
  // for that read, because the order within a cycle is not specified
  logic [NumCells-1:0]            written;
  logic [NumCells-1:0]            written_twice;
  logic [   CellW-1:0]            written_next  [NumCells];

  always_comb begin
    written = '0;
    written_twice = '0;
    for (int unsigned c = 0; c < NumCells; c++) begin
      written_next[c] = '0;
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (cell_write_valid_i[l] && cell_write_i[l].link_valid &&
          32'(cell_write_i[l].link_address) < NumCells) begin
        written_twice[cell_write_i[l].link_address[CellAddrW-1:0]] =
            written[cell_write_i[l].link_address[CellAddrW-1:0]];
        written[cell_write_i[l].link_address[CellAddrW-1:0]] = 1'b1;
        written_next[cell_write_i[l].link_address[CellAddrW-1:0]] = cell_write_cell_o[l];
      end
      if (link_write_valid_i[l] && 32'(link_write_i[l].address) < NumCells) begin
        written_twice[link_write_i[l].address[CellAddrW-1:0]] =
            written_twice[link_write_i[l].address[CellAddrW-1:0]] ||
            written[link_write_i[l].address[CellAddrW-1:0]];
        written[link_write_i[l].address[CellAddrW-1:0]] = 1'b1;
        written_next[link_write_i[l].address[CellAddrW-1:0]] = link_write_i[l].next;
      end
    end
  end

  // reads of a cell whose link is known
  logic [NumLanes-1:0]            read_known;
  logic [NumLanes-1:0][CellW-1:0] read_expected;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      read_known[l] = cell_read_valid_i[l] && cell_read_ready_o[l] &&
          32'(cell_read_cell_i[l]) < NumCells && known_q[cell_read_cell_i[l][CellAddrW-1:0]] &&
          !written[cell_read_cell_i[l][CellAddrW-1:0]];
      read_expected[l] = link_q[cell_read_cell_i[l][CellAddrW-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        known_q[c] <= 1'b0;
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        expect_q[l] <= 1'b0;
      end
    end else begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        if (written[c]) begin
          known_q[c] <= !written_twice[c];
        end
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        expect_q[l] <= read_known[l];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCells; c++) begin
      if (written[c]) begin
        link_q[c] <= written_next[c];
      end
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      expected_q[l] <= read_expected[l];
    end
  end

  // links
  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    buf_link_reads_back_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !expect_q[l] || cell_link_o[l] == expected_q[l]);
  end

endmodule
