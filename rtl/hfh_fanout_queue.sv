module hfh_fanout_queue #(
    parameter  hfh_pkg::hfh_cfg_t CFG    = hfh_pkg::HFH_CFG,
    localparam int unsigned       AllocW = $clog2(CFG.queue_beats + 1)
) (
    input  logic                                        clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                        flush_i,
    input  logic                                        write_i,
    // the urgent bit of this ring comes on write_urgent_i
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_pkg::hfh_flit_t                          write_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        write_urgent_i,
    input  logic                                        write_gap_i,
    input  logic               [hfh_pkg::PositionW-1:0] write_gap_first_i,
    input  logic                                        write_gap_urgent_i,
    input  logic               [                  16:0] write_bytes_i,
    input  logic               [            AllocW-1:0] reserve_i,
    input  logic               [            AllocW-1:0] release_i,
    output logic               [            AllocW-1:0] alloc_o,
    input  logic                                        pop_i,
    output hfh_pkg::hfh_flit_t                          read_flit_o,
    output logic                                        read_gap_o,
    output logic               [hfh_pkg::PositionW-1:0] read_gap_first_o,
    output logic                                        read_gap_urgent_o,
    output logic               [                   7:0] items_o,
    output logic               [                  16:0] head_bytes_o,
    output logic                                        present_o,
    output logic                                        more_o,
    output logic                                        next_valid_o,
    output logic               [                  16:0] next_bytes_o,
    output logic                                        urgent_o,
    output logic                                        backlog_o
);

  localparam int unsigned Depth = CFG.queue_beats;
  localparam int unsigned PointerW = $clog2(Depth);
  localparam int unsigned ItemsW = AllocW + 1;
  localparam int unsigned BytesW = 17;
  localparam logic [BytesW-1:0] GapRecordBytes = BytesW'(hfh_pkg::RecordHeaderBytes + 8);
  localparam logic [AllocW-1:0] OneFlit = 1;
  localparam logic [AllocW-1:0] HalfDepth = AllocW'(Depth / 2);
  localparam logic [AllocW-1:0] FullDepth = AllocW'(Depth);
  localparam logic [ItemsW-1:0] OneItem = 1;
  localparam logic [ItemsW-1:0] MaxItems = 255;
  localparam logic [PointerW-1:0] NextEntry = 1;

  // one entry per flit, the data beat sits in its own RAM
  typedef struct packed {
    logic                          sop;
    logic                          eop;
    logic                          urgent;
    hfh_pkg::hfh_item_t            item;
    logic [hfh_pkg::PositionW-1:0] gap_first;
  } entry_t;

  // one entry per complete item
  typedef struct packed {
    logic [BytesW-1:0] bytes;
    logic [AllocW-1:0] flits;
    logic              urgent;
    logic              gap;
    logic              gap_urgent;
  } info_t;

  logic                  write;
  logic                  item_done;
  logic                  push_gap;
  info_t                 current_q;
  logic   [  AllocW-1:0] current_flits_q;
  info_t                 push_base;
  info_t                 push_info;

  logic   [PointerW-1:0] write_pointer_q;
  logic   [PointerW-1:0] read_pointer_q;
  logic   [  AllocW-1:0] occupancy_q;
  logic   [  AllocW-1:0] occupancy_d;
  logic   [  AllocW-1:0] committed_q;
  logic   [  AllocW-1:0] alloc_q;

  logic   [PointerW-1:0] info_write_q;
  logic   [PointerW-1:0] info_read_q;
  logic   [PointerW-1:0] info_read_d;
  logic   [  AllocW-1:0] info_count_q;
  logic   [  AllocW-1:0] info_count_d;
  info_t                 info_read_data;
  info_t                 next_bypass_data_q;
  logic                  next_bypass_q;
  info_t                 next_view;
  info_t                 head_q;
  info_t                 head_d;

  logic                  gap_pending;
  logic                  pop_gap;
  logic                  pop_flit;
  logic                  item_end;
  logic                  gap_done_q;
  logic                  gap_done_d;
  logic   [  AllocW-1:0] head_popped_q;
  logic   [  ItemsW-1:0] items_q;
  logic   [  ItemsW-1:0] items_d;
  logic   [  ItemsW-1:0] urgent_count_q;
  logic   [  ItemsW-1:0] urgent_count_d;

  entry_t                write_entry;
  entry_t                read_entry;

  // write side
  assign write = write_i && !flush_i;
  assign item_done = write && write_flit_i.eop;

  // the gap bit of a first flit comes late from the lane, so it is kept out of push_base
  always_comb begin
    if (write_flit_i.sop) begin
      push_base.bytes      = write_bytes_i;
      push_base.flits      = OneFlit;
      push_base.urgent     = write_urgent_i;
      push_base.gap        = 1'b0;
      push_base.gap_urgent = write_gap_urgent_i;
    end else begin
      push_base       = current_q;
      push_base.flits = current_flits_q + OneFlit;
    end
    push_gap = write_flit_i.sop ? write_gap_i : current_q.gap;
    push_info = push_base;
    push_info.gap = push_gap;
  end

  always_comb begin
    write_entry.sop       = write_flit_i.sop;
    write_entry.eop       = write_flit_i.eop;
    write_entry.urgent    = write_urgent_i;
    write_entry.item      = write_flit_i.item;
    write_entry.gap_first = write_gap_first_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q       <= '0;
      current_flits_q <= '0;
    end else if (write && write_flit_i.sop) begin
      current_q       <= push_info;
      current_flits_q <= OneFlit;
    end else if (write) begin
      current_flits_q <= current_flits_q + OneFlit;
    end
  end

  // read side
  assign gap_pending = (info_count_q != '0) && head_q.gap && !gap_done_q;
  assign pop_gap = pop_i && gap_pending;
  assign pop_flit = pop_i && !gap_pending;
  assign item_end = pop_flit && (head_popped_q + OneFlit == head_q.flits);

  assign gap_done_d = item_end ? 1'b0 : (pop_gap ? 1'b1 : gap_done_q);

  // item FIFO with the head in a register and the next entry from the RAM
  assign info_read_d = flush_i ? '0 : info_read_q + PointerW'(item_end);
  assign next_view = next_bypass_q ? next_bypass_data_q : info_read_data;

  // Next state for each outcome of the lane's write, so that the admission decision, which
  // arrives late in the cycle, only selects among finished values.
  typedef struct packed {
    logic [AllocW-1:0] info_count;
    info_t             head;
    logic [ItemsW-1:0] items;
    logic [ItemsW-1:0] urgent_count;
    logic              next_valid;
    logic [BytesW-1:0] next_bytes;
    logic [BytesW-1:0] head_bytes;
    logic [7:0]        items_shown;
    logic              present;
    logic              more;
    logic              urgent;
  } step_t;

  function automatic step_t step(input logic done, input logic gap);
    info_t pushed;
    step_t next;
    pushed = push_base;
    pushed.gap = gap;

    next.info_count = info_count_q + AllocW'(done) - AllocW'(item_end);

    next.head = head_q;
    if (item_end) begin
      next.head = (info_count_q > OneFlit) ? next_view : pushed;
    end else if (info_count_q == '0) begin
      next.head = pushed;
    end

    next.items = items_q + (done ? OneItem + ItemsW'(gap) : '0) - ItemsW'(pop_gap)
        - ItemsW'(item_end);
    next.urgent_count = urgent_count_q
        + (done ? ItemsW'(pushed.urgent) + ItemsW'(gap && pushed.gap_urgent) : '0)
        - ItemsW'(pop_gap && head_q.gap_urgent) - ItemsW'(item_end && head_q.urgent);

    // record after the head, for a choice made while the head is being popped; unknown for a
    // cycle after the head moves, because the item RAM reads one entry ahead
    next.next_valid = 1'b0;
    next.next_bytes = '0;
    if (next.info_count != '0 && next.head.gap && !gap_done_d) begin
      next.next_valid = 1'b1;
      next.next_bytes = next.head.bytes;
    end else if (!item_end && info_count_q > OneFlit) begin
      next.next_valid = 1'b1;
      next.next_bytes = next_view.gap ? GapRecordBytes : next_view.bytes;
    end else if (!item_end && info_count_q == OneFlit && done) begin
      next.next_valid = 1'b1;
      next.next_bytes = gap ? GapRecordBytes : pushed.bytes;
    end

    if (next.info_count == '0) begin
      next.head_bytes = '0;
    end else if (next.head.gap && !gap_done_d) begin
      next.head_bytes = GapRecordBytes;
    end else begin
      next.head_bytes = next.head.bytes;
    end
    next.items_shown = (next.items > MaxItems) ? 8'd255 : next.items[7:0];
    next.present = next.items != '0;
    next.more = next.items > OneItem;
    next.urgent = next.urgent_count != '0;
    return next;
  endfunction

  step_t step_idle;
  step_t step_item;
  step_t step_gap;
  step_t step_d;
  logic  backlog_idle;
  logic  backlog_write;

  always_comb begin
    step_idle = step(1'b0, 1'b0);
    step_item = step(1'b1, 1'b0);
    step_gap  = step(1'b1, 1'b1);
    if (!item_done) begin
      step_d = step_idle;
    end else if (push_gap) begin
      step_d = step_gap;
    end else begin
      step_d = step_item;
    end
  end

  assign info_count_d = step_d.info_count;
  assign head_d = step_d.head;
  assign items_d = step_d.items;
  assign urgent_count_d = step_d.urgent_count;
  assign occupancy_d = occupancy_q + AllocW'(write) - AllocW'(pop_flit);
  assign backlog_idle = occupancy_q - AllocW'(pop_flit) > HalfDepth;
  assign backlog_write = occupancy_q + OneFlit - AllocW'(pop_flit) > HalfDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q    <= '0;
      read_pointer_q     <= '0;
      occupancy_q        <= '0;
      committed_q        <= '0;
      alloc_q            <= '0;
      info_write_q       <= '0;
      info_read_q        <= '0;
      info_count_q       <= '0;
      next_bypass_q      <= 1'b0;
      next_bypass_data_q <= '0;
      head_q             <= '0;
      gap_done_q         <= 1'b0;
      head_popped_q      <= '0;
      items_q            <= '0;
      urgent_count_q     <= '0;
    end else if (flush_i) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      occupancy_q     <= '0;
      committed_q     <= '0;
      alloc_q         <= '0;
      info_write_q    <= '0;
      info_read_q     <= '0;
      info_count_q    <= '0;
      next_bypass_q   <= 1'b0;
      gap_done_q      <= 1'b0;
      head_popped_q   <= '0;
      items_q         <= '0;
      urgent_count_q  <= '0;
    end else begin
      write_pointer_q <= write_pointer_q + PointerW'(write);
      read_pointer_q  <= read_pointer_q + PointerW'(pop_flit);
      occupancy_q     <= occupancy_d;
      committed_q     <= committed_q + (item_done ? push_info.flits : '0) - AllocW'(pop_flit);
      alloc_q         <= alloc_q + reserve_i - release_i - AllocW'(pop_flit);
      info_write_q    <= info_write_q + PointerW'(item_done);
      info_read_q     <= info_read_d;
      info_count_q    <= info_count_d;
      // the RAM returns old data when the entry it reads is written in the same cycle
      next_bypass_q   <= item_done && (info_write_q == info_read_d + NextEntry);
      if (item_done) begin
        next_bypass_data_q <= push_info;
      end
      head_q         <= head_d;
      gap_done_q     <= gap_done_d;
      head_popped_q  <= item_end ? '0 : head_popped_q + AllocW'(pop_flit);
      items_q        <= items_d;
      urgent_count_q <= urgent_count_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_o <= 1'b0;
      next_bytes_o <= '0;
    end else if (flush_i) begin
      next_valid_o <= 1'b0;
      next_bytes_o <= '0;
    end else begin
      next_valid_o <= step_d.next_valid;
      next_bytes_o <= step_d.next_bytes;
    end
  end

  // registered status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      items_o      <= '0;
      present_o    <= 1'b0;
      more_o       <= 1'b0;
      head_bytes_o <= '0;
      urgent_o     <= 1'b0;
      backlog_o    <= 1'b0;
    end else if (flush_i) begin
      items_o      <= '0;
      present_o    <= 1'b0;
      more_o       <= 1'b0;
      head_bytes_o <= '0;
      urgent_o     <= 1'b0;
      backlog_o    <= 1'b0;
    end else begin
      items_o      <= step_d.items_shown;
      present_o    <= step_d.present;
      more_o       <= step_d.more;
      head_bytes_o <= step_d.head_bytes;
      urgent_o     <= step_d.urgent;
      backlog_o    <= write ? backlog_write : backlog_idle;
    end
  end

  assign alloc_o = alloc_q;

  // memories
  hfh_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(hfh_pkg::BeatW)
  ) u_data_ram (
      .clk_i       (clk_i),
      .write_i     (write),
      .write_addr_i(write_pointer_q),
      .write_data_i(write_flit_i.data),
      .read_i      (pop_i),
      .read_addr_i (read_pointer_q),
      .read_data_o (read_flit_o.data)
  );

  hfh_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH($bits(entry_t))
  ) u_entry_ram (
      .clk_i       (clk_i),
      .write_i     (write),
      .write_addr_i(write_pointer_q),
      .write_data_i(write_entry),
      .read_i      (pop_i),
      .read_addr_i (read_pointer_q),
      .read_data_o (read_entry)
  );

  hfh_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH($bits(info_t))
  ) u_info_ram (
      .clk_i       (clk_i),
      .write_i     (item_done),
      .write_addr_i(info_write_q),
      .write_data_i(push_info),
      .read_i      (1'b1),
      .read_addr_i (info_read_d + NextEntry),
      .read_data_o (info_read_data)
  );

  assign read_flit_o.sop    = read_entry.sop;
  assign read_flit_o.eop    = read_entry.eop;
  assign read_flit_o.urgent = read_entry.urgent;
  assign read_flit_o.item   = read_entry.item;
  assign read_gap_first_o   = read_entry.gap_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_gap_o        <= 1'b0;
      read_gap_urgent_o <= 1'b0;
    end else begin
      read_gap_o        <= pop_gap;
      read_gap_urgent_o <= head_q.gap_urgent;
    end
  end

`ifndef SYNTHESIS
  never_overflows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> occupancy_q < FullDepth);

  reservation_bounds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_q <= FullDepth && occupancy_q <= alloc_q && committed_q <= occupancy_q);

  reservation_no_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      32'(alloc_q) + 32'(reserve_i) >= 32'(release_i) + 32'(pop_flit));

  reservation_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      32'(alloc_q) + 32'(reserve_i) <= Depth + 32'(release_i) + 32'(pop_flit));

  pop_committed_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> gap_pending || committed_q != '0);

  items_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (items_q == '0) == (info_count_q == '0) && info_count_q <= FullDepth);
`endif

endmodule
