module hfh_gap #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic tick_i,
    input logic hold_valid_i,
    input hfh_pkg::hfh_hold_t hold_i,
    input logic gap_cmd_valid_i,
    input hfh_pkg::hfh_gap_cmd_t gap_cmd_i,
    output logic gap_cmd_ready_o,
    output logic gap_event_valid_o,
    output hfh_pkg::hfh_gap_event_t gap_event_o,
    input logic gap_event_ready_i,
    output logic drain_valid_o,
    output hfh_pkg::hfh_flit_t drain_flit_o,
    input logic drain_ready_i,
    input hfh_pkg::hfh_profile_t profile_i[CFG.num_profiles],
    input logic [hfh_pkg::ProfileW-1:0] channel_profile_i[CFG.num_channels],
    input hfh_pkg::hfh_subscription_t subscription_i[CFG.num_channels],
    input logic ring_backlog_i[CFG.num_rings],
    input logic space_ok_i[CFG.num_rings],
    input logic ring_record_i[CFG.num_rings],
    output logic cell_write_valid_o,
    output hfh_pkg::hfh_cell_write_t cell_write_o,
    input logic [hfh_pkg::CellW-1:0] cell_write_cell_i,
    output logic link_write_valid_o,
    output hfh_pkg::hfh_link_write_t link_write_o,
    output logic cell_read_valid_o,
    output logic [hfh_pkg::CellW-1:0] cell_read_cell_o,
    input logic cell_read_ready_i,
    input logic [hfh_pkg::CellW-1:0] cell_link_i,
    input logic cell_data_valid_i,
    input hfh_pkg::hfh_cell_t cell_data_i,
    output logic cell_free_valid_o,
    output hfh_pkg::hfh_cell_free_t cell_free_o
);

  import hfh_pkg::*;

  localparam int unsigned NumChannels = CFG.num_channels;
  localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned NumRuns = 2 * CFG.max_gaps;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned LinkDepth = 3;
  localparam int unsigned LinkCountW = $clog2(LinkDepth + 1);
  localparam int unsigned JobDepth = 16;
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);
  localparam int unsigned AllSteps = NumRuns + 2 + NumPorts;
  localparam int unsigned StepW = $clog2(AllSteps + 1);

  typedef struct packed {
    logic [CellW-1:0] head;
    logic [CellW-1:0] tail;
  } chain_t;

  typedef chain_t [NumRuns-1:0] runs_t;

  // runs behind the gap slots, ends in the run RAM and valid bits in flops
  logic                              run_valid_q         [NumChannels] [NumRuns];
  logic                              run_read;
  logic           [ChannelAddrW-1:0] run_read_channel;
  runs_t                             run_read_word;
  logic                              run_write;
  logic           [ChannelAddrW-1:0] run_write_channel;
  runs_t                             run_write_word;
  logic                              run_valid_write     [    NumRuns];
  logic                              forward_valid_q;
  logic           [ChannelAddrW-1:0] forward_channel_q;
  runs_t                             forward_word_q;

  // provisional runs and message tables, per port
  logic                              prov_valid_q        [   NumPorts];
  chain_t                            prov_q              [   NumPorts];
  logic           [ChannelAddrW-1:0] prov_channel_q      [   NumPorts];
  logic           [  ProvisionalW:0] prov_count_q        [   NumPorts];
  logic                              table_write         [   NumPorts];
  logic           [ProvisionalW-1:0] table_write_index;
  logic           [       CellW-1:0] table_first_data    [   NumPorts];
  logic           [       CellW-1:0] table_last_data     [   NumPorts];

  // drain lists
  logic           [             1:0] list_valid          [NumChannels];
  logic           [       CellW-1:0] list_head           [NumChannels] [      2];
  logic           [       CellW-1:0] list_tail           [NumChannels] [      2];
  logic                              append_valid;
  logic           [ChannelAddrW-1:0] append_channel;
  logic                              append_bank;
  chain_t                            append_chain;
  logic           [   PositionW-1:0] append_position;
  logic           [      EpochW-1:0] append_epoch;
  logic                              swap_valid;
  logic                              flush_valid;
  logic           [             1:0] flush_banks;
  logic                              stop_valid;
  logic                              drain_busy;
  logic           [ChannelAddrW-1:0] drain_busy_channel;

  // chains to free
  logic                              discard_valid;
  chain_t                            discard_chain;
  logic           [ChannelAddrW-1:0] discard_channel;
  logic           [   JobCountW-1:0] discard_room;

  // link writes, one per cycle
  logic                              link_push           [          2];
  logic           [       CellW-1:0] link_address        [          2];
  logic           [       CellW-1:0] link_next           [          2];
  logic           [       CellW-1:0] link_queue_address_q[  LinkDepth];
  logic           [       CellW-1:0] link_queue_next_q   [  LinkDepth];
  logic           [  LinkCountW-1:0] link_count_q;
  logic                              link_busy;
  logic                              link_overflow;

  // hold stage
  logic                              hold_valid_q;
  hfh_hold_t                         hold_q;
  logic                              hold_open_q;
  hfh_hold_t                         hold_first_q;
  logic           [       CellW-1:0] item_head_q;
  logic           [       CellW-1:0] previous_cell_q;
  runs_t                             op_word_q;
  runs_t                             hold_word;
  hfh_hold_t                         place_hold;
  logic           [ChannelAddrW-1:0] hold_channel;
  logic           [ChannelAddrW-1:0] place_channel;

  // command stage
  logic                              cmd_accept;
  logic                              cmd_valid_q;
  hfh_gap_cmd_t                      cmd_q;
  logic                              flush_busy_q;
  logic           [    AllSteps-1:0] flush_pending_q;
  chain_t                            flush_chain_q       [   AllSteps];
  logic           [ChannelAddrW-1:0] flush_channel_q;
  logic                              flush_push;
  logic           [       StepW-1:0] flush_index;
  runs_t                             cmd_word;
  logic           [ChannelAddrW-1:0] cmd_channel;
  chain_t                            piece;

  // timers and events
  logic                              timer_start;
  logic                              timer_stop;
  logic                              timer_event_valid;
  hfh_gap_event_t                    timer_event;
  logic                              timer_event_ready;
  logic                              report_valid;
  hfh_gap_event_t                    report;
  logic                              report_ready;
  logic                              event_valid_q;
  hfh_gap_event_t                    event_q;
  logic                              event_turn_q;

  // the channel fields are sized for the full configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ChannelAddrW-1:0] channel_of(input logic [ChannelW-1:0] channel);
    return channel[ChannelAddrW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SlotW-1:0] run_of(input logic [SlotW-1:0] slot);
    return slot;
  endfunction

  // run RAM
  hfh_ram_1r1w #(
      .DEPTH(NumChannels),
      .WIDTH($bits(runs_t))
  ) u_runs (
      .clk_i       (clk_i),
      .write_i     (run_write),
      .write_addr_i(run_write_channel),
      .write_data_i(run_write_word),
      .read_i      (run_read),
      .read_addr_i (run_read_channel),
      .read_data_o (run_read_word)
  );

  assign hold_channel = channel_of(hold_i.channel);
  assign cmd_channel  = channel_of(cmd_q.channel);

  always_comb begin
    run_read = 1'b0;
    run_read_channel = hold_channel;
    if (hold_valid_i && hold_i.flit.sop) begin
      run_read = 1'b1;
    end else if (cmd_accept) begin
      run_read = 1'b1;
      run_read_channel = channel_of(gap_cmd_i.channel);
    end
  end

  // message tables, first and last cell of each held message
  for (genvar p = 0; p < NumPorts; p++) begin : gen_table
    hfh_ram_1r1w #(
        .DEPTH(ProvisionalDepth),
        .WIDTH(CellW)
    ) u_first (
        .clk_i       (clk_i),
        .write_i     (table_write[p]),
        .write_addr_i(table_write_index),
        .write_data_i(item_head),
        .read_i      (cmd_accept && gap_cmd_i.port == p[0]),
        .read_addr_i (gap_cmd_i.first),
        .read_data_o (table_first_data[p])
    );

    hfh_ram_1r1w #(
        .DEPTH(ProvisionalDepth),
        .WIDTH(CellW)
    ) u_last (
        .clk_i       (clk_i),
        .write_i     (table_write[p]),
        .write_addr_i(table_write_index),
        .write_data_i(cell_write_cell_i),
        .read_i      (cmd_accept && gap_cmd_i.port == p[0]),
        .read_addr_i (gap_cmd_i.last),
        .read_data_o (table_last_data[p])
    );
  end

  logic [CellW-1:0] item_head;

  assign item_head = hold_q.flit.sop ? cell_write_cell_i : item_head_q;

  // holds: the cell is written a cycle after the flit, and the item is placed at its last flit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_q       <= '0;
    end else begin
      hold_valid_q <= hold_valid_i;
      if (hold_valid_i) begin
        hold_q <= hold_i;
      end
    end
  end

  always_comb begin
    hold_word = (forward_valid_q && forward_channel_q == channel_of(hold_q.channel)) ?
        forward_word_q : run_read_word;
    if (!hold_q.flit.sop) begin
      hold_word = op_word_q;
    end
    place_hold = hold_q.flit.sop ? hold_q : hold_first_q;
    place_channel = channel_of(place_hold.channel);
  end

  // cell write and the link into the target chain at the first cell
  always_comb begin
    logic bank;
    logic [SlotW-1:0] slot;
    bank = place_hold.slot[SlotW-1];
    slot = run_of(place_hold.slot);
    cell_write_valid_o = hold_valid_q;
    cell_write_o = '0;
    cell_write_o.content.data = hold_q.flit.data;
    cell_write_o.content.desc.line = hold_q.flit.item.line;
    cell_write_o.content.desc.timestamp = hold_q.flit.item.timestamp;
    cell_write_o.content.desc.length = hold_q.flit.item.length;
    cell_write_o.content.desc.index = hold_q.flit.item.index;
    cell_write_o.content.desc.first_in_packet = hold_q.flit.item.first_in_packet;
    cell_write_o.content.desc.last_in_packet = hold_q.flit.item.last_in_packet;
    cell_write_o.content.desc.packet_flits = hold_q.flit.item.packet_flits;
    if (!hold_q.flit.sop) begin
      cell_write_o.link_valid   = 1'b1;
      cell_write_o.link_address = previous_cell_q;
    end else begin
      case (hold_q.place)
        PLACE_PROVISIONAL: begin
          cell_write_o.link_valid   = prov_valid_q[hold_q.port];
          cell_write_o.link_address = prov_q[hold_q.port].tail;
        end
        PLACE_DRAIN: begin
          cell_write_o.link_valid   = list_valid[place_channel][bank];
          cell_write_o.link_address = list_tail[place_channel][bank];
        end
        PLACE_APPEND, PLACE_JOIN: begin
          cell_write_o.link_valid   = run_valid_q[place_channel][slot];
          cell_write_o.link_address = hold_word[slot].tail;
        end
        default: begin
          cell_write_o.link_valid = 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_open_q     <= 1'b0;
      hold_first_q    <= '0;
      item_head_q     <= '0;
      previous_cell_q <= '0;
    end else if (hold_valid_q) begin
      hold_open_q     <= !hold_q.flit.eop;
      previous_cell_q <= cell_write_cell_i;
      if (hold_q.flit.sop) begin
        hold_first_q <= hold_q;
        item_head_q  <= cell_write_cell_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_valid_q && hold_q.flit.sop) begin
      op_word_q <= hold_word;
    end
  end

  // commands wait for a hold in progress, and each takes one cycle
  assign cmd_accept = gap_cmd_valid_i && gap_cmd_ready_o;

  always_comb begin
    cmd_word = (forward_valid_q && forward_channel_q == cmd_channel) ? forward_word_q :
        run_read_word;
    piece.head = table_first_data[cmd_q.port];
    piece.tail = table_last_data[cmd_q.port];
  end

  // placement, link writes and run updates of holds and commands
  logic                          place_valid;
  hfh_place_e                    place;
  logic       [       SlotW-1:0] place_slot;
  logic       [       SlotW-1:0] place_slot_next;
  chain_t                        place_item;
  logic                          place_link_first;
  runs_t                         place_word;
  logic       [   PositionW-1:0] place_position;
  logic       [      EpochW-1:0] place_epoch;
  logic       [ChannelAddrW-1:0] place_target;

  always_comb begin
    place_valid      = 1'b0;
    place            = PLACE_FREE;
    place_slot       = '0;
    place_slot_next  = '0;
    place_item       = '0;
    place_link_first = 1'b0;
    place_word       = hold_word;
    place_position   = '0;
    place_epoch      = '0;
    place_target     = place_channel;
    if (hold_valid_q && hold_q.flit.eop) begin
      place_valid     = 1'b1;
      place           = place_hold.place;
      place_slot      = place_hold.slot;
      place_slot_next = place_hold.slot_next;
      place_item      = '{head: item_head, tail: cell_write_cell_i};
      place_position  = place_hold.flit.item.position;
      place_epoch     = place_hold.epoch;
    end else if (cmd_valid_q && cmd_q.op == GAP_COMMIT) begin
      place_valid      = 1'b1;
      place            = cmd_q.place;
      place_slot       = cmd_q.slot;
      place_slot_next  = cmd_q.slot_next;
      place_item       = piece;
      place_link_first = 1'b1;
      place_word       = cmd_word;
      place_position   = cmd_q.position;
      place_epoch      = cmd_q.epoch;
      place_target     = cmd_channel;
    end
  end

  always_comb begin
    logic [SlotW-1:0] slot;
    logic [SlotW-1:0] slot_next;
    logic bank;
    slot              = run_of(place_slot);
    slot_next         = run_of(place_slot_next);
    bank              = place_slot[SlotW-1];

    run_write         = 1'b0;
    run_write_channel = place_target;
    run_write_word    = place_word;
    for (int unsigned r = 0; r < NumRuns; r++) begin
      run_valid_write[r] = run_valid_q[place_target][r];
    end
    for (int unsigned k = 0; k < 2; k++) begin
      link_push[k]    = 1'b0;
      link_address[k] = '0;
      link_next[k]    = '0;
    end
    append_valid    = 1'b0;
    append_channel  = place_target;
    append_bank     = bank;
    append_chain    = place_item;
    append_position = place_position;
    append_epoch    = place_epoch;
    discard_valid   = 1'b0;
    discard_chain   = place_item;
    discard_channel = place_target;

    if (place_valid) begin
      case (place)
        PLACE_DRAIN: begin
          append_valid = 1'b1;
          if (place_link_first && list_valid[place_target][bank]) begin
            link_push[0]    = 1'b1;
            link_address[0] = list_tail[place_target][bank];
            link_next[0]    = place_item.head;
          end
        end
        PLACE_APPEND: begin
          run_write = 1'b1;
          if (run_valid_q[place_target][slot]) begin
            run_write_word[slot].tail = place_item.tail;
            if (place_link_first) begin
              link_push[0]    = 1'b1;
              link_address[0] = place_word[slot].tail;
              link_next[0]    = place_item.head;
            end
          end else begin
            run_write_word[slot] = place_item;
          end
          run_valid_write[slot] = 1'b1;
        end
        PLACE_PREPEND: begin
          run_write = 1'b1;
          if (run_valid_q[place_target][slot]) begin
            run_write_word[slot].head = place_item.head;
            link_push[1]    = 1'b1;
            link_address[1] = place_item.tail;
            link_next[1]    = place_word[slot].head;
          end else begin
            run_write_word[slot] = place_item;
          end
          run_valid_write[slot] = 1'b1;
        end
        PLACE_NEW_RUN: begin
          run_write = 1'b1;
          run_write_word[slot_next] = place_word[slot];
          run_valid_write[slot_next] = run_valid_q[place_target][slot];
          run_write_word[slot] = place_item;
          run_valid_write[slot] = 1'b1;
        end
        PLACE_JOIN: begin
          run_write = 1'b1;
          if (run_valid_q[place_target][slot]) begin
            if (place_link_first) begin
              link_push[0]    = 1'b1;
              link_address[0] = place_word[slot].tail;
              link_next[0]    = place_item.head;
            end
          end else begin
            run_write_word[slot].head = place_item.head;
          end
          if (run_valid_q[place_target][slot_next]) begin
            link_push[1]    = 1'b1;
            link_address[1] = place_item.tail;
            link_next[1]    = place_word[slot_next].head;
            run_write_word[slot].tail = place_word[slot_next].tail;
          end else begin
            run_write_word[slot].tail = place_item.tail;
          end
          run_valid_write[slot] = 1'b1;
          run_valid_write[slot_next] = 1'b0;
        end
        PLACE_PROVISIONAL: begin
        end
        default: begin
          discard_valid = 1'b1;
        end
      endcase
    end

    // commands other than commits
    if (cmd_valid_q && !place_valid) begin
      case (cmd_q.op)
        GAP_DRAIN: begin
          run_write_channel = cmd_channel;
          run_write_word    = cmd_word;
          if (run_valid_q[cmd_channel][run_of(cmd_q.slot)]) begin
            append_valid    = 1'b1;
            append_channel  = cmd_channel;
            append_bank     = cmd_q.slot[SlotW-1];
            append_chain    = cmd_word[run_of(cmd_q.slot)];
            append_position = cmd_q.position;
            append_epoch    = cmd_q.epoch;
            if (list_valid[cmd_channel][cmd_q.slot[SlotW-1]]) begin
              link_push[0]    = 1'b1;
              link_address[0] = list_tail[cmd_channel][cmd_q.slot[SlotW-1]];
              link_next[0]    = cmd_word[run_of(cmd_q.slot)].head;
            end
            for (int unsigned r = 0; r < NumRuns; r++) begin
              run_valid_write[r] = run_valid_q[cmd_channel][r];
            end
            run_valid_write[run_of(cmd_q.slot)] = 1'b0;
            run_write = 1'b1;
          end
        end
        GAP_DISCARD: begin
          run_write_channel = cmd_channel;
          run_write_word    = cmd_word;
          for (int unsigned r = 0; r < NumRuns; r++) begin
            run_valid_write[r] = run_valid_q[cmd_channel][r];
          end
          discard_channel = cmd_channel;
          if (cmd_q.all) begin
            // every chain of the channel goes to the flush queue below
            for (int unsigned r = 0; r < NumRuns; r++) begin
              run_valid_write[r] = 1'b0;
            end
            run_write = 1'b1;
          end else if (cmd_q.place == PLACE_PROVISIONAL) begin
            discard_valid = prov_valid_q[cmd_q.port];
            discard_chain = prov_q[cmd_q.port];
          end else begin
            discard_valid = run_valid_q[cmd_channel][run_of(cmd_q.slot)];
            discard_chain = cmd_word[run_of(cmd_q.slot)];
            run_valid_write[run_of(cmd_q.slot)] = 1'b0;
            run_write = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // A command is taken only when its links and frees fit, so it completes in its one cycle and
  // a hold that follows it is placed after it. A channel flush waits until the drain engine has
  // left the channel.
  logic flush_engine;
  logic cmd_apply;

  assign flush_engine = gap_cmd_valid_i && gap_cmd_i.op == GAP_DISCARD && gap_cmd_i.all;
  assign stop_valid = (flush_engine && !cmd_valid_q) ||
      (cmd_valid_q && cmd_q.op == GAP_DISCARD && cmd_q.all);

  assign gap_cmd_ready_o = rst_ni && !hold_valid_i && !hold_valid_q && !hold_open_q &&
      !flush_busy_q && discard_room >= JobCountW'(3) && link_count_q <= LinkCountW'(1) &&
      !(flush_engine && (cmd_valid_q || (drain_busy &&
        drain_busy_channel == channel_of(
      gap_cmd_i.channel
  ))));

  assign cmd_apply = cmd_valid_q;

  always_comb begin
    swap_valid  = cmd_valid_q && cmd_q.op == GAP_BANK_SWAP;
    flush_valid = cmd_valid_q && cmd_q.op == GAP_DISCARD && cmd_q.all;
    flush_banks = 2'b11;
    timer_start = cmd_valid_q && cmd_q.op == GAP_TIMER_START;
    timer_stop  = cmd_valid_q && cmd_q.op == GAP_TIMER_STOP;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
    end else begin
      cmd_valid_q <= cmd_accept;
      if (cmd_accept) begin
        cmd_q <= gap_cmd_i;
      end
    end
  end

  // chains of a flushed channel are freed one per cycle behind the commands
  always_comb begin
    flush_push  = 1'b0;
    flush_index = '0;
    for (int i = AllSteps - 1; i >= 0; i--) begin
      if (flush_pending_q[i]) begin
        flush_push  = discard_room >= JobCountW'(2);
        flush_index = StepW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_busy_q    <= 1'b0;
      flush_pending_q <= '0;
      flush_channel_q <= '0;
    end else begin
      if (flush_valid) begin
        flush_busy_q    <= 1'b1;
        flush_channel_q <= cmd_channel;
        for (int unsigned r = 0; r < NumRuns; r++) begin
          flush_pending_q[r] <= run_valid_q[cmd_channel][r];
          flush_chain_q[r]   <= cmd_word[r];
        end
        for (int unsigned b = 0; b < 2; b++) begin
          flush_pending_q[NumRuns+b] <= list_valid[cmd_channel][b];
          flush_chain_q[NumRuns+b] <= '{
              head: list_head[cmd_channel][b],
              tail: list_tail[cmd_channel][b]
          };
        end
        for (int unsigned p = 0; p < NumPorts; p++) begin
          flush_pending_q[NumRuns+2+p] <= prov_valid_q[p] && prov_channel_q[p] == cmd_channel;
          flush_chain_q[NumRuns+2+p]   <= prov_q[p];
        end
      end else if (flush_busy_q) begin
        if (flush_push && !discard_valid) begin
          flush_pending_q[flush_index] <= 1'b0;
        end
        if (flush_pending_q == '0) begin
          flush_busy_q <= 1'b0;
        end
      end
    end
  end

  // effects of a hold's last flit or a command
  logic apply_hold;
  logic apply_any;

  assign apply_hold = hold_valid_q && hold_q.flit.eop;
  assign apply_any  = apply_hold || cmd_apply;

  // run valid bits and the RAM forward of the last write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        for (int unsigned r = 0; r < NumRuns; r++) begin
          run_valid_q[c][r] <= 1'b0;
        end
      end
      forward_valid_q   <= 1'b0;
      forward_channel_q <= '0;
    end else begin
      forward_valid_q <= run_write && apply_any;
      if (run_write && apply_any) begin
        forward_channel_q <= run_write_channel;
        for (int unsigned r = 0; r < NumRuns; r++) begin
          run_valid_q[run_write_channel][r] <= run_valid_write[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_write && apply_any) begin
      forward_word_q <= run_write_word;
    end
  end

  // provisional runs
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      table_write[p] = apply_hold && place_hold.place == PLACE_PROVISIONAL &&
          place_hold.port == p[0];
    end
    table_write_index = ProvisionalW'(prov_count_q[place_hold.port]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        prov_valid_q[p]   <= 1'b0;
        prov_q[p]         <= '0;
        prov_channel_q[p] <= '0;
        prov_count_q[p]   <= '0;
      end
    end else begin
      if (apply_hold && place_hold.place == PLACE_PROVISIONAL) begin
        prov_count_q[place_hold.port]   <= prov_count_q[place_hold.port] + 1'b1;
        prov_q[place_hold.port].tail    <= place_item.tail;
        prov_channel_q[place_hold.port] <= place_channel;
        if (!prov_valid_q[place_hold.port]) begin
          prov_q[place_hold.port].head <= place_item.head;
        end
        prov_valid_q[place_hold.port] <= 1'b1;
      end
      if (cmd_apply && cmd_q.op == GAP_COMMIT &&
          {1'b0, cmd_q.last} + 1'b1 >= prov_count_q[cmd_q.port]) begin
        prov_valid_q[cmd_q.port] <= 1'b0;
        prov_count_q[cmd_q.port] <= '0;
      end
      if (cmd_apply && cmd_q.op == GAP_DISCARD && !cmd_q.all &&
          cmd_q.place == PLACE_PROVISIONAL) begin
        prov_valid_q[cmd_q.port] <= 1'b0;
        prov_count_q[cmd_q.port] <= '0;
      end
      if (flush_valid) begin
        for (int unsigned p = 0; p < NumPorts; p++) begin
          if (prov_channel_q[p] == cmd_channel) begin
            prov_valid_q[p] <= 1'b0;
            prov_count_q[p] <= '0;
          end
        end
      end
    end
  end

  // A command's link writes go out at once when the queue is empty, and queued ones hold off reads
  // of the chains until they are written. A hold's link names the cell hfh_buf allocated in the
  // same cycle, so it always goes through the queue. The direct links are worked out again from
  // the command alone, because the shared placement logic would still carry cell_write_cell_i to
  // link_write_o in timing even though a hold and a command never apply in one cycle.
  logic             link_direct;
  logic [CellW-1:0] link_direct_address;
  logic [CellW-1:0] link_direct_next;
  logic             cmd_link_push       [2];
  logic [CellW-1:0] cmd_link_address    [2];
  logic [CellW-1:0] cmd_link_next       [2];

  assign link_busy = link_count_q != '0;

  always_comb begin
    logic [SlotW-1:0] slot;
    logic [SlotW-1:0] slot_next;
    logic             bank;
    slot      = run_of(cmd_q.slot);
    slot_next = run_of(cmd_q.slot_next);
    bank      = cmd_q.slot[SlotW-1];
    for (int unsigned k = 0; k < 2; k++) begin
      cmd_link_push[k]    = 1'b0;
      cmd_link_address[k] = '0;
      cmd_link_next[k]    = '0;
    end

    if (cmd_q.op == GAP_COMMIT) begin
      case (cmd_q.place)
        PLACE_DRAIN: begin
          cmd_link_push[0]    = list_valid[cmd_channel][bank];
          cmd_link_address[0] = list_tail[cmd_channel][bank];
          cmd_link_next[0]    = piece.head;
        end
        PLACE_APPEND: begin
          cmd_link_push[0]    = run_valid_q[cmd_channel][slot];
          cmd_link_address[0] = cmd_word[slot].tail;
          cmd_link_next[0]    = piece.head;
        end
        PLACE_PREPEND: begin
          cmd_link_push[1]    = run_valid_q[cmd_channel][slot];
          cmd_link_address[1] = piece.tail;
          cmd_link_next[1]    = cmd_word[slot].head;
        end
        PLACE_JOIN: begin
          cmd_link_push[0]    = run_valid_q[cmd_channel][slot];
          cmd_link_address[0] = cmd_word[slot].tail;
          cmd_link_next[0]    = piece.head;
          cmd_link_push[1]    = run_valid_q[cmd_channel][slot_next];
          cmd_link_address[1] = piece.tail;
          cmd_link_next[1]    = cmd_word[slot_next].head;
        end
        default: begin
        end
      endcase
    end else if (cmd_q.op == GAP_DRAIN) begin
      cmd_link_push[0]    = run_valid_q[cmd_channel][slot] && list_valid[cmd_channel][bank];
      cmd_link_address[0] = list_tail[cmd_channel][bank];
      cmd_link_next[0]    = cmd_word[slot].head;
    end
  end

  always_comb begin
    link_direct = 1'b0;
    link_direct_address = cmd_link_address[0];
    link_direct_next = cmd_link_next[0];
    if (link_count_q == '0 && cmd_apply) begin
      for (int k = 1; k >= 0; k--) begin
        if (cmd_link_push[k]) begin
          link_direct = 1'b1;
          link_direct_address = cmd_link_address[k];
          link_direct_next = cmd_link_next[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_count_q  <= '0;
      link_overflow <= 1'b0;
    end else begin
      int unsigned fill;
      logic skip;
      fill = int'(link_count_q);
      skip = link_direct;
      if (link_count_q != '0) begin
        for (int unsigned i = 0; i + 1 < LinkDepth; i++) begin
          link_queue_address_q[i] <= link_queue_address_q[i+1];
          link_queue_next_q[i]    <= link_queue_next_q[i+1];
        end
        fill = fill - 1;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (link_push[k] && apply_any) begin
          if (skip) begin
            skip = 1'b0;
          end else if (fill < LinkDepth) begin
            link_queue_address_q[fill[$clog2(LinkDepth)-1:0]] <= link_address[k];
            link_queue_next_q[fill[$clog2(LinkDepth)-1:0]]    <= link_next[k];
            fill = fill + 1;
          end else begin
            link_overflow <= 1'b1;
          end
        end
      end
      link_count_q <= LinkCountW'(fill);
    end
  end

  assign link_write_valid_o   = link_count_q != '0 || link_direct;
  assign link_write_o.address = link_count_q != '0 ? link_queue_address_q[0] : link_direct_address;
  assign link_write_o.next    = link_count_q != '0 ? link_queue_next_q[0] : link_direct_next;

  // a held item brings its cells to the drain list, and runs and commit pieces bring none
  logic [7:0] append_cells;

  always_comb begin
    logic [LengthW-1:0] cells;
    cells = (place_hold.flit.item.length + LengthW'(BeatBytes - 1)) / LengthW'(BeatBytes);
    append_cells = '0;
    if (apply_hold) begin
      append_cells = (cells == '0) ? 8'd1 : ((cells > LengthW'(8'hff)) ? 8'hff : 8'(cells));
    end
  end

  // drain engine, discards and reports
  hfh_gap_drain #(
      .CFG(CFG)
  ) u_drain (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .append_valid_i(append_valid && apply_any),
      .append_channel_i(append_channel),
      .append_bank_i(append_bank),
      .append_head_i(append_chain.head),
      .append_tail_i(append_chain.tail),
      .append_position_i(append_position),
      .append_epoch_i(append_epoch),
      .append_cells_i(append_cells),
      .list_valid_o(list_valid),
      .list_head_o(list_head),
      .list_tail_o(list_tail),
      .swap_valid_i(swap_valid),
      .swap_channel_i(cmd_channel),
      .swap_position_i(cmd_q.position),
      .swap_epoch_i(cmd_q.epoch),
      .flush_valid_i(flush_valid),
      .flush_channel_i(cmd_channel),
      .flush_banks_i(flush_banks),
      .stop_valid_i(stop_valid),
      .stop_channel_i(cmd_channel),
      .busy_o(drain_busy),
      .busy_channel_o(drain_busy_channel),
      .discard_valid_i((discard_valid && apply_any) || flush_push),
      .discard_head_i   (discard_valid && apply_any ? discard_chain.head :
                         flush_chain_q[flush_index].head),
      .discard_tail_i   (discard_valid && apply_any ? discard_chain.tail :
                         flush_chain_q[flush_index].tail),
      .discard_channel_i(discard_valid && apply_any ? discard_channel : flush_channel_q),
      .discard_room_o(discard_room),
      .link_busy_i(link_busy),
      .profile_i(profile_i),
      .channel_profile_i(channel_profile_i),
      .subscription_i(subscription_i),
      .ring_backlog_i(ring_backlog_i),
      .space_ok_i(space_ok_i),
      .ring_record_i(ring_record_i),
      .drain_valid_o(drain_valid_o),
      .drain_flit_o(drain_flit_o),
      .drain_ready_i(drain_ready_i),
      .cell_read_valid_o(cell_read_valid_o),
      .cell_read_cell_o(cell_read_cell_o),
      .cell_read_ready_i(cell_read_ready_i),
      .cell_link_i(cell_link_i),
      .cell_data_valid_i(cell_data_valid_i),
      .cell_data_i(cell_data_i),
      .cell_free_valid_o(cell_free_valid_o),
      .cell_free_o(cell_free_o),
      .report_valid_o(report_valid),
      .report_o(report),
      .report_ready_i(report_ready)
  );

  // gap windows and the session timer
  hfh_gap_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tick_i       (tick_i),
      .start_valid_i(timer_start),
      .stop_valid_i (timer_stop),
      .channel_i    (cmd_channel),
      .slot_i       (cmd_q.slot),
      .ticks_i      (cmd_q.ticks),
      .event_valid_o(timer_event_valid),
      .event_o      (timer_event),
      .event_ready_i(timer_event_ready)
  );

  // events to hfh_seq, drain reports and expiries in turn
  always_comb begin
    logic take_report;
    take_report = report_valid && (!timer_event_valid || !event_turn_q);
    report_ready = (!event_valid_q || gap_event_ready_i) && take_report;
    timer_event_ready = (!event_valid_q || gap_event_ready_i) && !take_report && timer_event_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_q       <= '0;
      event_turn_q  <= 1'b0;
    end else begin
      if (event_valid_q && gap_event_ready_i) begin
        event_valid_q <= 1'b0;
      end
      if (report_ready) begin
        event_valid_q <= 1'b1;
        event_q       <= report;
        event_turn_q  <= 1'b1;
      end else if (timer_event_ready) begin
        event_valid_q <= 1'b1;
        event_q       <= timer_event;
        event_turn_q  <= 1'b0;
      end
    end
  end

  assign gap_event_valid_o = event_valid_q;
  assign gap_event_o = event_q;

`ifndef SYNTHESIS
  hold_and_command_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(apply_hold && cmd_apply));

  hold_items_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_valid_i |-> hold_i.flit.sop == (hold_valid_q ? hold_q.flit.eop : !hold_open_q));

  link_queue_never_overflows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_overflow);

  for (genvar k = 0; k < 2; k++) begin : gen_link_check
    command_links_match_placement_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_apply |-> cmd_link_push[k] == link_push[k] &&
            (!link_push[k] || (cmd_link_address[k] == link_address[k] &&
                               cmd_link_next[k] == link_next[k])));
  end

  commit_piece_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_q && cmd_q.op == GAP_COMMIT |-> cmd_q.first <= cmd_q.last);

  flush_leaves_no_engine_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid |-> !(drain_busy && drain_busy_channel == cmd_channel));

  provisional_table_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_hold && place_hold.place == PLACE_PROVISIONAL |->
          32'(prov_count_q[place_hold.port]) < ProvisionalDepth);

  discard_job_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      discard_valid && apply_any |-> discard_room != '0);

  gap_event_holds_until_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gap_event_valid_o && !gap_event_ready_i |=> gap_event_valid_o && $stable(
      gap_event_o
  ));

  command_holds_until_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gap_cmd_valid_i && !gap_cmd_ready_o |=> gap_cmd_valid_i);
`endif

endmodule
