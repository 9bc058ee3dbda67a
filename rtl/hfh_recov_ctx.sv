module hfh_recov_ctx
  import hfh_pkg::*;
  import hfh_recov_pkg::*;
#(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input  logic                            clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            tick_i,
    input  logic             [   TimeW-1:0] time_i,
    input  logic                            seq_event_valid_i      [   CFG.num_lanes],
    input  hfh_recov_event_t                seq_event_i            [   CFG.num_lanes],
    output logic                            seq_cmd_valid_o        [   CFG.num_lanes],
    output hfh_recov_cmd_t                  seq_cmd_o              [   CFG.num_lanes],
    input  logic                            seq_cmd_ready_i        [   CFG.num_lanes],
    output logic                            request_valid_o,
    output hfh_flit_t                       request_flit_o,
    input  logic                            request_ready_i,
    input  logic                            request_space_ok_i,
    input  logic                            request_ring_enable_i,
    input  hfh_channel_cfg_t                channel_cfg_i          [CFG.num_channels],
    input  logic                            channel_lane_i         [CFG.num_channels],
    input  logic             [   UnitW-1:0] free_units_i           [   CFG.num_lanes],
    input  logic                            accept_i,
    input  logic             [ContextW-1:0] accept_context_i,
    input  logic             [   LengthW:0] accept_bytes_i,
    input  logic                            accept_snapshot_i,
    input  logic                            holding_i,
    input  logic             [ContextW-1:0] holding_context_i,
    input  logic                            begin_sent_i,
    input  logic             [ContextW-1:0] begin_sent_context_i,
    input  logic                            last_taken_i           [   CFG.num_lanes],
    input  logic             [ContextW-1:0] last_taken_context_i   [   CFG.num_lanes],
    input  logic             [         7:0] last_taken_generation_i[   CFG.num_lanes],
    output logic                            ctx_open_o             [CFG.num_contexts],
    output logic             [         7:0] ctx_generation_o       [CFG.num_contexts],
    output logic             [ CreditW-1:0] ctx_credit_o           [CFG.num_contexts],
    output logic             [ChannelW-1:0] ctx_channel_o          [CFG.num_contexts],
    output logic                            ctx_snapshot_o         [CFG.num_contexts],
    output logic                            ctx_begin_due_o        [CFG.num_contexts],
    output logic                            session_write_o,
    output logic             [ContextW-1:0] session_write_context_o,
    output logic             [SessionW-1:0] session_write_data_o,
    output logic                            stat_request_o,
    output logic                            stat_timeout_o
);

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumContexts = CFG.num_contexts;
  localparam int unsigned NumChannels = CFG.num_channels;
  localparam int unsigned ContextIndexW = $clog2(NumContexts);
  localparam int unsigned ChannelIndexW = $clog2(NumChannels);
  localparam int unsigned NumSlots = NumChannels * 4;
  localparam int unsigned SlotIndexW = $clog2(NumSlots);
  localparam int unsigned GroupSize = 16;
  localparam int unsigned NumGroups = NumSlots / GroupSize;
  localparam int unsigned GroupW = NumGroups > 1 ? $clog2(NumGroups) : 1;
  localparam int unsigned RangeW = $clog2(RangeDepth);
  localparam int unsigned QueryW = $clog2(QueryLimit + 1);
  localparam int unsigned SumGroup = 8;
  localparam int unsigned SumGroups = (NumContexts + SumGroup - 1) / SumGroup;
  localparam int unsigned SumW = UnitW + ContextIndexW;

  // context table
  ctx_state_e                       state_q            [NumContexts];
  logic              [ChannelW-1:0] channel_q          [NumContexts];
  logic              [    GapW-1:0] slot_q             [NumContexts];
  logic                             lane_q             [NumContexts];
  logic              [         7:0] generation_q       [NumContexts];
  request_kind_e                    kind_q             [NumContexts];
  logic              [         3:0] retries_q          [NumContexts];
  logic              [   TickW-1:0] deadline_q         [NumContexts];
  logic              [ CreditW-1:0] credit_q           [NumContexts];
  logic              [   UnitW-1:0] units_q            [NumContexts];
  logic                             release_q          [NumContexts];
  logic                             requested_q        [NumContexts];
  logic                             started_q          [NumContexts];
  logic                             begin_due_q        [NumContexts];

  // pending gap slots and channel settings
  logic              [NumSlots-1:0] pending_q;
  logic              [NumSlots-1:0] pending_snapshot_q;
  channel_settings_t                settings_q         [NumChannels];
  logic              [   TickW-1:0] tick_count_q;

  function automatic logic [SlotIndexW-1:0] slot_index(input logic [ChannelIndexW-1:0] channel,
                                                       input logic [GapW-1:0] slot);
    return {channel, slot};
  endfunction

  function automatic logic [ContextW-1:0] widen(input logic [ContextIndexW-1:0] index);
    logic [ContextW-1:0] wide;
    wide = '0;
    wide[ContextIndexW-1:0] = index;
    return wide;
  endfunction

  function automatic logic [ChannelW-1:0] channel_of(input logic [ChannelIndexW-1:0] index);
    logic [ChannelW-1:0] channel;
    channel = '0;
    channel[ChannelIndexW-1:0] = index;
    return channel;
  endfunction

  // events from the lanes
  logic [NumSlots-1:0] pending_set;
  logic [NumSlots-1:0] pending_clear;
  logic [NumSlots-1:0] pending_set_snapshot;
  logic                free_now             [NumContexts];
  logic                range_push           [   NumLanes];

  always_comb begin
    pending_set          = '0;
    pending_clear        = '0;
    pending_set_snapshot = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      free_now[c] = 1'b0;
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      range_push[l] = seq_event_valid_i[l] && seq_event_i[l].kind == RECOV_RANGE;
      if (seq_event_valid_i[l]) begin
        case (seq_event_i[l].kind)
          RECOV_PENDING: begin
            pending_set[
                slot_index(seq_event_i[l].channel[ChannelIndexW-1:0], seq_event_i[l].slot)] = 1'b1;
            pending_set_snapshot[slot_index(seq_event_i[l].channel[ChannelIndexW-1:0],
                                            seq_event_i[l].slot)] = seq_event_i[l].snapshot;
          end
          RECOV_CLOSED: begin
            pending_clear[
                slot_index(seq_event_i[l].channel[ChannelIndexW-1:0], seq_event_i[l].slot)] = 1'b1;
            for (int unsigned c = 0; c < NumContexts; c++) begin
              if (state_q[c] != CTX_FREE && channel_q[c] == seq_event_i[l].channel
                  && slot_q[c] == seq_event_i[l].slot) begin
                free_now[c] = 1'b1;
              end
            end
          end
          RECOV_CANCEL: begin
            for (int unsigned s = 0; s < 4; s++) begin
              pending_clear[slot_index(seq_event_i[l].channel[ChannelIndexW-1:0], GapW'(s))] = 1'b1;
            end
            for (int unsigned c = 0; c < NumContexts; c++) begin
              if (state_q[c] != CTX_FREE && channel_q[c] == seq_event_i[l].channel) begin
                free_now[c] = 1'b1;
              end
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // answers to queries, one queue per lane
  range_answer_t              range_queue_q    [NumLanes] [RangeDepth];
  logic          [  RangeW:0] range_count_q    [NumLanes];
  logic          [RangeW-1:0] range_read_q     [NumLanes];
  logic          [RangeW-1:0] range_write_q    [NumLanes];
  logic          [QueryW-1:0] queries_q        [NumLanes];
  logic                       range_pop        [NumLanes];
  logic                       range_turn_q;

  // answer stage
  logic                       answer_valid_q;
  range_answer_t              answer_q;
  logic                       answer_lane_q;
  logic                       answer_done;
  logic                       answer_take;
  logic                       answer_pick_lane;
  range_t                     old_range;

  always_comb begin
    logic other;
    answer_take      = 1'b0;
    answer_pick_lane = range_turn_q;
    other            = !range_turn_q;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      range_pop[l] = 1'b0;
    end
    if (!answer_valid_q || answer_done) begin
      if (range_count_q[range_turn_q] != '0) begin
        answer_take = 1'b1;
        answer_pick_lane = range_turn_q;
      end else if (range_count_q[other] != '0) begin
        answer_take = 1'b1;
        answer_pick_lane = other;
      end
    end
    range_pop[answer_pick_lane] = answer_take;
  end

  hfh_ram_1r1w #(
      .DEPTH(NumContexts),
      .WIDTH($bits(range_t))
  ) u_range (
      .clk_i(clk_i),
      .write_i(session_write_o),
      .write_addr_i(session_write_context_o[ContextIndexW-1:0]),
      .write_data_i({answer_q.first, answer_q.last}),
      .read_i(answer_take),
      .read_addr_i (range_queue_q[answer_pick_lane][range_read_q[answer_pick_lane]]
                       .request_context[ContextIndexW-1:0]),
      .read_data_o(old_range)
  );

  // decision on the answer
  logic                                  answer_index_ok;
  logic              [ContextIndexW-1:0] answer_index;
  logic                                  answer_match;
  logic                                  answer_lost_wait;
  logic                                  unchanged;
  channel_settings_t                     answer_settings;
  logic                                  decide_free;
  logic                                  decide_request;
  logic                                  decide_lost;
  logic                                  decide_wait;
  request_kind_e                         decide_kind;
  logic              [              3:0] decide_retries;
  logic                                  cmd_free         [NumLanes];
  logic                                  answer_cmd;

  assign answer_index = answer_q.request_context[ContextIndexW-1:0];
  assign answer_index_ok = 32'(answer_q.request_context) < NumContexts;
  assign answer_settings = settings_q[answer_q.channel[ChannelIndexW-1:0]];

  logic unused_settings;
  assign unused_settings = ^answer_settings.request_timeout;

  // any change of the range since the last request restores the retries
  assign unchanged = answer_q.first == old_range.first && answer_q.last == old_range.last;

  assign answer_match = answer_valid_q && answer_index_ok
      && channel_q[answer_index] == answer_q.channel && slot_q[answer_index] == answer_q.slot
      && !free_now[answer_index];
  assign answer_lost_wait = state_q[answer_index] == CTX_LOST_WAIT;

  always_comb begin
    decide_free    = 1'b0;
    decide_request = 1'b0;
    decide_lost    = 1'b0;
    decide_wait    = 1'b0;
    decide_kind    = kind_q[answer_index];
    decide_retries = retries_q[answer_index];
    if (answer_match && (state_q[answer_index] == CTX_RANGE_WAIT || answer_lost_wait)) begin
      if (!answer_q.open || (answer_lost_wait && unchanged)) begin
        decide_free = 1'b1;
      end else if (!request_ring_enable_i || answer_settings.recovery == RECOVER_NONE) begin
        decide_lost = 1'b1;
      end else if (!requested_q[answer_index]) begin
        if (kind_q[answer_index] != REQUEST_RETRANSMIT && !answer_q.head) begin
          decide_wait = 1'b1;
        end else begin
          decide_request = 1'b1;
        end
      end else if (!unchanged || answer_lost_wait) begin
        decide_request = 1'b1;
        decide_retries = answer_settings.retries;
      end else if (retries_q[answer_index] != '0) begin
        decide_request = 1'b1;
        decide_retries = retries_q[answer_index] - 4'd1;
      end else if (kind_q[answer_index] == REQUEST_RETRANSMIT
          && answer_settings.recovery == RECOVER_SNAPSHOT) begin
        if (answer_q.head) begin
          decide_request = 1'b1;
          decide_kind    = REQUEST_SNAPSHOT;
          decide_retries = answer_settings.retries;
        end else begin
          decide_wait = 1'b1;
        end
      end else begin
        decide_lost = 1'b1;
      end
      if (decide_request && kind_q[answer_index] != REQUEST_RETRANSMIT
          && started_q[answer_index]) begin
        decide_kind = REQUEST_SNAPSHOT_CONTINUE;
      end
    end
  end

  assign answer_cmd = decide_lost || decide_wait;
  assign answer_done = answer_valid_q && (!answer_cmd || cmd_free[answer_lane_q]);

  // the request RAMs take the answered range and session
  assign session_write_o = answer_done && decide_request;
  assign session_write_context_o = answer_q.request_context;
  assign session_write_data_o = answer_q.session;

  // commands to the lanes
  logic                               cmd_valid_q[NumLanes];
  hfh_recov_cmd_t                     cmd_q      [NumLanes];
  logic                               query_go   [NumLanes];
  logic           [ContextIndexW-1:0] query_index[NumLanes];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic found;
      cmd_free[l]    = !cmd_valid_q[l] || seq_cmd_ready_i[l];
      found          = 1'b0;
      query_index[l] = '0;
      for (int unsigned c = 0; c < NumContexts; c++) begin
        if (!found && state_q[c] == CTX_QUERY && lane_q[c] == 1'(l) && !free_now[c]) begin
          found          = 1'b1;
          query_index[l] = ContextIndexW'(c);
        end
      end
      query_go[l] = found && cmd_free[l] && 32'(queries_q[l]) < QueryLimit
          && !(answer_valid_q && answer_cmd && answer_lane_q == 1'(l));
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_cmd
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_valid_q[l] <= 1'b0;
        cmd_q[l]       <= '0;
      end else if (cmd_free[l]) begin
        cmd_valid_q[l] <= 1'b0;
        if (answer_done && answer_cmd && answer_lane_q == 1'(l)) begin
          cmd_valid_q[l]           <= 1'b1;
          cmd_q[l].op              <= decide_lost ? RECOV_LOST : RECOV_SNAPSHOT_WAIT;
          cmd_q[l].channel         <= answer_q.channel;
          cmd_q[l].slot            <= answer_q.slot;
          cmd_q[l].request_context <= answer_q.request_context;
          cmd_q[l].first           <= answer_q.first;
          cmd_q[l].last            <= answer_q.last;
        end else if (query_go[l]) begin
          cmd_valid_q[l]           <= 1'b1;
          cmd_q[l].op              <= RECOV_QUERY;
          cmd_q[l].channel         <= channel_q[query_index[l]];
          cmd_q[l].slot            <= slot_q[query_index[l]];
          cmd_q[l].request_context <= widen(query_index[l]);
          cmd_q[l].first           <= '0;
          cmd_q[l].last            <= '0;
        end
      end
    end

    assign seq_cmd_valid_o[l] = cmd_valid_q[l];
    assign seq_cmd_o[l] = cmd_q[l];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        range_count_q[l] <= '0;
        range_read_q[l]  <= '0;
        range_write_q[l] <= '0;
        queries_q[l]     <= '0;
      end else begin
        if (range_push[l]) begin
          range_write_q[l] <= range_write_q[l] + RangeW'(1);
        end
        if (range_pop[l]) begin
          range_read_q[l] <= range_read_q[l] + RangeW'(1);
        end
        range_count_q[l] <= range_count_q[l] + (RangeW + 1)'(range_push[l])
            - (RangeW + 1)'(range_pop[l]);
        // an answer to a RECOV_LOST is not counted, so the count stops at 0
        queries_q[l] <= queries_q[l] + QueryW'(query_go[l])
            - QueryW'(range_push[l] && (queries_q[l] != '0 || query_go[l]));
      end
    end

    always_ff @(posedge clk_i) begin
      if (range_push[l]) begin
        range_queue_q[l][range_write_q[l]] <= '{
            request_context: seq_event_i[l].request_context,
            channel: seq_event_i[l].channel,
            slot: seq_event_i[l].slot,
            open: seq_event_i[l].open,
            head: seq_event_i[l].head,
            first: seq_event_i[l].first,
            last: seq_event_i[l].last,
            epoch: seq_event_i[l].epoch,
            session: seq_event_i[l].session
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
      answer_q       <= '0;
      answer_lane_q  <= 1'b0;
      range_turn_q   <= 1'b0;
    end else begin
      if (answer_take) begin
        answer_valid_q <= 1'b1;
        answer_q       <= range_queue_q[answer_pick_lane][range_read_q[answer_pick_lane]];
        answer_lane_q  <= answer_pick_lane;
        range_turn_q   <= !answer_pick_lane;
      end else if (answer_done) begin
        answer_valid_q <= 1'b0;
      end
    end
  end

  // allocation, a round robin group pick registered ahead of the pick within the group
  logic [NumGroups-1:0] group_any;
  logic [   GroupW-1:0] group_pointer_q;
  logic                 group_valid_q;
  logic [   GroupW-1:0] group_q;
  logic                 group_found;
  logic [   GroupW-1:0] group_pick;

  always_comb begin
    logic found_after;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_any[g] = |pending_q[g*GroupSize+:GroupSize];
    end
    group_found = 1'b0;
    found_after = 1'b0;
    group_pick  = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (group_any[g] && !group_found) begin
        group_found = 1'b1;
        group_pick  = GroupW'(g);
      end
    end
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (group_any[g] && !found_after && GroupW'(g) >= group_pointer_q) begin
        found_after = 1'b1;
        group_pick  = GroupW'(g);
      end
    end
  end

  logic                     alloc_go;
  logic [   SlotIndexW-1:0] alloc_slot;
  logic [ContextIndexW-1:0] alloc_index;

  always_comb begin
    logic [GroupSize-1:0] live;
    logic                 slot_found;
    logic                 free_found;
    live = pending_q[group_q*GroupSize+:GroupSize] & ~pending_clear[group_q*GroupSize+:GroupSize];
    slot_found = 1'b0;
    alloc_slot = '0;
    for (int unsigned s = 0; s < GroupSize; s++) begin
      if (live[s] && !slot_found) begin
        slot_found = 1'b1;
        alloc_slot = SlotIndexW'(group_q * GroupSize + s);
      end
    end
    free_found  = 1'b0;
    alloc_index = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      if (!free_found && state_q[c] == CTX_FREE && units_q[c] == '0 && !release_q[c]) begin
        free_found  = 1'b1;
        alloc_index = ContextIndexW'(c);
      end
    end
    alloc_go = group_valid_q && slot_found && free_found;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_pointer_q <= '0;
      group_valid_q   <= 1'b0;
      group_q         <= '0;
    end else begin
      group_valid_q <= group_found;
      group_q       <= group_pick;
      if (group_found) begin
        group_pointer_q <= group_pick + GroupW'(1);
      end
    end
  end

  // request issue, one record at a time through the request RAM
  logic [ SumW-1:0] reserved_q[NumLanes];
  logic [UnitW-1:0] available [NumLanes];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic [SumW:0] taken;
      taken = {1'b0, reserved_q[l]} + (SumW + 1)'(TransitUnits);
      available[l] = (SumW + 1)'(free_units_i[l]) > taken
                   ? UnitW'((SumW + 1)'(free_units_i[l]) - taken) : '0;
    end
  end

  typedef enum logic [1:0] {
    ISSUE_IDLE = 2'd0,
    ISSUE_READ = 2'd1,
    ISSUE_SEND = 2'd2,
    ISSUE_WAIT = 2'd3
  } issue_state_e;

  issue_state_e                       issue_state_q;
  logic           [ContextIndexW-1:0] issue_index_q;
  logic           [              2:0] settle_q;
  logic                               issue_pick;
  logic           [ContextIndexW-1:0] issue_index;
  request_entry_t                     issue_entry;
  logic                               issue_done;
  logic           [        UnitW-1:0] issue_units_q;
  hfh_flit_t                          flit_q;

  always_comb begin
    logic found;
    found       = 1'b0;
    issue_index = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      if (!found && state_q[c] == CTX_ISSUE && !free_now[c]
          && 32'(available[lane_q[c]]) >= MinimumUnits + 2) begin
        found       = 1'b1;
        issue_index = ContextIndexW'(c);
      end
    end
    issue_pick = found && issue_state_q == ISSUE_IDLE && settle_q == '0
        && request_ring_enable_i && request_space_ok_i;
  end

  hfh_ram_1r1w #(
      .DEPTH(NumContexts),
      .WIDTH($bits(request_entry_t))
  ) u_request (
      .clk_i       (clk_i),
      .write_i     (session_write_o),
      .write_addr_i(answer_q.request_context[ContextIndexW-1:0]),
      .write_data_i({answer_q.first, answer_q.last, answer_q.epoch, answer_q.session}),
      .read_i      (issue_pick),
      .read_addr_i (issue_index),
      .read_data_o (issue_entry)
  );

  // A record is withdrawn when the request ring is disabled, because the ring takes nothing
  // then, and it is put back when the lane buffer filled up between the pick and the record.
  logic             issue_short;
  logic             issue_abort;

  logic [UnitW-1:0] issue_units;
  logic [     31:0] issue_credit;

  assign issue_units = available[lane_q[issue_index_q]];
  assign issue_credit = (kind_q[issue_index_q] == REQUEST_RETRANSMIT ? 32'(issue_units)
                                                                       : 32'(issue_units) - 32'd2)
      * UnitBytes;
  assign issue_short = 32'(issue_units) < MinimumUnits + 2;
  assign issue_abort = (issue_state_q == ISSUE_SEND && issue_short)
      || (issue_state_q == ISSUE_WAIT && !request_ring_enable_i);
  assign issue_done = issue_state_q == ISSUE_WAIT && request_ready_i && request_ring_enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_state_q <= ISSUE_IDLE;
      issue_index_q <= '0;
      issue_units_q <= '0;
      settle_q      <= '0;
      flit_q        <= '0;
    end else begin
      if (settle_q != '0) begin
        settle_q <= settle_q - 3'd1;
      end
      case (issue_state_q)
        ISSUE_IDLE: begin
          if (issue_pick) begin
            issue_state_q <= ISSUE_READ;
            issue_index_q <= issue_index;
          end
        end
        ISSUE_READ: begin
          issue_state_q <= ISSUE_SEND;
        end
        ISSUE_SEND: begin
          if (issue_short) begin
            issue_state_q <= ISSUE_IDLE;
          end else begin
            issue_state_q <= ISSUE_WAIT;
            issue_units_q <= issue_units;
            flit_q <= '0;
            flit_q.sop <= 1'b1;
            flit_q.eop <= 1'b1;
            flit_q.urgent <= 1'b1;
            flit_q.item.kind <= KIND_REQUEST;
            flit_q.item.channel <= channel_q[issue_index_q];
            flit_q.item.line <= LINE_BLOCK;
            flit_q.item.position <= issue_entry.first;
            flit_q.item.position_last <= issue_entry.last;
            flit_q.item.timestamp <= time_i;
            flit_q.item.length <= LengthW'(32);
            flit_q.item.epoch <= issue_entry.epoch;
            flit_q.item.first_in_packet <= 1'b1;
            flit_q.item.last_in_packet <= 1'b1;
            flit_q.data <= request_payload(
                issue_entry.last,
                widen(
                    issue_index_q
                ),
                generation_q[issue_index_q] + 8'd1,
                kind_q[issue_index_q],
                issue_credit,
                issue_entry.session
            );
          end
        end
        default: begin
          if (issue_done || issue_abort) begin
            issue_state_q <= ISSUE_IDLE;
            settle_q      <= 3'd4;
          end
        end
      endcase
    end
  end

  assign request_valid_o = issue_state_q == ISSUE_WAIT;
  assign request_flit_o  = flit_q;

  // timeouts, compared against the registered deadline of each outstanding context
  logic [  NumContexts-1:0] expired_q;
  logic                     timeout_go;
  logic [ContextIndexW-1:0] timeout_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_q    <= '0;
      tick_count_q <= '0;
    end else begin
      if (tick_i) begin
        tick_count_q <= tick_count_q + TickW'(1);
      end
      // the flag holds from the deadline tick until the context leaves OUTSTANDING
      for (int unsigned c = 0; c < NumContexts; c++) begin
        expired_q[c] <= state_q[c] == CTX_OUTSTANDING
            && (expired_q[c] || tick_count_q == deadline_q[c]);
      end
    end
  end

  always_comb begin
    timeout_go    = 1'b0;
    timeout_index = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      if (!timeout_go && expired_q[c] && state_q[c] == CTX_OUTSTANDING && !free_now[c]) begin
        timeout_go    = 1'b1;
        timeout_index = ContextIndexW'(c);
      end
    end
  end

  // context updates, a free from the lanes wins over every other update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        state_q[c]      <= CTX_FREE;
        channel_q[c]    <= '0;
        slot_q[c]       <= '0;
        lane_q[c]       <= 1'b0;
        generation_q[c] <= '0;
        kind_q[c]       <= REQUEST_RETRANSMIT;
        retries_q[c]    <= '0;
        deadline_q[c]   <= '0;
        credit_q[c]     <= '0;
        units_q[c]      <= '0;
        release_q[c]    <= 1'b0;
        requested_q[c]  <= 1'b0;
        started_q[c]    <= 1'b0;
        begin_due_q[c]  <= 1'b0;
      end
    end else begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        logic last_now;
        logic release_now;
        last_now = 1'b0;
        for (int unsigned l = 0; l < NumLanes; l++) begin
          if (last_taken_i[l] && last_taken_context_i[l] == ContextW'(c)
              && last_taken_generation_i[l] == generation_q[c]) begin
            last_now = 1'b1;
          end
        end

        // responses of an accepted frame take their bytes from the credit
        if (accept_i && accept_context_i == ContextW'(c)) begin
          credit_q[c] <= CreditW'((LengthW + 1)'(credit_q[c]) - accept_bytes_i);
          if (kind_q[c] != REQUEST_RETRANSMIT && accept_snapshot_i) begin
            begin_due_q[c] <= 1'b1;
            started_q[c]   <= 1'b1;
          end
        end
        if (begin_sent_i && begin_sent_context_i == ContextW'(c)) begin
          begin_due_q[c] <= 1'b0;
        end

        // reservations are returned once no frame of the context is arriving
        release_now = release_q[c] && !(holding_i && holding_context_i == ContextW'(c));
        if (release_now) begin
          units_q[c]   <= '0;
          release_q[c] <= 1'b0;
        end

        if (free_now[c]) begin
          state_q[c]   <= CTX_FREE;
          credit_q[c]  <= '0;
          release_q[c] <= units_q[c] != '0 && !release_now;
        end else if (alloc_go && alloc_index == ContextIndexW'(c)) begin
          state_q[c]     <= CTX_QUERY;
          channel_q[c]   <= channel_of(alloc_slot[SlotIndexW-1:2]);
          slot_q[c]      <= GapW'(alloc_slot);
          lane_q[c]      <= channel_lane_i[alloc_slot[SlotIndexW-1:2]];
          kind_q[c]      <= pending_snapshot_q[alloc_slot] ? REQUEST_SNAPSHOT : REQUEST_RETRANSMIT;
          retries_q[c]   <= settings_q[alloc_slot[SlotIndexW-1:2]].retries;
          requested_q[c] <= 1'b0;
          started_q[c]   <= 1'b0;
          begin_due_q[c] <= 1'b0;
          credit_q[c]    <= '0;
        end else if (answer_done && answer_match && answer_index == ContextIndexW'(c)
            && (state_q[c] == CTX_RANGE_WAIT || state_q[c] == CTX_LOST_WAIT)) begin
          if (decide_free || decide_wait) begin
            state_q[c] <= CTX_FREE;
          end else if (decide_lost) begin
            state_q[c] <= CTX_LOST_WAIT;
          end else if (decide_request) begin
            state_q[c]     <= CTX_ISSUE;
            kind_q[c]      <= decide_kind;
            retries_q[c]   <= decide_retries;
            requested_q[c] <= 1'b1;
          end
        end else if (state_q[c] == CTX_QUERY && (query_go[0] && query_index[0] == ContextIndexW'(c)
            || NumLanes > 1 && query_go[NumLanes-1] && query_index[NumLanes-1] == ContextIndexW'(c))) begin
          state_q[c] <= CTX_RANGE_WAIT;
        end else if (state_q[c] == CTX_ISSUE && !request_ring_enable_i) begin
          state_q[c] <= CTX_QUERY;
        end else if (issue_pick && issue_index == ContextIndexW'(c)) begin
          state_q[c] <= CTX_ISSUING;
        end else if (issue_abort && issue_index_q == ContextIndexW'(c) && state_q[c] == CTX_ISSUING) begin
          state_q[c] <= request_ring_enable_i ? CTX_ISSUE : CTX_QUERY;
        end else if (issue_done && issue_index_q == ContextIndexW'(c) && state_q[c] == CTX_ISSUING) begin
          state_q[c] <= CTX_OUTSTANDING;
          generation_q[c] <= generation_q[c] + 8'd1;
          deadline_q[c]   <= tick_count_q + (settings_q[channel_q[c][ChannelIndexW-1:0]]
                             .request_timeout == '0 ? TickW'(1)
                             : settings_q[channel_q[c][ChannelIndexW-1:0]].request_timeout);
          credit_q[c]     <= kind_q[c] == REQUEST_RETRANSMIT
                           ? CreditW'(32'(issue_units_q) * UnitBytes)
                           : CreditW'(32'(issue_units_q - UnitW'(2)) * UnitBytes);
          units_q[c] <= issue_units_q;
          release_q[c] <= 1'b0;
        end else if (state_q[c] == CTX_OUTSTANDING
            && (last_now || (timeout_go && timeout_index == ContextIndexW'(c)))) begin
          state_q[c]   <= CTX_QUERY;
          credit_q[c]  <= '0;
          release_q[c] <= units_q[c] != '0 && !release_now;
        end
      end
    end
  end

  // pending slots and settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q          <= '0;
      pending_snapshot_q <= '0;
      for (int unsigned ch = 0; ch < NumChannels; ch++) begin
        settings_q[ch] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (pending_set[s]) begin
          pending_q[s]          <= 1'b1;
          pending_snapshot_q[s] <= pending_set_snapshot[s];
        end else if (pending_clear[s] || (alloc_go && alloc_slot == SlotIndexW'(s))) begin
          pending_q[s] <= 1'b0;
        end
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (seq_event_valid_i[l] && seq_event_i[l].kind == RECOV_COMMIT) begin
          settings_q[seq_event_i[l].channel[ChannelIndexW-1:0]] <= '{
              recovery: channel_cfg_i[seq_event_i[l].channel[ChannelIndexW-1:0]].recovery,
              request_timeout:
              channel_cfg_i[
              seq_event_i[l].channel[ChannelIndexW-1:0]
              ].request_timeout,
              retries: channel_cfg_i[seq_event_i[l].channel[ChannelIndexW-1:0]].retries
          };
        end
      end
    end
  end

  // reserved units of each lane, summed in two registered steps
  logic [SumW-1:0] partial_q[NumLanes][SumGroups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        reserved_q[l] <= '0;
        for (int unsigned g = 0; g < SumGroups; g++) begin
          partial_q[l][g] <= '0;
        end
      end
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        logic [SumW-1:0] total;
        total = '0;
        for (int unsigned g = 0; g < SumGroups; g++) begin
          logic [SumW-1:0] part;
          part = '0;
          for (int unsigned k = 0; k < SumGroup; k++) begin
            if (g * SumGroup + k < NumContexts) begin
              if (lane_q[g*SumGroup+k] == 1'(l)) begin
                part = part + SumW'(units_q[g*SumGroup+k]);
              end
            end
          end
          partial_q[l][g] <= part;
          total = total + partial_q[l][g];
        end
        reserved_q[l] <= total;
      end
    end
  end

  // views for the response path
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      ctx_open_o[c]       = state_q[c] != CTX_FREE;
      ctx_generation_o[c] = generation_q[c];
      ctx_credit_o[c]     = credit_q[c];
      ctx_channel_o[c]    = channel_q[c];
      ctx_snapshot_o[c]   = kind_q[c] != REQUEST_RETRANSMIT;
      ctx_begin_due_o[c]  = begin_due_q[c];
    end
  end

  assign stat_request_o = issue_done;
  assign stat_timeout_o = timeout_go;

`ifndef SYNTHESIS
  for (genvar l = 0; l < NumLanes; l++) begin : gen_check
    range_no_overflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        range_push[l] |-> range_count_q[l] != (RangeW + 1)'(RangeDepth) || range_pop[l]);

    queries_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queries_q[l]) <= QueryLimit);

    // The previous cycle is kept in flops here, because Verilator mixed up the lanes of a
    // |=> with $stable inside this generate loop.
    logic           cmd_waiting_q;
    hfh_recov_cmd_t cmd_waiting;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_waiting_q <= 1'b0;
        cmd_waiting   <= '0;
      end else begin
        cmd_waiting_q <= cmd_valid_q[l] && !seq_cmd_ready_i[l];
        cmd_waiting   <= cmd_q[l];
      end
    end

    cmd_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_waiting_q |-> cmd_valid_q[l] && cmd_q[l] == cmd_waiting);
  end

  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_valid_o && !request_ready_i && request_ring_enable_i |=> !request_ring_enable_i
      || request_valid_o && $stable(
      request_flit_o
  ));

  alloc_free_context_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_go |-> state_q[alloc_index] == CTX_FREE);

  issue_credit_floor_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_done |-> 32'(issue_units_q) >= MinimumUnits + 2);
`endif

endmodule
