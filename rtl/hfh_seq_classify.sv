module hfh_seq_classify
  import hfh_pkg::*;
  import hfh_seq_pkg::*;
(
    input  logic                                      clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                      valid_i,
    input  hfh_seq_pkg::event_t                       event_i,
    input  hfh_seq_pkg::chan_state_t                  state_i,
    input  hfh_seq_pkg::settings_t                    settings_i,
    input  logic                      [PositionW-1:0] mask_i,
    input  logic                      [PositionW-1:0] first_sequence_i,
    input  logic                                      packet_mode_i,
    input  logic                      [    TickW-1:0] tick_count_i,
    input  logic                                      other_down_i,
    input  hfh_seq_pkg::run_t                         run_i,
    // the run's id is new to the synchronized state: not current, and the pending id during a hold
    input  logic                                      pending_id_i,
    input  hfh_seq_pkg::run_t                         other_run_i,
    input  logic                      [    TimeW-1:0] time_i,
    // profile, timeout, retries, reserve and cap are read by other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_pkg::hfh_channel_cfg_t                 channel_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      quota_grant_i,
    output logic                                      quota_valid_o,
    output hfh_pkg::hfh_quota_req_t                   quota_o,
    output logic                                      quota_second_o,
    output hfh_seq_pkg::chan_state_t                  state_o,
    output hfh_seq_pkg::run_t                         run_o,
    output logic                                      run_write_o,
    output logic                                      job_valid_o,
    output hfh_seq_pkg::job_t                         job_o,
    output hfh_seq_pkg::verdict_e                     verdict_o,
    output logic                      [          2:0] command_valid_o,
    output hfh_pkg::hfh_gap_cmd_t                     command_o       [3],
    output logic                                      recov_valid_o,
    output hfh_pkg::hfh_recov_event_t                 recov_o,
    output logic                                      stat_valid_o,
    output hfh_pkg::hfh_seq_stat_t                    stat_o,
    output logic                                      reinject_valid_o,
    output hfh_seq_pkg::event_t                       reinject_o,
    output logic                                      release_o,
    output logic                                      settings_write_o,
    output hfh_seq_pkg::settings_t                    settings_o,
    output logic                                      enable_lines_o,
    output logic                                      commit_done_o,
    // duplicates found at a packet close, counted by the arbiter one per cycle
    output logic                                      dup_valid_o,
    output logic                      [RunCountW-1:0] dup_count_o
);

  localparam logic [PositionW-1:0] One = 1;

  chan_state_t                  st;
  // the state that the event is judged against: st, or its pending bank for a run of the new id
  chan_state_t                  cs;
  logic                         pending_close;
  bank_t                        pending_base;
  logic                         cs_bank;
  // stamp, port and recovery fields of the descriptor are used before this stage
  /* verilator lint_off UNUSEDSIGNAL */
  hfh_message_t                 message;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [PositionW-1:0] expected;
  logic         [PositionW-1:0] high;

  // the range judged by this event: one message, or the next piece of a port's run
  logic         [PositionW-1:0] piece_c;
  logic         [PositionW-1:0] piece_q;
  logic         [PositionW-1:0] open_top;
  gap_state_e                   open_state;
  logic                         open_skip;
  piece_t                       piece;
  hfh_gap_cmd_t                 effect             [2];
  judge_t                       judged;
  logic                         kick;
  // The head gap starts at E after the event. It is compared on the outcome of each kind before
  // they are merged, so that the kick does not wait for the merged state.
  logic                         head_at_e;
  // the close of a run cut inside a gap keeps its messages in the gap that its packet stays in
  logic                         partial;

  // outputs of the event, before and after the kinds that are no message
  outcome_t                     base;
  outcome_t                     message_outcome;
  outcome_t                     close_outcome;
  outcome_t                     out;

  // heartbeat judgment, for a heartbeat event or the close of a heartbeat that waited
  logic         [PositionW-1:0] heartbeat_position;
  logic                         heartbeat_at_e;
  logic                         heartbeat_above;
  assign heartbeat_position = event_i.kind == EV_CLOSE ? run_i.first : message.position & mask_i;
  assign heartbeat_at_e = heartbeat_position == expected && !cs.draining && !cs.heartbeat_done
      && cs.index == '0;
  assign heartbeat_above = !position_below(
      heartbeat_position, expected, mask_i
  ) && ((heartbeat_position - expected) & mask_i) > piece.off_high;

  // An aborted copy of packet E, once part of packet E is delivered and no gap covers it, opens
  // [E, E], because nothing else would name the rest of the packet.
  logic rest_open;
  assign rest_open = valid_i && event_i.kind == EV_MESSAGE && message.aborted && settings_i.enable
      && judged.line_used && packet_mode_i && st.synced && message.session == st.session
      && (message.position & mask_i) == expected && cs.index != '0 && piece.open_new;

  assign st = state_i;

  // During a session hold a closing run of the pending id is judged against the second bank,
  // which a hold starts at the profile's first_sequence.
  assign pending_close = valid_i && event_i.kind == EV_CLOSE && settings_i.enable && run_i.fresh
      && pending_id_i;

  always_comb begin
    pending_base = st.pending_bank;
    if (!st.hold) begin
      pending_base          = '0;
      pending_base.expected = first_sequence_i & mask_i;
      pending_base.high     = first_sequence_i & mask_i;
    end
    cs = st;
    if (pending_close) begin
      cs.expected       = pending_base.expected;
      cs.index          = pending_base.index;
      cs.high           = pending_base.high;
      cs.gaps           = pending_base.gaps;
      cs.draining       = 1'b1;
      cs.heartbeat_done = 1'b1;
      cs.epoch          = st.epoch + 8'd1;
    end
  end

  assign cs_bank = pending_close ? !st.bank : st.bank;
  assign expected = cs.expected;
  assign high = cs.high;
  assign message = event_i.message;

  // pass a window that is skipped straight to its expiry
  assign open_skip = settings_i.arbitration != ARB_AB || other_down_i
      || settings_i.gap_window == '0;
  assign open_state = !open_skip || pending_close ? GAP_WAITING
      : settings_i.recovery == RECOVER_NONE ? GAP_LOST : GAP_REQUESTED;

  assign partial = event_i.kind == EV_CLOSE && run_i.gap && !run_i.ends;

  always_comb begin
    piece_c  = message.position & mask_i;
    piece_q  = message.position & mask_i;
    open_top = message.position & mask_i;
    if (event_i.kind == EV_MESSAGE && message.aborted) begin
      open_top = (message.position + One) & mask_i;
    end else if (event_i.kind == EV_CLOSE && packet_mode_i) begin
      piece_c  = run_i.first;
      piece_q  = run_i.first;
      open_top = run_i.first;
    end else if (event_i.kind == EV_CLOSE) begin
      piece_c  = (run_i.first + PositionW'(run_i.cursor)) & mask_i;
      piece_q  = (run_i.first + PositionW'(run_i.count) - One) & mask_i;
      open_top = piece_c;
    end
  end

  hfh_seq_piece u_piece (
      .state_i       (cs),
      .mask_i        (mask_i),
      .channel_i     (event_i.channel),
      .first_i       (piece_c),
      .last_i        (piece_q),
      .top_i         (open_top),
      .partial_i     (partial),
      .next_index_i  (run_i.count),
      .open_state_i  (open_state),
      .gap_window_i  (settings_i.gap_window),
      .tick_count_i  (tick_count_i),
      .pending_i     (pending_close),
      .bank_i        (cs_bank),
      .region_o      (piece.region),
      .held_o        (piece.held),
      .length_o      (piece.length),
      .ok_o          (piece.ok),
      .place_o       (piece.place),
      .slot_o        (piece.slot),
      .slot_next_o   (piece.slot_next),
      .state_o       (piece.state),
      .drain_o       (piece.drain),
      .opened_o      (piece.opened),
      .off_high_o    (piece.off_high),
      .open_ok_o     (piece.open_ok),
      .open_new_o    (piece.open_new),
      .open_gaps_o   (piece.open_gaps),
      .free_slot_o   (piece.free_slot),
      .effect_valid_o(piece.effect_valid),
      .effect_o      (effect),
      .recov_valid_o (piece.recov_valid),
      .recov_o       (piece.recov)
  );

  assign piece.effect[0] = effect[0];
  assign piece.effect[1] = effect[1];

  hfh_seq_judge u_judge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (valid_i),
      .event_i       (event_i),
      .state_i       (st),
      .judged_state_i(cs),
      .settings_i    (settings_i),
      .run_i         (run_i),
      .other_run_i   (other_run_i),
      .mask_i        (mask_i),
      .packet_mode_i (packet_mode_i),
      .other_down_i  (other_down_i),
      .open_top_i    (open_top),
      .piece_i       (piece),
      .judge_o       (judged),
      .quota_valid_o (quota_valid_o),
      .quota_o       (quota_o),
      .quota_second_o(quota_second_o)
  );

  // events that are no message: follow-ups, hfh_gap events, commits, line health, hfh_recov
  chan_state_t            control_state;
  logic             [2:0] control_command_valid;
  hfh_gap_cmd_t           control_command        [3];
  logic                   control_recov_valid;
  hfh_recov_event_t       control_recov;
  logic                   control_stat_valid;
  hfh_seq_stat_t          control_stat;
  logic                   control_settings_write;
  settings_t              control_settings;
  logic                   control_commit_done;
  logic                   control_enable_lines;
  logic                   control_emits_item;
  logic                   control_emits_session;

  hfh_seq_control u_control (
      .event_i         (event_i),
      .state_i         (st),
      .settings_i      (settings_i),
      .channel_cfg_i   (channel_cfg_i),
      .mask_i          (mask_i),
      .first_sequence_i(first_sequence_i),
      .packet_mode_i   (packet_mode_i),
      .tick_count_i    (tick_count_i),
      .other_down_i    (other_down_i),
      .state_o         (control_state),
      .command_valid_o (control_command_valid),
      .command_o       (control_command),
      .recov_valid_o   (control_recov_valid),
      .recov_o         (control_recov),
      .stat_valid_o    (control_stat_valid),
      .stat_o          (control_stat),
      .settings_write_o(control_settings_write),
      .settings_o      (control_settings),
      .commit_done_o   (control_commit_done),
      .enable_lines_o  (control_enable_lines),
      .emits_item_o    (control_emits_item),
      .emits_session_o (control_emits_session)
  );

  // what an event sends when its kind changes nothing
  always_comb begin
    hfh_item_t item;

    base         = '0;
    base.state   = cs;
    base.run     = run_i;
    base.verdict = VERDICT_DROP;
    for (int unsigned k = 0; k < 3; k++) begin
      base.command[k].channel = event_i.channel;
      base.command[k].epoch   = cs.epoch;
      base.command[k].port    = event_i.source[0];
      base.command[k].recovery = event_i.source == SourceRecovery;
      base.command[k].slot    = {cs_bank, GapW'(0)};
    end
    base.recov.channel   = event_i.channel;
    base.recov.epoch     = st.epoch;
    base.recov.session   = st.session;
    base.stat.channel    = event_i.channel;
    base.reinject        = event_i;

    item                 = '0;
    item.kind            = message.kind;
    item.channel         = event_i.channel;
    item.line            = message.line;
    item.position        = message.position;
    item.position_last   = message.position;
    item.index           = message.index;
    item.timestamp       = message.timestamp;
    item.length          = message.length;
    item.epoch           = st.epoch;
    item.packet_mode     = message.packet_mode;
    item.first_in_packet = message.first_in_packet;
    item.last_in_packet  = message.last_in_packet;
    item.packet_flits    = message.packet_flits;
    base.job.item        = item;
    base.job.source      = event_i.source;
    base.job.port        = event_i.source[0];
    base.job.slot        = {cs_bank, GapW'(0)};
  end

  hfh_seq_message u_message (
      .event_i       (event_i),
      .state_i       (st),
      .judged_state_i(cs),
      .bank_i        (cs_bank),
      .settings_i    (settings_i),
      .run_i         (run_i),
      .mask_i        (mask_i),
      .packet_mode_i (packet_mode_i),
      .time_i        (time_i),
      .quota_grant_i (quota_grant_i),
      .piece_i       (piece),
      .judge_i       (judged),
      .base_i        (base),
      .outcome_o     (message_outcome)
  );

  hfh_seq_close u_close (
      .state_i       (st),
      .judged_state_i(cs),
      .bank_i        (cs_bank),
      .settings_i    (settings_i),
      .run_i         (run_i),
      .packet_mode_i (packet_mode_i),
      .pending_i     (pending_close),
      .piece_first_i (piece_c),
      .piece_i       (piece),
      .judge_i       (judged),
      .base_i        (base),
      .outcome_o     (close_outcome)
  );

  // the event
  always_comb begin
    logic        emits_session;
    logic        open_below;
    chan_state_t held;

    out              = base;
    release_o        = 1'b0;
    settings_write_o = 1'b0;
    settings_o       = settings_i;
    enable_lines_o   = 1'b0;
    commit_done_o    = 1'b0;
    emits_session    = 1'b0;
    held             = st;

    head_at_e        = head_at_expected(cs);

    if (valid_i) begin
      case (event_i.kind)
        EV_MESSAGE: begin
          out       = message_outcome;
          head_at_e = head_at_expected(message_outcome.state);
        end
        EV_CLOSE: begin
          out       = close_outcome;
          head_at_e = head_at_expected(close_outcome.state);
        end
        EV_KICK, EV_GAP, EV_COMMIT, EV_LINE_DOWN, EV_RECOV: begin
          out.state         = control_state;
          head_at_e         = head_at_expected(control_state);
          out.command_valid = control_command_valid;
          for (int unsigned k = 0; k < 3; k++) begin
            out.command[k] = control_command[k];
          end
          out.recov_valid  = control_recov_valid;
          out.recov        = control_recov;
          out.stat_valid   = control_stat_valid;
          out.stat         = control_stat;
          settings_write_o = control_settings_write;
          settings_o       = control_settings;
          commit_done_o    = control_commit_done;
          enable_lines_o   = control_enable_lines;
          out.job_valid    = control_emits_item;
          out.emits_item   = control_emits_item;
          emits_session    = control_emits_session;
        end
        default: begin
        end
      endcase
    end

    // a heartbeat of the current session
    open_below = rest_open;
    if (out.heartbeat_judged) begin
      out.state.carried[(event_i.kind==EV_CLOSE?run_i.line : message.line)==LINE_B] = 1'b1;
      if (heartbeat_at_e) begin
        // a heartbeat has no beats, so its item leaves like one the lane makes
        out.job_valid            = 1'b1;
        out.job.source           = SourceLane;
        out.state.heartbeat_done = 1'b1;
        if (event_i.kind == EV_CLOSE) begin
          out.job.item                 = '0;
          out.job.item.kind            = KIND_HEARTBEAT;
          out.job.item.channel         = event_i.channel;
          out.job.item.line            = run_i.line;
          out.job.item.position        = run_i.first;
          out.job.item.position_last   = run_i.first;
          out.job.item.timestamp       = run_i.timestamp;
          out.job.item.epoch           = st.epoch;
          out.job.item.packet_mode     = packet_mode_i;
          out.job.item.first_in_packet = 1'b1;
          out.job.item.last_in_packet  = 1'b1;
        end
      end else if (heartbeat_above) begin
        open_below = 1'b1;
      end
    end

    // A heartbeat above H, or the abort of a part delivered packet E, opens [H, open_top). Either
    // event leaves E as it was judged.
    if (open_below && piece.open_ok) begin
      out.state.gaps = piece.open_gaps;
      out.state.high = open_top;
      head_at_e      = piece.open_gaps[0].first == cs.expected;
      if (piece.open_new) begin
        out.stat_valid = 1'b1;
        out.stat.gaps  = judged.gap_counted;
        if (pending_close) begin
          // the window starts when the bank becomes current
        end else if (open_state == GAP_WAITING) begin
          out.command_valid[1] = 1'b1;
          out.command[1].op    = GAP_TIMER_START;
          out.command[1].slot  = {1'b0, piece.free_slot};
          out.command[1].ticks = settings_i.gap_window;
        end else if (open_state == GAP_REQUESTED) begin
          out.recov_valid = 1'b1;
          out.recov.kind  = RECOV_PENDING;
          out.recov.head  = !st.gaps[0].valid;
          out.recov.slot  = piece.free_slot;
          out.recov.first = high;
          out.recov.last  = (open_top - One) & mask_i;
        end
      end
    end

    // items the lane makes
    if (out.emits_item) begin
      out.job.source           = SourceLane;
      out.job.hold             = 1'b0;
      out.job.item             = '0;
      out.job.item.channel     = event_i.channel;
      out.job.item.line        = LINE_BLOCK;
      out.job.item.timestamp   = time_i;
      out.job.item.epoch       = out.state.epoch;
      out.job.item.packet_mode = packet_mode_i;
      if (event_i.kind == EV_KICK && !emits_session) begin
        out.job.item.kind          = KIND_GAP;
        out.job.item.position      = st.gaps[0].first;
        out.job.item.position_last = st.gaps[0].last;
        out.job.item.length        = LengthW'(8);
      end else begin
        out.job.item.kind = KIND_SESSION;
        out.job.item.position = (event_i.kind == EV_CLOSE) ? judged.sync_first
            : (event_i.kind == EV_KICK) ? first_sequence_i & mask_i : message.position & mask_i;
        out.job.item.position_last = out.job.item.position;
        out.job.item.length = LengthW'(10);
        out.job.payload = out.state.session;
      end
    end

    // the outcome of a pending run goes to the second bank, and the hold starts or ends
    if (pending_close) begin
      held.pending_bank = pending_base;
      if (!st.hold) begin
        held.hold      = 1'b1;
        held.pending   = run_i.session;
        held.hold_line = run_i.line == LINE_B;
        if (open_skip) begin
          held = begin_switch(held);
        end else begin
          out.command_valid[2]   = 1'b1;
          out.command[2]         = '0;
          out.command[2].op      = GAP_TIMER_START;
          out.command[2].channel = event_i.channel;
          out.command[2].epoch   = st.epoch;
          out.command[2].slot    = SlotW'(SessionTimerSlot);
          out.command[2].ticks   = settings_i.gap_window;
        end
      end else if ((run_i.line == LINE_B) != st.hold_line && !st.switching) begin
        held = begin_switch(held);
      end
      held.pending_bank.expected = out.state.expected;
      held.pending_bank.index = out.state.index;
      held.pending_bank.high = out.state.high;
      held.pending_bank.gaps = out.state.gaps;
      held.pending_bank.filled = pending_base.filled || out.placed_drain;
      held.pending_bank.carried = pending_base.carried | (2'b01 << (run_i.line == LINE_B));
      out.state = held;
      head_at_e = head_at_expected(st);
    end

    // a lost head gap of a settled channel is reported by a follow-up event
    kick = (out.state.synced && !out.state.draining && out.state.cutting && settings_i.enable)
        || (out.state.synced && !out.state.draining && out.state.gaps[0].valid && head_at_e
        && out.state.gaps[0].state == GAP_LOST && settings_i.enable)
        || (out.state.synced && out.state.gaps[0].valid && head_at_e
        && out.state.gaps[0].state == GAP_SNAP_WAIT && settings_i.enable)
        || (out.state.switching && !out.state.gaps[0].valid && !out.state.draining);
    for (int unsigned i = 0; i < NumGaps; i++) begin
      if (out.state.synced && settings_i.enable && out.state.gaps[i].valid && out.state.gaps[i].dormant) begin
        kick = 1'b1;
      end
    end

    // The kick fills the follow-up of an event that posts none other, and its data is set
    // without it, so that the late kick decides only the valid.
    if (!out.reinject_valid) begin
      out.reinject.kind     = EV_KICK;
      out.reinject.blocking = 1'b0;
    end
    out.reinject_valid = out.reinject_valid || (valid_i && kick && event_i.kind != EV_COMMIT);

    // The arbiter holds a port after a packet end until its close has run. The release is taken
    // from the message outcome, before the kick.
    release_o = valid_i && event_i.blocking && ((event_i.kind == EV_MESSAGE
        && !(message_outcome.reinject_valid && message_outcome.reinject.kind == EV_CLOSE
        && message_outcome.reinject.source == event_i.source))
        || (event_i.kind == EV_CLOSE && out.run_done));

    state_o = out.state;

    run_o = out.run;
    run_write_o = out.run_write;
    job_valid_o = out.job_valid;
    job_o = out.job;
    verdict_o = out.verdict;
    command_valid_o = out.command_valid;
    for (int unsigned k = 0; k < 3; k++) begin
      command_o[k] = out.command[k];
    end
    recov_valid_o    = out.recov_valid;
    recov_o          = out.recov;
    stat_valid_o     = out.stat_valid;
    stat_o           = out.stat;
    reinject_valid_o = out.reinject_valid;
    reinject_o       = out.reinject;
    dup_valid_o      = out.dup_valid;
    dup_count_o      = out.dup_count;
  end

`ifndef SYNTHESIS
  quota_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && event_i.kind == EV_MESSAGE |-> out.need_quota == judged.hold_wanted);

  head_at_e_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> head_at_e == head_at_expected(
      state_o
  ));

  // items the lane makes carry no packet flags
  lane_item_flags_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && job_valid_o
      && job_o.item.kind inside {KIND_SNAP_BEGIN, KIND_SNAP_END, KIND_SESSION, KIND_GAP}
      |-> !job_o.item.first_in_packet && !job_o.item.last_in_packet);
`endif

endmodule
