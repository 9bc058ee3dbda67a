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
    input  logic                            seq_event_valid_i          [   CFG.num_lanes],
    input  hfh_recov_event_t                seq_event_i                [   CFG.num_lanes],
    output logic                            seq_cmd_valid_o            [   CFG.num_lanes],
    output hfh_recov_cmd_t                  seq_cmd_o                  [   CFG.num_lanes],
    input  logic                            seq_cmd_ready_i            [   CFG.num_lanes],
    output logic                            request_valid_o,
    output hfh_flit_t                       request_flit_o,
    input  logic                            request_ready_i,
    input  logic                            request_space_ok_i,
    input  logic                            request_ring_enable_i,
    input  hfh_channel_cfg_t                channel_cfg_i              [CFG.num_channels],
    input  logic                            channel_lane_i             [CFG.num_channels],
    input  logic             [   UnitW-1:0] free_units_i               [   CFG.num_lanes],
    input  logic                            accept_i,
    input  logic             [ContextW-1:0] accept_context_i,
    input  logic                            accept_forward_i,
    input  logic                            accept_end_i,
    input  logic                            accept_snapshot_i,
    input  logic                            holding_i,
    input  logic             [ContextW-1:0] holding_context_i,
    input  logic                            begin_sent_i,
    input  logic             [ContextW-1:0] begin_sent_context_i,
    input  logic                            last_taken_i               [   CFG.num_lanes],
    input  logic             [ContextW-1:0] last_taken_context_i       [   CFG.num_lanes],
    input  logic             [         7:0] last_taken_generation_i    [   CFG.num_lanes],
    input  logic                            packet_taken_i             [   CFG.num_lanes],
    input  logic                            packet_dropped_i,
    input  logic             [ContextW-1:0] packet_dropped_context_i,
    input  logic             [         7:0] packet_dropped_generation_i,
    output logic                            ctx_open_o                 [CFG.num_contexts],
    output logic                            ctx_outstanding_o          [CFG.num_contexts],
    output logic             [         7:0] ctx_generation_o           [CFG.num_contexts],
    output logic             [ChannelW-1:0] ctx_channel_o              [CFG.num_contexts],
    output logic                            ctx_snapshot_o             [CFG.num_contexts],
    output logic                            ctx_begin_due_o            [CFG.num_contexts],
    output logic                            session_write_o,
    output logic             [ContextW-1:0] session_write_context_o,
    output logic             [SessionW-1:0] session_write_data_o,
    output logic                            credit_write_o,
    output logic             [ContextW-1:0] credit_write_context_o,
    output logic             [ CreditW-1:0] credit_write_data_o,
    input  logic                            credit_write_ready_i,
    output logic                            stat_request_o,
    output logic                            stat_timeout_o
);

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumContexts = CFG.num_contexts;
  localparam int unsigned NumChannels = CFG.num_channels;
  localparam int unsigned ContextIndexW = $clog2(NumContexts);
  localparam int unsigned ChannelIndexW = $clog2(NumChannels);
  localparam int unsigned SlotIndexW = $clog2(NumChannels * 4);

  function automatic logic [ChannelW-1:0] channel_of(input logic [ChannelIndexW-1:0] index);
    logic [ChannelW-1:0] channel;
    channel = '0;
    channel[ChannelIndexW-1:0] = index;
    return channel;
  endfunction

  function automatic logic [ContextW-1:0] widen(input logic [ContextIndexW-1:0] index);
    logic [ContextW-1:0] wide;
    wide = '0;
    wide[ContextIndexW-1:0] = index;
    return wide;
  endfunction

  // context fields that the picks, the sums and the response checks read for every context
  ctx_state_e                      state_q      [NumContexts];
  logic             [ChannelW-1:0] channel_q    [NumContexts];
  logic             [    GapW-1:0] slot_q       [NumContexts];
  logic                            lane_q       [NumContexts];
  logic             [         7:0] generation_q [NumContexts];
  request_kind_e                   kind_q       [NumContexts];
  logic             [ReserveW-1:0] units_q      [NumContexts];
  logic             [ReserveW-1:0] need_q       [NumContexts];
  logic                            release_q    [NumContexts];
  logic                            requested_q  [NumContexts];
  logic                            started_q    [NumContexts];
  logic                            begin_due_q  [NumContexts];
  logic             [ FlightW-1:0] flight_q     [NumContexts];
  logic                            end_due_q    [NumContexts];

  // Events from the lanes are registered before any use. A CLOSED or CANCEL would otherwise
  // reach every pick of the table within the input half of the cycle.
  logic                            event_valid_q[   NumLanes];
  hfh_recov_event_t                event_q      [   NumLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        event_valid_q[l] <= 1'b0;
        event_q[l]       <= '0;
      end
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        event_valid_q[l] <= seq_event_valid_i[l];
        if (seq_event_valid_i[l]) begin
          event_q[l] <= seq_event_i[l];
        end
      end
    end
  end

  // contexts freed by a closed or cancelled gap
  logic free_now[NumContexts];

  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      free_now[c] = 1'b0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (event_valid_q[l] && state_q[c] != CTX_FREE && channel_q[c] == event_q[l].channel) begin
          if (event_q[l].kind == RECOV_CANCEL
              || (event_q[l].kind == RECOV_CLOSED && slot_q[c] == event_q[l].slot)) begin
            free_now[c] = 1'b1;
          end
        end
      end
    end
  end

  // allocation and channel settings
  logic                                  alloc_go;
  logic              [ContextIndexW-1:0] alloc_index;
  logic              [   SlotIndexW-1:0] alloc_slot;
  logic                                  alloc_snapshot;
  channel_settings_t                     settings       [NumChannels];

  hfh_recov_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seq_event_valid_i(event_valid_q),
      .seq_event_i      (event_q),
      .channel_cfg_i    (channel_cfg_i),
      .state_i          (state_q),
      .units_i          (units_q),
      .release_i        (release_q),
      .alloc_go_o       (alloc_go),
      .alloc_index_o    (alloc_index),
      .alloc_slot_o     (alloc_slot),
      .alloc_snapshot_o (alloc_snapshot),
      .settings_o       (settings)
  );

  // queries, answers and lane commands
  logic                               query_go          [NumLanes];
  logic           [ContextIndexW-1:0] query_index       [NumLanes];
  logic                               apply;
  logic           [ContextIndexW-1:0] apply_index;
  logic                               decide_free;
  logic                               decide_request;
  logic                               decide_lost;
  logic                               decide_wait;
  request_kind_e                      decide_kind;
  logic           [     ReserveW-1:0] decide_units;
  logic                               entry_write;
  logic           [ContextIndexW-1:0] entry_write_index;
  request_entry_t                     entry_write_data;

  hfh_recov_answer #(
      .CFG(CFG)
  ) u_answer (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .seq_event_valid_i    (event_valid_q),
      .seq_event_i          (event_q),
      .seq_cmd_valid_o      (seq_cmd_valid_o),
      .seq_cmd_o            (seq_cmd_o),
      .seq_cmd_ready_i      (seq_cmd_ready_i),
      .request_ring_enable_i(request_ring_enable_i),
      .settings_i           (settings),
      .state_i              (state_q),
      .channel_i            (channel_q),
      .slot_i               (slot_q),
      .lane_i               (lane_q),
      .kind_i               (kind_q),
      .requested_i          (requested_q),
      .started_i            (started_q),
      .free_now_i           (free_now),
      .query_go_o           (query_go),
      .query_index_o        (query_index),
      .apply_o              (apply),
      .apply_index_o        (apply_index),
      .decide_free_o        (decide_free),
      .decide_request_o     (decide_request),
      .decide_lost_o        (decide_lost),
      .decide_wait_o        (decide_wait),
      .decide_kind_o        (decide_kind),
      .decide_units_o       (decide_units),
      .entry_write_o        (entry_write),
      .entry_write_index_o  (entry_write_index),
      .entry_write_data_o   (entry_write_data)
  );

  // the session RAM of the response path takes the answered session
  assign session_write_o = entry_write;
  assign session_write_context_o = widen(entry_write_index);
  assign session_write_data_o = entry_write_data.session;

  // request records
  logic                     issue_pick;
  logic [ContextIndexW-1:0] issue_index;
  logic [ContextIndexW-1:0] send_index;
  logic                     issue_abort;
  logic                     issue_done;
  logic [     ReserveW-1:0] issue_units;

  hfh_recov_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .time_i                (time_i),
      .request_valid_o       (request_valid_o),
      .request_flit_o        (request_flit_o),
      .request_ready_i       (request_ready_i),
      .request_space_ok_i    (request_space_ok_i),
      .request_ring_enable_i (request_ring_enable_i),
      .free_units_i          (free_units_i),
      .state_i               (state_q),
      .lane_i                (lane_q),
      .channel_i             (channel_q),
      .generation_i          (generation_q),
      .kind_i                (kind_q),
      .units_i               (units_q),
      .need_i                (need_q),
      .free_now_i            (free_now),
      .entry_write_i         (entry_write),
      .entry_write_index_i   (entry_write_index),
      .entry_write_data_i    (entry_write_data),
      .pick_o                (issue_pick),
      .pick_index_o          (issue_index),
      .send_index_o          (send_index),
      .abort_o               (issue_abort),
      .done_o                (issue_done),
      .done_units_o          (issue_units),
      .credit_write_o        (credit_write_o),
      .credit_write_context_o(credit_write_context_o),
      .credit_write_data_o   (credit_write_data_o),
      .credit_write_ready_i  (credit_write_ready_i)
  );

  // deadlines, written when a record is taken
  logic [        TickW-1:0] tick_count;
  logic                     timeout_go;
  logic [ContextIndexW-1:0] timeout_index;
  logic                     deadline_write;
  logic [        TickW-1:0] timeout;

  assign timeout = settings[channel_q[send_index][ChannelIndexW-1:0]].request_timeout;
  assign deadline_write = issue_done && state_q[send_index] == CTX_ISSUING;

  hfh_recov_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .tick_i                (tick_i),
      .state_i               (state_q),
      .free_now_i            (free_now),
      .deadline_write_i      (deadline_write),
      .deadline_write_index_i(send_index),
      .deadline_write_data_i (tick_count + (timeout == '0 ? TickW'(1) : timeout)),
      .tick_count_o          (tick_count),
      .timeout_go_o          (timeout_go),
      .timeout_index_o       (timeout_index)
  );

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
        units_q[c]      <= '0;
        need_q[c]       <= '0;
        release_q[c]    <= 1'b0;
        requested_q[c]  <= 1'b0;
        started_q[c]    <= 1'b0;
        begin_due_q[c]  <= 1'b0;
        flight_q[c]     <= '0;
        end_due_q[c]    <= 1'b0;
      end
    end else begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        logic             last_now;
        logic             end_now;
        logic             release_now;
        logic             arrived;
        logic [      1:0] finished;
        logic [FlightW:0] flight;
        last_now = 1'b0;
        finished = '0;
        for (int unsigned l = 0; l < NumLanes; l++) begin
          if (last_taken_context_i[l] == ContextW'(c)
              && last_taken_generation_i[l] == generation_q[c]) begin
            last_now = last_now || last_taken_i[l];
            finished = finished + 2'(packet_taken_i[l]);
          end
        end
        if (packet_dropped_i && packet_dropped_context_i == ContextW'(c)
            && packet_dropped_generation_i == generation_q[c]) begin
          finished = finished + 2'd1;
        end
        arrived = accept_i && accept_context_i == ContextW'(c);

        // response packets between the stream and the lanes, held once the count saturates
        flight  = {1'b0, flight_q[c]} + (FlightW + 1)'(arrived && accept_forward_i);
        if (flight_q[c] != '1) begin
          flight_q[c] <= flight > (FlightW + 1)'(finished) ? FlightW'(flight - (FlightW + 1)'(finished))
              : '0;
        end
        end_now = state_q[c] == CTX_OUTSTANDING && end_due_q[c] && flight_q[c] == '0;

        // an accepted frame may open a snapshot or end the request without a message
        if (arrived) begin
          if (kind_q[c] != REQUEST_RETRANSMIT && accept_snapshot_i) begin
            begin_due_q[c] <= 1'b1;
            started_q[c]   <= 1'b1;
          end
          if (accept_end_i) begin
            end_due_q[c] <= 1'b1;
          end
        end
        if (begin_sent_i && begin_sent_context_i == ContextW'(c)) begin
          begin_due_q[c] <= 1'b0;
        end

        // A record that left after its context was freed still used the next generation, so
        // the generation moves on at every handshake to keep its answers from a later request.
        if (issue_done && send_index == ContextIndexW'(c)) begin
          generation_q[c] <= generation_q[c] + 8'd1;
          flight_q[c]     <= '0;
          end_due_q[c]    <= 1'b0;
        end

        // reservations are returned once no frame of the context is arriving
        release_now = release_q[c] && !(holding_i && holding_context_i == ContextW'(c));
        if (release_now) begin
          units_q[c]   <= '0;
          release_q[c] <= 1'b0;
        end

        if (free_now[c]) begin
          state_q[c]   <= CTX_FREE;
          release_q[c] <= units_q[c] != '0 && !release_now;
        end else if (alloc_go && alloc_index == ContextIndexW'(c)) begin
          state_q[c]     <= CTX_QUERY;
          channel_q[c]   <= channel_of(alloc_slot[SlotIndexW-1:2]);
          slot_q[c]      <= GapW'(alloc_slot);
          lane_q[c]      <= channel_lane_i[alloc_slot[SlotIndexW-1:2]];
          kind_q[c]      <= alloc_snapshot ? REQUEST_SNAPSHOT : REQUEST_RETRANSMIT;
          requested_q[c] <= 1'b0;
          started_q[c]   <= 1'b0;
          begin_due_q[c] <= 1'b0;
        end else if (apply && apply_index == ContextIndexW'(c)) begin
          if (decide_free || decide_wait) begin
            state_q[c] <= CTX_FREE;
          end else if (decide_lost) begin
            state_q[c] <= CTX_LOST_QUERY;
          end else if (decide_request) begin
            state_q[c]     <= CTX_ISSUE;
            kind_q[c]      <= decide_kind;
            need_q[c]      <= decide_units;
            requested_q[c] <= 1'b1;
          end
        end else if ((state_q[c] == CTX_QUERY || state_q[c] == CTX_LOST_QUERY)
            && (query_go[0] && query_index[0] == ContextIndexW'(c)
            || NumLanes > 1 && query_go[NumLanes-1] && query_index[NumLanes-1] == ContextIndexW'(c)))
            begin
          state_q[c] <= state_q[c] == CTX_QUERY ? CTX_RANGE_WAIT : CTX_LOST_WAIT;
        end else if (state_q[c] == CTX_ISSUE && !request_ring_enable_i) begin
          state_q[c] <= CTX_QUERY;
        end else if (issue_pick && issue_index == ContextIndexW'(c)) begin
          state_q[c] <= CTX_ISSUING;
        end else if (issue_abort && send_index == ContextIndexW'(c) && state_q[c] == CTX_ISSUING) begin
          state_q[c] <= request_ring_enable_i ? CTX_ISSUE : CTX_QUERY;
        end else if (issue_done && send_index == ContextIndexW'(c) && state_q[c] == CTX_ISSUING) begin
          state_q[c]   <= CTX_OUTSTANDING;
          units_q[c]   <= issue_units;
          release_q[c] <= 1'b0;
        end else if (state_q[c] == CTX_OUTSTANDING
            && (last_now || end_now || (timeout_go && timeout_index == ContextIndexW'(c)))) begin
          state_q[c]   <= CTX_QUERY;
          release_q[c] <= units_q[c] != '0 && !release_now;
        end
      end
    end
  end

  // views for the response path
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      ctx_open_o[c]        = state_q[c] != CTX_FREE;
      ctx_outstanding_o[c] = state_q[c] == CTX_OUTSTANDING;
      ctx_generation_o[c]  = generation_q[c];
      ctx_channel_o[c]     = channel_q[c];
      ctx_snapshot_o[c]    = kind_q[c] != REQUEST_RETRANSMIT;
      ctx_begin_due_o[c]   = begin_due_q[c];
    end
  end

  assign stat_request_o = issue_done;
  assign stat_timeout_o = timeout_go;

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumContexts; c++) begin : gen_check
    outstanding_reserved_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[c] == CTX_OUTSTANDING |-> units_q[c] != '0 && !release_q[c]);

    reserve_within_need_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[c] == CTX_OUTSTANDING |-> units_q[c] <= need_q[c]);
  end
`endif

endmodule
