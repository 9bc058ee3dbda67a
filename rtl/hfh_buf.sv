module hfh_buf #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic cell_write_valid_i[CFG.num_lanes],
    input hfh_pkg::hfh_cell_write_t cell_write_i[CFG.num_lanes],
    output logic [hfh_pkg::CellW-1:0] cell_write_cell_o[CFG.num_lanes],
    input logic link_write_valid_i[CFG.num_lanes],
    input hfh_pkg::hfh_link_write_t link_write_i[CFG.num_lanes],
    input logic cell_read_valid_i[CFG.num_lanes],
    input logic [hfh_pkg::CellW-1:0] cell_read_cell_i[CFG.num_lanes],
    output logic cell_read_ready_o[CFG.num_lanes],
    output logic [hfh_pkg::CellW-1:0] cell_link_o[CFG.num_lanes],
    output logic cell_data_valid_o[CFG.num_lanes],
    output hfh_pkg::hfh_cell_t cell_data_o[CFG.num_lanes],
    input logic cell_free_valid_i[CFG.num_lanes],
    input hfh_pkg::hfh_cell_free_t cell_free_i[CFG.num_lanes],
    input logic quota_valid_i[CFG.num_lanes],
    input hfh_pkg::hfh_quota_req_t quota_i[CFG.num_lanes],
    input logic quota_second_i[CFG.num_lanes],
    output logic quota_grant_o[CFG.num_lanes],
    input hfh_pkg::hfh_channel_cfg_t channel_cfg_i[CFG.num_channels],
    output logic [hfh_pkg::CellW:0] committed_cells_o,
    output logic [hfh_pkg::CellW:0] channel_cells_o[CFG.num_channels]
);

  import hfh_pkg::*;

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumBanks = CFG.num_banks;
  localparam int unsigned NumCells = CFG.num_cells;
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned BankDepth = NumCells / NumBanks;
  localparam int unsigned RowW = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned CellAddrW = BankW + RowW;
  localparam int unsigned LinkSources = 2 * NumLanes;
  localparam int unsigned WriteCountW = $clog2(4 + 1);
  localparam int unsigned FreeCountW = RowW + 2;
  localparam int unsigned CountW = CellW + 1;

  // a cell is its row above its bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BankW-1:0] bank_of(input logic [CellW-1:0] address);
    return address[BankW-1:0];
  endfunction

  function automatic logic [RowW-1:0] row_of(input logic [CellW-1:0] address);
    return address[CellAddrW-1:BankW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // bank signals
  logic                        bank_write      [NumBanks];
  logic      [       RowW-1:0] bank_write_row  [NumBanks];
  hfh_cell_t                   bank_write_cell [NumBanks];
  logic                        bank_read       [NumBanks];
  logic      [       RowW-1:0] bank_read_row   [NumBanks];
  hfh_cell_t                   bank_read_cell  [NumBanks];
  logic      [WriteCountW-1:0] bank_write_count[NumBanks];
  logic                        bank_write_full [NumBanks];
  logic                        bank_link_valid [NumBanks] [LinkSources];
  logic      [       RowW-1:0] bank_link_row   [NumBanks] [LinkSources];
  logic      [      CellW-1:0] bank_link_next  [NumBanks] [LinkSources];
  logic      [      CellW-1:0] bank_read_link  [NumBanks];
  logic                        bank_pop        [NumBanks];
  logic      [   NumBanks-1:0] head_valid;
  logic      [       RowW-1:0] head_row        [NumBanks];
  logic                        bank_free_valid [NumBanks] [   NumLanes];
  logic      [       RowW-1:0] bank_free_row   [NumBanks] [   NumLanes];
  logic      [ FreeCountW-1:0] bank_free_count [NumBanks];

  // allocation
  logic                        pre_valid_q     [NumLanes];
  logic      [      BankW-1:0] pre_bank_q      [NumLanes];
  logic                        pre_valid_d     [NumLanes];
  logic      [      BankW-1:0] pre_bank_d      [NumLanes];
  logic      [      BankW-1:0] pick_start_q    [NumLanes];
  logic                        alloc_valid     [NumLanes];
  logic      [      BankW-1:0] alloc_bank      [NumLanes];
  logic                        stolen          [NumLanes];
  logic      [      CellW-1:0] alloc_cell      [NumLanes];
  logic                        write           [NumLanes];

  // reads
  logic                        read_turn_q;
  logic                        read_grant      [NumLanes];
  logic                        read_valid_q    [NumLanes];
  logic      [      BankW-1:0] read_bank_q     [NumLanes];

  logic      [     CountW-1:0] allocated_q;

  // the least filled write queue among the available banks, from a rotating start
  function automatic logic [BankW:0] pick_bank(input logic [NumBanks-1:0] available,
                                               input logic [WriteCountW-1:0] count[NumBanks],
                                               input logic [BankW-1:0] start);
    logic found;
    logic [BankW-1:0] best;
    logic [WriteCountW-1:0] best_count;
    found = 1'b0;
    best = start;
    best_count = '1;
    for (int unsigned step = 0; step < NumBanks; step++) begin
      logic [BankW-1:0] b;
      b = start + BankW'(step);
      if (available[b] && (!found || count[b] < best_count)) begin
        found = 1'b1;
        best = b;
        best_count = count[b];
      end
    end
    return {found, best};
  endfunction

  // cells for this cycle's writes
  always_comb begin
    logic [NumBanks-1:0] used;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      write[l]  = cell_write_valid_i[l];
      stolen[l] = 1'b0;
    end
    used = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic [NumBanks-1:0] kept;
      logic [NumBanks-1:0] spare;
      logic [NumBanks-1:0] idle;
      kept = '0;
      idle = '0;
      for (int unsigned k = 0; k < NumLanes; k++) begin
        if (k != l && pre_valid_q[k] && !stolen[k]) begin
          kept[pre_bank_q[k]] = 1'b1;
          if (!write[k]) begin
            idle[pre_bank_q[k]] = 1'b1;
          end
        end
      end
      alloc_valid[l] = 1'b0;
      alloc_bank[l] = pre_bank_q[l];
      spare = head_valid & ~used & ~kept;
      if (pre_valid_q[l] && !stolen[l]) begin
        alloc_valid[l] = 1'b1;
      end else if (spare != '0) begin
        for (int b = NumBanks - 1; b >= 0; b--) begin
          if (spare[b]) begin
            alloc_bank[l] = BankW'(b);
          end
        end
        alloc_valid[l] = 1'b1;
      end else if ((head_valid & ~used & idle) != '0) begin
        // the last free cell goes to the lower lane, which takes a waiting lane's choice
        for (int b = NumBanks - 1; b >= 0; b--) begin
          if ((head_valid[b] && !used[b] && idle[b])) begin
            alloc_bank[l] = BankW'(b);
          end
        end
        alloc_valid[l] = 1'b1;
        for (int unsigned k = 0; k < NumLanes; k++) begin
          if (k != l && pre_valid_q[k] && pre_bank_q[k] == alloc_bank[l] && write[l]) begin
            stolen[k] = 1'b1;
          end
        end
      end
      if (write[l] && alloc_valid[l]) begin
        used[alloc_bank[l]] = 1'b1;
      end
      alloc_cell[l] = '0;
      alloc_cell[l][CellAddrW-1:0] = {head_row[alloc_bank[l]], alloc_bank[l]};
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_write_cell
    assign cell_write_cell_o[l] = alloc_cell[l];
  end

  // Next cycle's choices come from registered state only, so the choice does not wait for this
  // cycle's writes. Banks chosen now are left out, because they are either written now or still
  // held, and a new choice that meets this cycle's fallback allocation is dropped.
  logic             pick_found [NumLanes];
  logic [BankW-1:0] pick_choice[NumLanes];

  always_comb begin
    logic [NumBanks-1:0] taken;
    taken = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (pre_valid_q[l]) begin
        taken[pre_bank_q[l]] = 1'b1;
      end
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic [BankW:0] pick;
      pick = pick_bank(head_valid & ~taken, bank_write_count, pick_start_q[l]);
      pick_found[l] = pick[BankW];
      pick_choice[l] = pick[BankW-1:0];
      if (pick[BankW]) begin
        taken[pick[BankW-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic keep;
      logic clash;
      keep  = pre_valid_q[l] && !write[l] && !stolen[l];
      clash = 1'b0;
      for (int unsigned k = 0; k < NumLanes; k++) begin
        if (write[k] && alloc_bank[k] == pick_choice[l]) begin
          clash = 1'b1;
        end
      end
      pre_valid_d[l] = keep || (pick_found[l] && !clash);
      pre_bank_d[l]  = keep ? pre_bank_q[l] : pick_choice[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        pre_valid_q[l]  <= 1'b0;
        pre_bank_q[l]   <= '0;
        pick_start_q[l] <= BankW'(l * NumBanks / NumLanes);
      end
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        pre_valid_q[l] <= pre_valid_d[l];
        pre_bank_q[l]  <= pre_bank_d[l];
        if (write[l]) begin
          pick_start_q[l] <= pick_start_q[l] + 1'b1;
        end
      end
    end
  end

  // reads, two lanes on one bank take turns, and a full write queue holds reads off
  always_comb begin
    logic conflict;
    conflict = NumLanes > 1 && cell_read_valid_i[0] && cell_read_valid_i[NumLanes-1] &&
        bank_of(cell_read_cell_i[0]) == bank_of(cell_read_cell_i[NumLanes-1]);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic lose;
      lose = conflict && (l == 0 ? read_turn_q : !read_turn_q);
      cell_read_ready_o[l] = !lose && !bank_write_full[bank_of(cell_read_cell_i[l])];
      read_grant[l] = cell_read_valid_i[l] && cell_read_ready_o[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q <= 1'b0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        read_valid_q[l]      <= 1'b0;
        read_bank_q[l]       <= '0;
        cell_data_valid_o[l] <= 1'b0;
      end
    end else begin
      if (NumLanes > 1 && cell_read_valid_i[0] && cell_read_valid_i[NumLanes-1] && bank_of(
              cell_read_cell_i[0]
          ) == bank_of(
              cell_read_cell_i[NumLanes-1]
          )) begin
        read_turn_q <= !read_turn_q;
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        read_valid_q[l]      <= read_grant[l];
        cell_data_valid_o[l] <= read_valid_q[l];
        if (read_grant[l]) begin
          read_bank_q[l] <= bank_of(cell_read_cell_i[l]);
        end
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_read_out
    assign cell_link_o[l] = bank_read_link[read_bank_q[l]];

    always_ff @(posedge clk_i) begin
      if (read_valid_q[l]) begin
        cell_data_o[l] <= bank_read_cell[read_bank_q[l]];
      end
    end
  end

  // banks
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    always_comb begin
      bank_write[b]      = 1'b0;
      bank_write_row[b]  = row_of(alloc_cell[0]);
      bank_write_cell[b] = cell_write_i[0].content;
      bank_read[b]       = 1'b0;
      bank_read_row[b]   = row_of(cell_read_cell_i[0]);
      bank_pop[b]        = 1'b0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (write[l] && alloc_bank[l] == BankW'(b)) begin
          bank_write[b]      = 1'b1;
          bank_write_row[b]  = row_of(alloc_cell[l]);
          bank_write_cell[b] = cell_write_i[l].content;
          bank_pop[b]        = 1'b1;
        end
        if (read_grant[l] && bank_of(cell_read_cell_i[l]) == BankW'(b)) begin
          bank_read[b]     = 1'b1;
          bank_read_row[b] = row_of(cell_read_cell_i[l]);
        end
        bank_link_valid[b][2*l] = write[l] && cell_write_i[l].link_valid &&
            bank_of(cell_write_i[l].link_address) == BankW'(b);
        bank_link_row[b][2*l] = row_of(cell_write_i[l].link_address);
        bank_link_next[b][2*l] = alloc_cell[l];
        bank_link_valid[b][2*l+1] = link_write_valid_i[l] &&
            bank_of(link_write_i[l].address) == BankW'(b);
        bank_link_row[b][2*l+1] = row_of(link_write_i[l].address);
        bank_link_next[b][2*l+1] = link_write_i[l].next;
        bank_free_valid[b][l] = cell_free_valid_i[l] &&
            bank_of(cell_free_i[l].address) == BankW'(b);
        bank_free_row[b][l] = row_of(cell_free_i[l].address);
      end
    end

    hfh_buf_bank #(
        .CFG(CFG)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_valid_i(bank_write[b]),
        .write_row_i  (bank_write_row[b]),
        .write_cell_i (bank_write_cell[b]),
        .read_valid_i (bank_read[b]),
        .read_row_i   (bank_read_row[b]),
        .read_cell_o  (bank_read_cell[b]),
        .write_count_o(bank_write_count[b]),
        .write_full_o (bank_write_full[b]),
        .link_valid_i (bank_link_valid[b]),
        .link_row_i   (bank_link_row[b]),
        .link_next_i  (bank_link_next[b]),
        .read_link_o  (bank_read_link[b]),
        .pop_i        (bank_pop[b]),
        .head_valid_o (head_valid[b]),
        .head_row_o   (head_row[b]),
        .free_valid_i (bank_free_valid[b]),
        .free_row_i   (bank_free_row[b]),
        .free_count_o (bank_free_count[b])
    );
  end

  // free cells outside the bank that has the most, for the supply check of the quota
  logic [CountW-1:0] spread;

  always_comb begin
    logic [CountW-1:0] total;
    logic [FreeCountW-1:0] most;
    total = '0;
    most  = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      total = total + CountW'(bank_free_count[b]);
      if (bank_free_count[b] > most) begin
        most = bank_free_count[b];
      end
    end
    spread = total - CountW'(most);
  end

  // quota
  logic [ChannelW-1:0] free_channel[NumLanes];

  for (genvar l = 0; l < NumLanes; l++) begin : gen_free_channel
    assign free_channel[l] = cell_free_i[l].channel;
  end

  hfh_buf_quota #(
      .CFG(CFG)
  ) u_quota (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .quota_valid_i    (quota_valid_i),
      .quota_i          (quota_i),
      .quota_second_i   (quota_second_i),
      .quota_grant_o    (quota_grant_o),
      .free_valid_i     (cell_free_valid_i),
      .free_channel_i   (free_channel),
      .write_valid_i    (write),
      .spread_i         (spread),
      .channel_cfg_i    (channel_cfg_i),
      .committed_cells_o(committed_cells_o),
      .channel_cells_o  (channel_cells_o)
  );

  // allocated cells
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else begin
      logic [CountW-1:0] next;
      next = allocated_q;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        next = next + CountW'(write[l]) - CountW'(cell_free_valid_i[l]);
      end
      allocated_q <= next;
    end
  end

`ifndef SYNTHESIS
  logic [31:0] free_total;
  logic [31:0] used_total;
  bit          allocated_map[NumCells];

  always_comb begin
    free_total = 0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      free_total = free_total + 32'(bank_free_count[b]);
    end
    used_total = 0;
    for (int unsigned c = 0; c < CFG.num_channels; c++) begin
      used_total = used_total + 32'(channel_cells_o[c]);
    end
  end

  // shadow of the allocated cells, for the checks below
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        allocated_map[c] <= 1'b0;
      end
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (cell_free_valid_i[l]) begin
          allocated_map[cell_free_i[l].address[CellAddrW-1:0]] <= 1'b0;
        end
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (write[l]) begin
          allocated_map[alloc_cell[l][CellAddrW-1:0]] <= 1'b1;
        end
      end
    end
  end

  initial begin
    if (NumLanes != 2 || NumBanks != (1 << BankW) || NumCells % NumBanks != 0) begin
      $error("hfh_buf: two lanes and a power-of-two bank count are required");
    end
  end

  allocated_plus_free_is_total_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(allocated_q) + free_total == NumCells);

  allocated_within_use_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(allocated_q) <= used_total);

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane_checks
    write_finds_a_cell_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cell_write_valid_i[l] |-> alloc_valid[l] && head_valid[alloc_bank[l]]);

    no_cell_allocated_twice_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cell_write_valid_i[l] |-> !allocated_map[alloc_cell[l][CellAddrW-1:0]]);

    freed_cell_was_allocated_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cell_free_valid_i[l] |-> 32'(cell_free_i[l].address) < NumCells &&
            allocated_map[cell_free_i[l].address[CellAddrW-1:0]]);

    read_cell_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cell_read_valid_i[l] |-> 32'(cell_read_cell_i[l]) < NumCells);

    link_cells_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        link_write_valid_i[l] |-> 32'(link_write_i[l].address) < NumCells &&
            32'(link_write_i[l].next) < NumCells);

  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_checks
    // the heads load in the first cycle out of reset
    head_while_cells_free_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni
    ) |-> head_valid[b] == (bank_free_count[b] != '0));
  end

  writes_in_distinct_banks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write[0] && write[NumLanes-1] && alloc_bank[0] == alloc_bank[NumLanes-1]));

  // the premise of the free staging bound: frees follow granted reads by a fixed delay
  frees_in_distinct_banks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cell_free_valid_i[0] && cell_free_valid_i[NumLanes-1] &&
        bank_of(
      cell_free_i[0].address
  ) == bank_of(
      cell_free_i[NumLanes-1].address
  )));

  no_cell_freed_twice_in_a_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cell_free_valid_i[0] && cell_free_valid_i[NumLanes-1] &&
        cell_free_i[0].address == cell_free_i[NumLanes-1].address));
`endif

endmodule
