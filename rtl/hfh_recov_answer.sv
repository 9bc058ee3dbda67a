module hfh_recov_answer
  import hfh_pkg::*;
  import hfh_recov_pkg::*;
#(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned ContextIndexW = $clog2(CFG.num_contexts)
) (
    input  logic                                  clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                  seq_event_valid_i    [   CFG.num_lanes],
    input  hfh_recov_event_t                      seq_event_i          [   CFG.num_lanes],
    output logic                                  seq_cmd_valid_o      [   CFG.num_lanes],
    output hfh_recov_cmd_t                        seq_cmd_o            [   CFG.num_lanes],
    input  logic                                  seq_cmd_ready_i      [   CFG.num_lanes],
    input  logic                                  request_ring_enable_i,
    input  channel_settings_t                     settings_i           [CFG.num_channels],
    input  ctx_state_e                            state_i              [CFG.num_contexts],
    input  logic              [     ChannelW-1:0] channel_i            [CFG.num_contexts],
    input  logic              [         GapW-1:0] slot_i               [CFG.num_contexts],
    input  logic                                  lane_i               [CFG.num_contexts],
    input  request_kind_e                         kind_i               [CFG.num_contexts],
    input  logic                                  requested_i          [CFG.num_contexts],
    input  logic                                  started_i            [CFG.num_contexts],
    input  logic                                  free_now_i           [CFG.num_contexts],
    output logic                                  query_go_o           [   CFG.num_lanes],
    output logic              [ContextIndexW-1:0] query_index_o        [   CFG.num_lanes],
    output logic                                  apply_o,
    output logic              [ContextIndexW-1:0] apply_index_o,
    output logic                                  decide_free_o,
    output logic                                  decide_request_o,
    output logic                                  decide_lost_o,
    output logic                                  decide_wait_o,
    output request_kind_e                         decide_kind_o,
    output logic              [     ReserveW-1:0] decide_units_o,
    output logic                                  entry_write_o,
    output logic              [ContextIndexW-1:0] entry_write_index_o,
    output request_entry_t                        entry_write_data_o
);

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumContexts = CFG.num_contexts;
  localparam int unsigned ChannelIndexW = $clog2(CFG.num_channels);
  localparam int unsigned RangeW = $clog2(RangeDepth);
  localparam int unsigned QueryW = $clog2(QueryLimit + 1);

  function automatic logic [ContextW-1:0] widen(input logic [ContextIndexW-1:0] index);
    logic [ContextW-1:0] wide;
    wide = '0;
    wide[ContextIndexW-1:0] = index;
    return wide;
  endfunction

  // answers to queries, one queue per lane
  range_answer_t              range_queue_q    [NumLanes] [RangeDepth];
  logic          [  RangeW:0] range_count_q    [NumLanes];
  logic          [RangeW-1:0] range_read_q     [NumLanes];
  logic          [RangeW-1:0] range_write_q    [NumLanes];
  logic          [QueryW-1:0] queries_q        [NumLanes];
  logic                       range_push       [NumLanes];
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
      range_push[l] = seq_event_valid_i[l] && seq_event_i[l].kind == RECOV_RANGE;
      range_pop[l]  = 1'b0;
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

  // the range last requested or reported lost, with the retries left for it
  logic       range_write;
  logic [3:0] decide_retries;

  hfh_ram_1r1w #(
      .DEPTH(NumContexts),
      .WIDTH($bits(range_t))
  ) u_range (
      .clk_i(clk_i),
      .write_i(range_write),
      .write_addr_i(entry_write_index_o),
      .write_data_i({answer_q.first, answer_q.last, decide_retries}),
      .read_i(answer_take),
      .read_addr_i (range_queue_q[answer_pick_lane][range_read_q[answer_pick_lane]]
                       .request_context[ContextIndexW-1:0]),
      .read_data_o(old_range)
  );

  // decision on the answer
  logic                                  index_ok;
  logic              [ContextIndexW-1:0] answer_index;
  logic                                  match;
  logic                                  lost_wait;
  logic                                  unchanged;
  channel_settings_t                     settings;
  logic                                  cmd_free     [NumLanes];
  logic                                  answer_cmd;

  assign answer_index = answer_q.request_context[ContextIndexW-1:0];
  assign index_ok = 32'(answer_q.request_context) < NumContexts;
  assign settings = settings_i[answer_q.channel[ChannelIndexW-1:0]];

  logic unused_settings;
  assign unused_settings = ^settings.request_timeout;

  // any change of the range since the last request restores the retries
  assign unchanged = answer_q.first == old_range.first && answer_q.last == old_range.last;

  assign match = answer_valid_q && index_ok
      && channel_i[answer_index] == answer_q.channel && slot_i[answer_index] == answer_q.slot
      && !free_now_i[answer_index];
  assign lost_wait = state_i[answer_index] == CTX_LOST_WAIT;

  // A retry of an unchanged range asks for the whole chunk, so a message larger than the range
  // rule allows for still gets through.
  always_comb begin
    logic retry;
    retry            = 1'b0;
    decide_free_o    = 1'b0;
    decide_request_o = 1'b0;
    decide_lost_o    = 1'b0;
    decide_wait_o    = 1'b0;
    decide_kind_o    = kind_i[answer_index];
    decide_retries   = old_range.retries;
    if (match && (state_i[answer_index] == CTX_RANGE_WAIT || lost_wait)) begin
      if (!answer_q.open || (lost_wait && unchanged)) begin
        decide_free_o = 1'b1;
      end else if (!request_ring_enable_i || settings.recovery == RECOVER_NONE) begin
        decide_lost_o = 1'b1;
      end else if (!requested_i[answer_index]) begin
        decide_retries = settings.retries;
        if (kind_i[answer_index] != REQUEST_RETRANSMIT && !answer_q.head) begin
          decide_wait_o = 1'b1;
        end else begin
          decide_request_o = 1'b1;
        end
      end else if (!unchanged || lost_wait) begin
        decide_request_o = 1'b1;
        decide_retries   = settings.retries;
      end else if (old_range.retries != '0) begin
        decide_request_o = 1'b1;
        decide_retries   = old_range.retries - 4'd1;
        retry            = 1'b1;
      end else if (kind_i[answer_index] == REQUEST_RETRANSMIT && settings.recovery == RECOVER_SNAPSHOT) begin
        if (answer_q.head) begin
          decide_request_o = 1'b1;
          decide_kind_o    = REQUEST_SNAPSHOT;
          decide_retries = settings.retries;
        end else begin
          decide_wait_o = 1'b1;
        end
      end else begin
        decide_lost_o = 1'b1;
      end
      if (decide_request_o && kind_i[answer_index] != REQUEST_RETRANSMIT && started_i[answer_index]) begin
        decide_kind_o = REQUEST_SNAPSHOT_CONTINUE;
      end
    end
    decide_units_o = decide_kind_o != REQUEST_RETRANSMIT || retry ? ReserveW'(ChunkUnits)
        : range_units(answer_q.span);
  end

  assign answer_cmd = decide_lost_o || decide_wait_o;
  assign answer_done = answer_valid_q && (!answer_cmd || cmd_free[answer_lane_q]);
  assign apply_o = answer_done && match && (state_i[answer_index] == CTX_RANGE_WAIT || lost_wait);
  assign apply_index_o = answer_index;

  // the request and session RAMs take the answered range and session
  assign range_write = apply_o && (decide_request_o || decide_lost_o);
  assign entry_write_o = answer_done && decide_request_o;
  assign entry_write_index_o = answer_index;
  assign entry_write_data_o = '{
          first: answer_q.first,
          last: answer_q.last,
          epoch: answer_q.epoch,
          session: answer_q.session
      };

  // commands to the lanes
  logic           cmd_valid_q[NumLanes];
  hfh_recov_cmd_t cmd_q      [NumLanes];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic found;
      cmd_free[l]      = !cmd_valid_q[l] || seq_cmd_ready_i[l];
      found            = 1'b0;
      query_index_o[l] = '0;
      for (int unsigned c = 0; c < NumContexts; c++) begin
        if (!found && (state_i[c] == CTX_QUERY || state_i[c] == CTX_LOST_QUERY)
            && lane_i[c] == 1'(l) && !free_now_i[c]) begin
          found            = 1'b1;
          query_index_o[l] = ContextIndexW'(c);
        end
      end
      query_go_o[l] = found && cmd_free[l] && 32'(queries_q[l]) < QueryLimit
          && !(answer_valid_q && answer_cmd && answer_lane_q == 1'(l));
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_valid_q[l] <= 1'b0;
        cmd_q[l]       <= '0;
      end else if (cmd_free[l]) begin
        cmd_valid_q[l] <= 1'b0;
        if (answer_done && answer_cmd && answer_lane_q == 1'(l)) begin
          cmd_valid_q[l]           <= 1'b1;
          cmd_q[l].op              <= decide_lost_o ? RECOV_LOST : RECOV_SNAPSHOT_WAIT;
          cmd_q[l].channel         <= answer_q.channel;
          cmd_q[l].slot            <= answer_q.slot;
          cmd_q[l].request_context <= answer_q.request_context;
          cmd_q[l].first           <= answer_q.first;
          cmd_q[l].last            <= answer_q.last;
        end else if (query_go_o[l]) begin
          cmd_valid_q[l]           <= 1'b1;
          cmd_q[l].op              <= RECOV_QUERY;
          cmd_q[l].channel         <= channel_i[query_index_o[l]];
          cmd_q[l].slot            <= slot_i[query_index_o[l]];
          cmd_q[l].request_context <= widen(query_index_o[l]);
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
        queries_q[l] <= queries_q[l] + QueryW'(query_go_o[l])
            - QueryW'(range_push[l] && (queries_q[l] != '0 || query_go_o[l]));
      end
    end

    // positions of the answered range, saturated
    logic [PositionW-1:0] span;
    assign span = seq_event_i[l].last - seq_event_i[l].first + PositionW'(1);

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
            span: span < PositionW'((1 << SpanW) - 1) ? SpanW'(span) : '1,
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

`ifndef SYNTHESIS
  one_decision_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {decide_free_o, decide_request_o, decide_lost_o, decide_wait_o}
  ));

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
`endif

endmodule
