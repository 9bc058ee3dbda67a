module hfh_seq_control
  import hfh_pkg::*;
  import hfh_seq_pkg::*;
(
    // the message fields of an event are judged in the classify stage
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_seq_pkg::event_t                       event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hfh_seq_pkg::chan_state_t                  state_i,
    input  hfh_seq_pkg::settings_t                    settings_i,
    // profile, timeout, retries, reserve and cap are read by other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_pkg::hfh_channel_cfg_t                 channel_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      [PositionW-1:0] mask_i,
    input  logic                      [PositionW-1:0] first_sequence_i,
    input  logic                                      packet_mode_i,
    input  logic                      [    TickW-1:0] tick_count_i,
    input  logic                                      other_down_i,
    output hfh_seq_pkg::chan_state_t                  state_o,
    output logic                      [          2:0] command_valid_o,
    output hfh_pkg::hfh_gap_cmd_t                     command_o       [3],
    output logic                                      recov_valid_o,
    output hfh_pkg::hfh_recov_event_t                 recov_o,
    output logic                                      stat_valid_o,
    output hfh_pkg::hfh_seq_stat_t                    stat_o,
    output logic                                      settings_write_o,
    output hfh_seq_pkg::settings_t                    settings_o,
    output logic                                      commit_done_o,
    output logic                                      enable_lines_o,
    output logic                                      emits_item_o,
    output logic                                      emits_session_o
);

  localparam logic [PositionW-1:0] One = 1;

  chan_state_t                 st;
  chan_state_t                 ns;
  logic        [PositionW-1:0] expected;
  logic        [PositionW-1:0] high;
  logic        [PositionW-1:0] after;

  assign st       = state_i;
  assign expected = st.expected;
  assign high     = st.high;
  assign after    = (st.gaps[0].last + One) & mask_i;

  // the position after the run behind the head gap, and the index of that packet which the run
  // holds up to
  logic [PositionW-1:0] next;
  logic [   IndexW-1:0] next_index;
  assign next = st.gaps[1].valid ? st.gaps[1].first : high;
  assign next_index = st.gaps[1].valid ? IndexW'(st.gaps[1].index) : '0;

  // gaps taken over from the pending bank start their windows one per follow-up event
  logic            dormant_found;
  logic [GapW-1:0] dormant_at;
  logic            open_skip;

  always_comb begin
    dormant_found = 1'b0;
    dormant_at    = '0;
    for (int i = NumGaps - 1; i >= 0; i--) begin
      if (st.gaps[i].valid && st.gaps[i].dormant) begin
        dormant_found = 1'b1;
        dormant_at    = GapW'(i);
      end
    end
  end

  assign open_skip = settings_i.arbitration != ARB_AB || other_down_i
      || settings_i.gap_window == '0;

  always_comb begin
    ns              = st;
    command_valid_o = '0;
    for (int unsigned k = 0; k < 3; k++) begin
      command_o[k]         = '0;
      command_o[k].channel = event_i.channel;
      command_o[k].epoch   = st.epoch;
      command_o[k].port    = event_i.source[0];
      command_o[k].slot    = {st.bank, GapW'(0)};
    end
    recov_valid_o    = 1'b0;
    recov_o          = '0;
    recov_o.channel  = event_i.channel;
    recov_o.epoch    = st.epoch;
    recov_o.session  = st.session;
    stat_valid_o     = 1'b0;
    stat_o           = '0;
    stat_o.channel   = event_i.channel;
    settings_write_o = 1'b0;
    settings_o       = settings_i;
    commit_done_o    = 1'b0;
    enable_lines_o   = 1'b0;
    emits_item_o     = 1'b0;
    emits_session_o  = 1'b0;

    case (event_i.kind)
      EV_KICK: begin
        if (st.synced && st.switching && !st.gaps[0].valid && !st.draining) begin
          // the change itself: the pending bank becomes current behind the SESSION item
          ns.session            = st.pending;
          ns.previous           = st.session;
          ns.previous_valid     = 1'b1;
          ns.epoch              = st.epoch + 8'd1;
          ns.expected           = st.pending_bank.expected;
          ns.index              = st.pending_bank.index;
          ns.high               = st.pending_bank.high;
          ns.gaps               = st.pending_bank.gaps;
          ns.draining           = st.pending_bank.filled;
          ns.carried            = st.pending_bank.carried | (2'b01 << st.hold_line);
          ns.bank               = !st.bank;
          ns.pending_bank       = '0;
          ns.hold               = 1'b0;
          ns.switching          = 1'b0;
          ns.pending            = '0;
          ns.heartbeat_done     = 1'b0;
          emits_item_o          = 1'b1;
          emits_session_o       = 1'b1;
          command_valid_o[0]    = 1'b1;
          command_o[0].op       = GAP_TIMER_STOP;
          command_o[0].slot     = SlotW'(SessionTimerSlot);
          command_valid_o[1]    = 1'b1;
          command_o[1].op       = GAP_BANK_SWAP;
          command_o[1].slot     = {!st.bank, GapW'(0)};
          command_o[1].position = first_sequence_i & mask_i;
          command_o[1].epoch    = st.epoch + 8'd1;
          recov_valid_o         = 1'b1;
          recov_o.kind          = RECOV_CANCEL;
        end else if (st.synced && dormant_found) begin
          ns.gaps[dormant_at].dormant = 1'b0;
          ns.gaps[dormant_at].start   = tick_count_i;
          if (!open_skip) begin
            command_valid_o[0] = 1'b1;
            command_o[0].op    = GAP_TIMER_START;
            command_o[0].slot  = {1'b0, st.gaps[dormant_at].slot};
            command_o[0].ticks = settings_i.gap_window;
          end else if (settings_i.recovery == RECOVER_NONE) begin
            ns.gaps[dormant_at].state = GAP_LOST;
          end else begin
            ns.gaps[dormant_at].state = GAP_REQUESTED;
            recov_valid_o             = 1'b1;
            recov_o.kind              = RECOV_PENDING;
            recov_o.head              = dormant_at == '0;
            recov_o.slot              = st.gaps[dormant_at].slot;
            recov_o.first             = st.gaps[dormant_at].first;
            recov_o.last              = st.gaps[dormant_at].last;
          end
        end else if (st.synced && st.cutting && !st.draining) begin
          // one step of a snapshot end: the head gap and its run go when they lie below the cut
          ns.heartbeat_done = 1'b0;
          ns.index          = '0;
          if (!st.gaps[0].valid) begin
            ns.cutting  = 1'b0;
            ns.expected = st.cut;
            ns.high     = st.cut;
          end else if (!position_below(st.gaps[0].last, st.cut, mask_i)) begin
            ns.cutting       = 1'b0;
            ns.expected      = st.cut;
            ns.gaps[0].first = st.cut;
            ns.gaps[0].index = '0;
          end else begin
            ns.gaps            = remove_gap(st.gaps, 0);
            command_valid_o[1] = 1'b1;
            command_o[1].op    = GAP_TIMER_STOP;
            command_o[1].slot  = {1'b0, st.gaps[0].slot};
            recov_valid_o      = 1'b1;
            recov_o.kind       = RECOV_CLOSED;
            recov_o.slot       = st.gaps[0].slot;
            recov_o.first      = st.gaps[0].first;
            recov_o.last       = st.gaps[0].last;
            // the run goes unless it reaches past the cut or ends with the held start of q + 1
            if (!position_below(
                    st.cut, next, mask_i
                ) && !(next == st.cut && next_index != '0)) begin
              command_valid_o[0] = next != after || next_index != '0;
              command_o[0].op    = GAP_DISCARD;
              command_o[0].place = PLACE_APPEND;
              command_o[0].slot  = {st.bank, st.gaps[0].slot};
              ns.expected        = next;
              if (!st.gaps[1].valid) begin
                ns.cutting  = 1'b0;
                ns.expected = st.cut;
                ns.high     = position_below(high, st.cut, mask_i) ? st.cut : high;
              end
            end else begin
              // The run reaches past the cut, so hfh_gap drops its positions below the cut as
              // the drain walks them and the rest drains from E = q + 1.
              ns.cutting            = 1'b0;
              ns.expected           = next;
              ns.index              = next_index;
              ns.draining           = 1'b1;
              command_valid_o[0]    = 1'b1;
              command_o[0].op       = GAP_DRAIN;
              command_o[0].slot     = {st.bank, st.gaps[0].slot};
              command_o[0].position = after;
              command_o[0].skip     = CellW'((st.cut - after) & mask_i);
            end
          end
        end else if (st.synced && !st.draining && st.gaps[0].valid
              && st.gaps[0].first == expected && st.gaps[0].state == GAP_LOST) begin
          // A lost head gap over a part delivered packet E also ends that packet, so the rest of
          // it is lost with the gap and its later messages are duplicates.
          emits_item_o      = 1'b1;
          ns.gaps           = remove_gap(st.gaps, 0);
          ns.expected       = next;
          ns.index          = next_index;
          ns.heartbeat_done = 1'b0;
          if (ns.expected != after || ns.index != '0) begin
            ns.draining           = 1'b1;
            command_valid_o[0]    = 1'b1;
            command_o[0].op       = GAP_DRAIN;
            command_o[0].slot     = {st.bank, st.gaps[0].slot};
            command_o[0].position = after;
          end
          command_valid_o[1] = 1'b1;
          command_o[1].op    = GAP_TIMER_STOP;
          command_o[1].slot  = {1'b0, st.gaps[0].slot};
          recov_valid_o      = 1'b1;
          recov_o.kind       = RECOV_CLOSED;
          recov_o.slot       = st.gaps[0].slot;
          recov_o.first      = st.gaps[0].first;
          recov_o.last       = st.gaps[0].last;
          stat_valid_o       = 1'b1;
          stat_o.lost        = 1'b1;
        end else if (st.synced && st.gaps[0].valid && st.gaps[0].first == expected
              && st.gaps[0].state == GAP_SNAP_WAIT) begin
          // a gap that waited for a snapshot has become the head gap
          ns.gaps[0].state = GAP_REQUESTED;
          recov_valid_o    = 1'b1;
          recov_o.kind     = RECOV_PENDING;
          recov_o.snapshot = 1'b1;
          recov_o.head     = 1'b1;
          recov_o.slot     = st.gaps[0].slot;
          recov_o.first    = st.gaps[0].first;
          recov_o.last     = st.gaps[0].last;
        end
      end

      EV_GAP: begin
        if (event_i.gap_event.kind == GAP_EVENT_DRAINED) begin
          // In packet sequencing the report must name the last message taken, which is the end
          // of packet E - 1 or, once packet E is part taken, message index - 1 of packet E.
          if (st.draining && (packet_mode_i
              ? (event_i.gap_event.last_in_packet && st.index == '0
              && event_i.gap_event.position == ((expected - One) & mask_i))
              || (!event_i.gap_event.last_in_packet && st.index != '0
              && event_i.gap_event.position == expected
              && event_i.gap_event.index == st.index - IndexW'(1))
              : event_i.gap_event.position == ((expected - One) & mask_i))) begin
            ns.draining = 1'b0;
          end
        end else if (event_i.gap_event.slot == SlotW'(SessionTimerSlot)) begin
          if (st.hold && !st.switching) begin
            ns = begin_switch(st);
          end
        end else begin
          for (int unsigned i = 0; i < NumGaps; i++) begin
            if (st.gaps[i].valid && {1'b0, st.gaps[i].slot} == event_i.gap_event.slot
                  && st.gaps[i].state == GAP_WAITING && !st.gaps[i].dormant
                  && tick_count_i != st.gaps[i].start) begin
              if (settings_i.recovery == RECOVER_NONE) begin
                ns.gaps[i].state = GAP_LOST;
              end else begin
                ns.gaps[i].state = GAP_REQUESTED;
                recov_valid_o    = 1'b1;
                recov_o.kind     = RECOV_PENDING;
                recov_o.slot     = st.gaps[i].slot;
                recov_o.first    = st.gaps[i].first;
                recov_o.last     = st.gaps[i].last;
                recov_o.head     = i == 0;
              end
            end
          end
        end
      end

      EV_COMMIT: begin
        settings_write_o        = 1'b1;
        settings_o.enable       = channel_cfg_i.enable;
        settings_o.arbitration  = channel_cfg_i.arbitration;
        settings_o.recovery     = channel_cfg_i.recovery;
        settings_o.gap_window   = channel_cfg_i.gap_window;
        settings_o.line_timeout = channel_cfg_i.line_timeout;
        commit_done_o           = 1'b1;
        recov_valid_o           = 1'b1;
        recov_o.kind            = RECOV_COMMIT;
        if (!channel_cfg_i.enable || !settings_i.enable) begin
          // A disable flushes the channel and an enable starts it unsynchronized. The bank bit
          // stays, because the GAP_DISCARD of the flush leaves the bank of hfh_gap as it is.
          ns      = '0;
          ns.bank = st.bank;
        end
        if (!channel_cfg_i.enable && settings_i.enable) begin
          command_valid_o[0] = 1'b1;
          command_o[0].op    = GAP_DISCARD;
          command_o[0].all   = 1'b1;
          recov_o.kind       = RECOV_CANCEL;
        end
        enable_lines_o = channel_cfg_i.enable && !settings_i.enable;
      end

      EV_LINE_DOWN: begin
        stat_valid_o     = 1'b1;
        stat_o.line_down = 1'b1;
        if (st.hold && !st.switching && event_i.line != st.hold_line) begin
          ns = begin_switch(st);
        end
      end

      EV_RECOV: begin
        for (int unsigned i = 0; i < NumGaps; i++) begin
          if (st.gaps[i].valid && st.gaps[i].slot == event_i.recov_cmd.slot) begin
            case (event_i.recov_cmd.op)
              RECOV_LOST: begin
                // a decision on an older range of a reused slot is dropped
                if (st.gaps[i].first == event_i.recov_cmd.first
                    && st.gaps[i].last == event_i.recov_cmd.last) begin
                  ns.gaps[i].state = GAP_LOST;
                end
              end
              RECOV_SNAPSHOT_WAIT: ns.gaps[i].state = GAP_SNAP_WAIT;
              default: begin
              end
            endcase
          end
        end
        if (event_i.recov_cmd.op == RECOV_QUERY) begin
          recov_valid_o           = 1'b1;
          recov_o.kind            = RECOV_RANGE;
          recov_o.slot            = event_i.recov_cmd.slot;
          recov_o.request_context = event_i.recov_cmd.request_context;
          for (int unsigned i = 0; i < NumGaps; i++) begin
            if (st.gaps[i].valid && st.gaps[i].slot == event_i.recov_cmd.slot) begin
              recov_o.open  = 1'b1;
              recov_o.head  = i == 0;
              recov_o.first = st.gaps[i].first;
              recov_o.last  = st.gaps[i].last;
            end
          end
        end
      end

      default: begin
      end
    endcase
    state_o = ns;
  end

`ifndef SYNTHESIS
  // A close must free the slot it names, so no later event can close the same gap again and
  // free the request context of a newer gap in that slot.
  function automatic logic slot_open(input gaps_t gaps, input logic [GapW-1:0] slot);
    logic found;
    found = 1'b0;
    for (int unsigned i = 0; i < NumGaps; i++) begin
      if (gaps[i].valid && gaps[i].slot == slot) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  always_comb begin
    if (recov_valid_o && recov_o.kind == RECOV_CLOSED) begin
      close_frees_its_slot_a :
      assert final (slot_open(
          state_i.gaps, recov_o.slot
      ) && !slot_open(
          state_o.gaps, recov_o.slot
      ));
    end
  end
`endif

endmodule
