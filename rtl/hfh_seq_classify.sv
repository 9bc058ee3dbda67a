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
    input  logic                      [    TimeW-1:0] time_i,
    // profile, timeout, retries, reserve and cap are read by other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_pkg::hfh_channel_cfg_t                 channel_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      quota_grant_i,
    output logic                                      quota_valid_o,
    output hfh_pkg::hfh_quota_req_t                   quota_o,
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


  chan_state_t                      st;
  chan_state_t                      ns;
  // the state that the event is judged against: st, or its pending bank for a run of the new id
  chan_state_t                      cs;
  logic                             pending_close;
  bank_t                            pending_base;
  logic                             cs_bank;
  // stamp, port and recovery fields of the descriptor are used before this stage
  /* verilator lint_off UNUSEDSIGNAL */
  hfh_message_t                     message;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [PositionW-1:0] expected;
  logic             [PositionW-1:0] high;

  // the range judged by this event: one message, or the next piece of a port's run
  logic             [PositionW-1:0] piece_c;
  logic             [PositionW-1:0] piece_q;
  logic             [PositionW-1:0] open_top;
  gap_state_e                       open_state;
  logic                             open_skip;
  region_e                          region;
  logic             [RunCountW-1:0] piece_length;
  logic                             piece_ok;
  hfh_place_e                       piece_place;
  logic             [     GapW-1:0] piece_slot;
  logic             [     GapW-1:0] piece_slot_next;
  chan_state_t                      piece_state;
  logic                             piece_drain;
  logic                             piece_opened;
  logic             [PositionW-1:0] off_high;
  logic                             open_ok;
  logic                             open_new;
  gap_t             [  NumGaps-1:0] open_gaps;
  logic             [     GapW-1:0] free_slot;
  logic             [          1:0] effect_valid;
  hfh_gap_cmd_t                     effect             [2];
  logic                             effect_recov_valid;
  hfh_recov_event_t                 effect_recov;

  logic                             hold_wanted;
  logic                             need_quota_check;
  logic                             is_port;
  logic                             run_cut;
  logic                             run_continues;
  logic                             run_active;
  logic                             run_break;
  logic                             line_used;
  logic                             kick;
  logic                             emits_item;

  // packet sequencing: E names a packet and the state's index the message expected next in it
  typedef enum logic [2:0] {
    PACKET_DUP,
    PACKET_AT_E,
    PACKET_REFUSE,
    PACKET_RUN,
    PACKET_PIECE
  } packet_action_e;

  packet_action_e                 packet_action;
  packet_action_e                 judge;
  logic                           run_next;
  logic                           recovery_dup;
  logic                           packet_step;
  logic                           gap_counted;
  logic           [   IndexW-1:0] close_index;
  logic           [RunCountW-1:0] close_left;
  logic           [RunCountW-1:0] close_below;
  logic           [PositionW-1:0] close_after;


  // a packet with an id that is neither current nor previous starts a run of the new session
  logic                           fresh_id;
  // a line that has not carried the current session cannot start a change
  logic                           lagging;
  assign lagging = settings_i.arbitration == ARB_AB && !other_down_i
      && !st.carried[message.line == LINE_B] && !(st.hold && message.session == st.pending);

  assign fresh_id = is_port && st.synced && message.session != st.session
      && !(st.previous_valid && message.session == st.previous)
      && !(st.hold && message.session != st.pending) && !lagging;

  // heartbeat judgment, for a heartbeat event or the close of a heartbeat that waited
  logic                 heartbeat_judged;
  logic [PositionW-1:0] heartbeat_position;
  logic                 heartbeat_at_e;
  logic                 heartbeat_above;
  assign heartbeat_position = event_i.kind == EV_CLOSE ? run_i.first : message.position & mask_i;
  assign heartbeat_at_e = heartbeat_position == expected && !cs.draining && !cs.heartbeat_done
      && cs.index == '0;
  assign heartbeat_above = !position_below(
      heartbeat_position, expected, mask_i
  ) && ((heartbeat_position - expected) & mask_i) > off_high && gap_counted;

  assign st = state_i;

  // During a session hold a closing run of the pending id is judged against the second bank,
  // which a hold starts at the profile's first_sequence.
  assign pending_close = valid_i && event_i.kind == EV_CLOSE && settings_i.enable && st.synced
      && run_i.fresh && run_i.session != st.session && (!st.hold || run_i.session == st.pending);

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
  assign line_used = !(settings_i.arbitration == ARB_A_ONLY && message.line == LINE_B)
      && !(settings_i.arbitration == ARB_B_ONLY && message.line == LINE_A);
  assign is_port = event_i.source != SourceRecovery;

  // A message at E is never provisional. Every position of the port's run lies below it then,
  // so the run is discarded as duplicate and the rest of the packet is judged afresh.
  assign run_cut = is_port && (run_i.open || run_i.refusing) && run_i.channel == event_i.channel
      && st.synced && message.kind == KIND_MESSAGE && message.session == st.session
      && message.line != LINE_R && region == REGION_AT_E
      && (!packet_mode_i || message.index == st.index);
  // A message that skips a position of the run (its predecessor was dropped as a duplicate) is
  // judged as usual unless it would be provisional, and the run still closes with the packet.
  assign run_active = is_port && (run_i.open || run_i.refusing) && run_i.channel == event_i.channel;
  // In packet sequencing a run stays provisional while its packet lies in a gap, at or above H,
  // or at E with the expected index still ahead of the message, also once packet E is part
  // delivered. Its close then drains it from the expected index.
  assign run_break = run_active && run_i.open && !run_i.refusing && !run_cut && st.synced
      && message.kind == KIND_MESSAGE && message.session == st.session && message.line != LINE_R
      && (packet_mode_i ? region == REGION_DUP
        || (region == REGION_AT_E && (message.index < st.index || !run_next))
        : message.position != ((run_i.first + PositionW'(run_i.count)) & mask_i)
        && region != REGION_ABOVE);
  assign run_continues = run_active && !run_cut && !run_break;

  // the message that extends the port's run
  assign run_next = packet_mode_i
      ? (message.position & mask_i) == run_i.first
        && message.index == run_i.index + IndexW'(run_i.count)
      : message.position == ((run_i.first + PositionW'(run_i.count)) & mask_i);

  assign recovery_dup = message.line == LINE_R && (!(region inside {REGION_AT_E, REGION_BOTTOM,
      REGION_JOIN, REGION_TOP, REGION_SPLIT}) || (region == REGION_AT_E && off_high == '0));

  // pass a window that is skipped straight to its expiry
  assign open_skip = settings_i.arbitration != ARB_AB || other_down_i
      || settings_i.gap_window == '0;
  assign open_state = !open_skip || pending_close ? GAP_WAITING
      : settings_i.recovery == RECOVER_NONE ? GAP_LOST : GAP_REQUESTED;

  always_comb begin
    piece_c  = message.position & mask_i;
    piece_q  = message.position & mask_i;
    open_top = message.position & mask_i;
    if (event_i.kind == EV_CLOSE && packet_mode_i) begin
      piece_c  = run_i.first;
      piece_q  = run_i.first;
      open_top = run_i.first;
    end else if (event_i.kind == EV_CLOSE) begin
      piece_c  = (run_i.first + PositionW'(run_i.cursor)) & mask_i;
      piece_q  = (run_i.first + PositionW'(run_i.count) - One) & mask_i;
      open_top = piece_c;
    end
  end

  // judgment of a packet-sequenced message that continues no run
  always_comb begin
    packet_action = PACKET_DUP;
    case (region)
      REGION_AT_E: begin
        if (message.index == st.index) begin
          packet_action = PACKET_AT_E;
        end else if (message.index > st.index && st.index == '0) begin
          packet_action = PACKET_REFUSE;
        end
      end
      REGION_BOTTOM, REGION_JOIN, REGION_TOP, REGION_SPLIT: begin
        packet_action = message.index != '0 ? PACKET_REFUSE
            : message.last_in_packet ? PACKET_PIECE : PACKET_RUN;
      end
      REGION_ABOVE: packet_action = message.last_in_packet ? PACKET_PIECE : PACKET_RUN;
      default: packet_action = PACKET_DUP;
    endcase
    if (run_break && packet_action == PACKET_RUN) begin
      packet_action = PACKET_REFUSE;
    end
  end

  // a message at E that does not end its packet leaves E and the gaps alone
  assign packet_step = packet_mode_i && !message.last_in_packet;

  // A gap opened at E while packet E is part delivered only anchors the run behind it, and the
  // specification counts no gap there.
  assign gap_counted = !(cs.index != '0 && ((open_top - expected) & mask_i) == One);

  // the close of a packet-sequenced run: messages below the index of E are duplicates
  assign close_index = run_i.index + IndexW'(run_i.cursor);
  assign close_left = run_i.count - run_i.cursor;
  assign close_after = packet_mode_i ? (run_i.first + One) & mask_i
      : (run_i.first + PositionW'(run_i.count)) & mask_i;
  always_comb begin
    close_below = close_left;
    if (cs.index - close_index < IndexW'(close_left)) begin
      close_below = RunCountW'(cs.index - close_index);
    end
  end

  hfh_seq_piece u_piece (
      .state_i       (cs),
      .mask_i        (mask_i),
      .channel_i     (event_i.channel),
      .first_i       (piece_c),
      .last_i        (piece_q),
      .top_i         (open_top),
      .open_state_i  (open_state),
      .gap_window_i  (settings_i.gap_window),
      .tick_count_i  (tick_count_i),
      .pending_i     (pending_close),
      .bank_i        (cs_bank),
      .region_o      (region),
      .length_o      (piece_length),
      .ok_o          (piece_ok),
      .place_o       (piece_place),
      .slot_o        (piece_slot),
      .slot_next_o   (piece_slot_next),
      .state_o       (piece_state),
      .drain_o       (piece_drain),
      .opened_o      (piece_opened),
      .off_high_o    (off_high),
      .open_ok_o     (open_ok),
      .open_new_o    (open_new),
      .open_gaps_o   (open_gaps),
      .free_slot_o   (free_slot),
      .effect_valid_o(effect_valid),
      .effect_o      (effect),
      .recov_valid_o (effect_recov_valid),
      .recov_o       (effect_recov)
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

  // the judgment of a message of the current session that does not continue a run
  always_comb begin
    if (packet_mode_i && message.line != LINE_R) begin
      judge = packet_action;
    end else begin
      case (region)
        REGION_AT_E: judge = PACKET_AT_E;
        REGION_BOTTOM, REGION_JOIN, REGION_TOP, REGION_SPLIT: judge = PACKET_PIECE;
        REGION_ABOVE: judge = (message.last_in_packet || !is_port) ? PACKET_PIECE : PACKET_RUN;
        default: judge = PACKET_DUP;
      endcase
    end
  end

  // The quota request is decided apart from the grant, so that the request does not depend
  // on the answer of hfh_buf in the same cycle.
  always_comb begin
    hold_wanted = 1'b0;
    if (valid_i && event_i.kind == EV_MESSAGE && settings_i.enable && line_used
        && !message.aborted && message.kind == KIND_MESSAGE) begin
      if (run_continues) begin
        hold_wanted = !run_i.refusing && run_i.count < RunCountW'(ProvisionalDepth) && run_next;
      end else if (!st.synced || fresh_id) begin
        hold_wanted = message.line != LINE_R;
      end else if (message.session != st.session) begin
        hold_wanted = 1'b0;
      end else if (recovery_dup) begin
        hold_wanted = 1'b0;
      end else begin
        case (judge)
          PACKET_AT_E: hold_wanted = st.draining;
          PACKET_PIECE: hold_wanted = piece_ok;
          PACKET_RUN: hold_wanted = 1'b1;
          default: hold_wanted = 1'b0;
        endcase
      end
    end
    quota_valid_o   = hold_wanted || (valid_i && event_i.kind == EV_COMMIT);
    quota_o         = '0;
    quota_o.op      = (event_i.kind == EV_COMMIT) ? QUOTA_COMMIT : QUOTA_HOLD;
    quota_o.channel = event_i.channel;
    quota_o.cells   = (event_i.kind == EV_COMMIT) ? '0 : message_cells(message.length);
  end

  // the event
  always_comb begin
    hfh_item_t                   item;
    logic                        run_done;
    logic                        emits_session;
    logic                        hold;
    logic        [RunCountW-1:0] taken;
    logic                        deliver;
    logic                        apply;
    logic                        need_quota;
    logic                        dup;
    logic                        stale;
    logic                        refused;
    logic        [   IndexW-1:0] refused_count;
    logic                        close_free;
    logic                        close_refuse;
    logic                        close_part;
    logic                        placed_drain;
    chan_state_t                 held;

    ns              = cs;
    run_o           = run_i;
    run_write_o     = 1'b0;
    job_valid_o     = 1'b0;
    job_o           = '0;
    verdict_o       = VERDICT_DROP;
    command_valid_o = '0;
    for (int unsigned k = 0; k < 3; k++) begin
      command_o[k]         = '0;
      command_o[k].channel = event_i.channel;
      command_o[k].epoch   = cs.epoch;
      command_o[k].port    = event_i.source[0];
      command_o[k].slot    = {cs_bank, GapW'(0)};
    end
    recov_valid_o        = 1'b0;
    recov_o              = '0;
    recov_o.channel      = event_i.channel;
    recov_o.epoch        = st.epoch;
    recov_o.session      = st.session;
    stat_valid_o         = 1'b0;
    stat_o               = '0;
    stat_o.channel       = event_i.channel;
    reinject_valid_o     = 1'b0;
    reinject_o           = event_i;
    release_o            = 1'b0;
    settings_write_o     = 1'b0;
    settings_o           = settings_i;
    enable_lines_o       = 1'b0;
    commit_done_o        = 1'b0;
    emits_item           = 1'b0;
    heartbeat_judged     = 1'b0;
    need_quota_check     = 1'b0;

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
    job_o.item           = item;
    job_o.source         = event_i.source;
    job_o.port           = event_i.source[0];
    job_o.slot           = {cs_bank, GapW'(0)};

    hold                 = 1'b0;
    run_done             = 1'b0;
    emits_session        = 1'b0;
    taken                = piece_length;
    dup_valid_o          = 1'b0;
    dup_count_o          = '0;
    deliver              = 1'b0;
    apply                = 1'b0;
    need_quota           = 1'b0;
    dup                  = 1'b0;
    stale                = 1'b0;
    refused              = 1'b0;
    refused_count        = '0;
    close_free           = 1'b0;
    close_refuse         = 1'b0;
    close_part           = 1'b0;
    placed_drain         = 1'b0;
    held                 = st;

    if (valid_i) begin
      case (event_i.kind)
        EV_MESSAGE: begin
          if (!settings_i.enable || !line_used) begin
            // ignored and not counted
          end else if (message.aborted || message.kind == KIND_NONE) begin
            if (is_port && run_i.open && run_i.count != '0) begin
              command_valid_o[0]   = 1'b1;
              command_o[0].op      = GAP_DISCARD;
              command_o[0].place   = PLACE_PROVISIONAL;
              command_o[0].port    = event_i.source[0];
              command_o[0].channel = run_i.channel;
            end
            run_o       = '0;
            run_write_o = is_port;
          end else if (message.kind == KIND_HEARTBEAT) begin
            if (message.line == LINE_R) begin
              // dropped uncounted
            end else if (!st.synced) begin
              // the heartbeat is judged again once the channel is synchronized
              reinject_valid_o    = 1'b1;
              reinject_o.blocking = 1'b0;
              ns.synced           = 1'b1;
              ns.session          = message.session;
              ns.epoch            = st.epoch + 8'd1;
              ns.expected         = message.position & mask_i;
              ns.high             = message.position & mask_i;
              ns.index            = '0;
              ns.heartbeat_done   = 1'b0;
              ns.draining         = 1'b0;
              ns.gaps             = '0;
              ns.carried          = 2'b01 << (message.line == LINE_B);
              job_valid_o         = 1'b1;
              emits_item          = 1'b1;
            end else if (fresh_id) begin
              // a heartbeat of a new id is a packet of its own and waits for the change like one
              run_o            = '0;
              run_o.channel    = event_i.channel;
              run_o.fresh      = 1'b1;
              run_o.heartbeat  = 1'b1;
              run_o.open       = 1'b1;
              run_o.closing    = 1'b1;
              run_o.ends       = 1'b1;
              run_o.first      = message.position & mask_i;
              run_o.session    = message.session;
              run_o.line       = message.line;
              run_o.timestamp  = message.timestamp;
              run_write_o      = 1'b1;
              reinject_valid_o = 1'b1;
              reinject_o.kind  = EV_CLOSE;
            end else if (message.session == st.session) begin
              heartbeat_judged = 1'b1;
            end
          end else if (message.kind == KIND_SNAP_BEGIN) begin
            if (!st.synced || st.snapshot || st.cutting) begin
              // dropped uncounted
            end else if (st.draining) begin
              // the arbiter takes no recovery item while this waits in the follow-up queue
              reinject_valid_o    = 1'b1;
              reinject_o.blocking = 1'b0;
            end else begin
              ns.snapshot              = 1'b1;
              job_valid_o              = 1'b1;
              job_o.source             = SourceLane;
              job_o.item               = '0;
              job_o.item.kind          = KIND_SNAP_BEGIN;
              job_o.item.channel       = event_i.channel;
              job_o.item.line          = LINE_R;
              job_o.item.position      = expected;
              job_o.item.position_last = message.position & mask_i;
              job_o.item.length        = LengthW'(8);
              job_o.item.timestamp     = time_i;
              job_o.item.epoch         = st.epoch;
              job_o.item.packet_mode   = packet_mode_i;
            end
          end else if (message.kind == KIND_SNAP_END) begin
            if (st.synced && st.snapshot) begin
              ns.snapshot            = 1'b0;
              job_valid_o            = 1'b1;
              job_o.source           = SourceLane;
              job_o.item             = '0;
              job_o.item.kind        = KIND_SNAP_END;
              job_o.item.channel     = event_i.channel;
              job_o.item.line        = LINE_R;
              job_o.item.position    = message.position & mask_i;
              job_o.item.timestamp   = time_i;
              job_o.item.epoch       = st.epoch;
              job_o.item.packet_mode = packet_mode_i;
              // what lies below q + 1 goes in follow-up steps, one gap each
              if (position_below(expected, (message.position + One) & mask_i, mask_i)) begin
                ns.cutting = 1'b1;
                ns.cut     = (message.position + One) & mask_i;
              end
            end
          end else if (message.kind == KIND_SNAP_MESSAGE) begin
            if (st.synced && st.snapshot) begin
              job_valid_o = 1'b1;
              verdict_o   = VERDICT_OUT;
            end else begin
              dup = 1'b1;
            end
          end else if (message.kind != KIND_MESSAGE) begin
            // dropped uncounted
          end else if (run_continues) begin
            // the rest of a packet with a provisional run stays provisional
            if (run_i.refusing || run_i.count >= RunCountW'(ProvisionalDepth) || !run_next) begin
              refused = 1'b1;
              run_o.refusing = 1'b1;
            end else begin
              need_quota = 1'b1;
              if (quota_grant_i) begin
                hold        = 1'b1;
                job_o.place = PLACE_PROVISIONAL;
                run_o.count = run_i.count + RunCountW'(1);
                run_o.ends  = message.last_in_packet;
              end else if (packet_mode_i) begin
                // a refused packet is recovered whole, so its held messages go too
                refused_count        = IndexW'(run_i.count) + IndexW'(1);
                command_valid_o[0]   = run_i.count != '0;
                command_o[0].op      = GAP_DISCARD;
                command_o[0].place   = PLACE_PROVISIONAL;
                command_o[0].channel = run_i.channel;
                run_o.count          = '0;
                run_o.refusing       = 1'b1;
              end else begin
                refused = 1'b1;
                run_o.refusing = 1'b1;
              end
            end
            run_write_o = 1'b1;
            if (message.last_in_packet) begin
              if (run_o.count != '0) begin
                run_o.closing    = 1'b1;
                reinject_valid_o = 1'b1;
                reinject_o.kind  = EV_CLOSE;
              end else begin
                run_o = '0;
              end
            end
          end else if ((!st.synced || fresh_id) && message.line != LINE_R) begin
            // the first packet of an unsynchronized channel, or of a new session, is provisional
            // as a whole
            need_quota    = 1'b1;
            run_o         = '0;
            run_o.channel = event_i.channel;
            run_o.sync    = !st.synced;
            run_o.fresh   = st.synced;
            run_o.first   = message.position & mask_i;
            run_o.index   = message.index;
            run_o.session = message.session;
            run_o.line    = message.line;
            run_write_o   = 1'b1;
            if (quota_grant_i) begin
              hold        = 1'b1;
              job_o.place = PLACE_PROVISIONAL;
              run_o.open  = 1'b1;
              run_o.ends  = message.last_in_packet;
              run_o.count = RunCountW'(1);
            end else begin
              refused        = 1'b1;
              run_o.refusing = 1'b1;
            end
            if (message.last_in_packet) begin
              if (quota_grant_i) begin
                run_o.closing    = 1'b1;
                reinject_valid_o = 1'b1;
                reinject_o.kind  = EV_CLOSE;
              end else begin
                run_o = '0;
              end
            end
          end else if (!st.synced) begin
            dup = 1'b1;
          end else if (message.session != st.session) begin
            stale = 1'b1;
          end else if (recovery_dup) begin
            dup = 1'b1;
          end else begin
            case (judge)
              PACKET_AT_E: begin
                if (run_cut) begin
                  dup_valid_o        = run_i.open && run_i.count != '0;
                  dup_count_o        = run_i.count;
                  command_valid_o[2] = run_i.open && run_i.count != '0;
                  command_o[2].op    = GAP_DISCARD;
                  command_o[2].place = PLACE_PROVISIONAL;
                  run_o              = '0;
                  run_write_o        = 1'b1;
                end
                if (!st.draining) begin
                  deliver = 1'b1;
                  apply   = 1'b1;
                end else begin
                  need_quota = 1'b1;
                  hold       = quota_grant_i;
                  apply      = quota_grant_i;
                  refused    = !quota_grant_i;
                end
              end
              PACKET_PIECE: begin
                if (!piece_ok) begin
                  refused = 1'b1;
                end else begin
                  need_quota = 1'b1;
                  hold       = quota_grant_i;
                  apply      = quota_grant_i;
                  refused    = !quota_grant_i;
                end
              end
              PACKET_RUN: begin
                // the first provisional message of a packet opens the port's run
                need_quota    = 1'b1;
                run_o         = '0;
                run_o.channel = event_i.channel;
                run_o.line    = message.line;
                run_o.session = message.session;
                run_write_o   = 1'b1;
                if (quota_grant_i) begin
                  hold        = 1'b1;
                  job_o.place = PLACE_PROVISIONAL;
                  run_o.open  = 1'b1;
                  run_o.first = message.position & mask_i;
                  run_o.index = message.index;
                  run_o.count = RunCountW'(1);
                end else begin
                  refused        = 1'b1;
                  run_o.refusing = 1'b1;
                end
              end
              PACKET_REFUSE: begin
                refused = 1'b1;
              end
              default: begin
                dup = 1'b1;
              end
            endcase
            if (apply && judge == PACKET_AT_E && packet_step) begin
              ns                = st;
              ns.index          = st.index + IndexW'(1);
              ns.heartbeat_done = 1'b0;
              if (hold) begin
                job_o.place = PLACE_DRAIN;
              end else begin
                job_valid_o = 1'b1;
                verdict_o   = VERDICT_OUT;
              end
            end else if (apply) begin
              ns = piece_state;
              if (judge == PACKET_AT_E) begin
                ns.index = '0;
              end
              if (hold) begin
                job_o.place     = piece_place;
                job_o.slot      = {cs_bank, piece_slot};
                job_o.slot_next = {cs_bank, piece_slot_next};
                if (piece_place == PLACE_DRAIN) begin
                  ns.draining = 1'b1;
                end
              end
              if (deliver) begin
                job_valid_o = 1'b1;
                verdict_o   = VERDICT_OUT;
                ns.draining = piece_drain;
              end
              if (piece_drain) begin
                ns.draining = 1'b1;
              end
              for (int unsigned k = 0; k < 2; k++) begin
                command_valid_o[k] = effect_valid[k];
                command_o[k]       = effect[k];
              end
              stat_o.gaps   = piece_opened && gap_counted;
              recov_valid_o = effect_recov_valid;
              recov_o       = effect_recov;
            end
          end
          if (run_break && message.last_in_packet) begin
            run_o            = run_i;
            run_o.closing    = 1'b1;
            run_write_o      = 1'b1;
            reinject_valid_o = 1'b1;
            reinject_o.kind  = EV_CLOSE;
          end
          if (hold) begin
            job_valid_o = 1'b1;
            job_o.hold  = 1'b1;
            verdict_o   = VERDICT_HOLD;
          end
          need_quota_check = need_quota;
          stat_valid_o = 1'b1;
          if (dup) begin
            stat_o.dup_a = message.line == LINE_A;
            stat_o.dup_b = message.line == LINE_B;
            stat_o.dup_r = message.line == LINE_R;
          end
          stat_o.stale   = stale;
          stat_o.refused = refused ? IndexW'(1) : refused_count;
          if (settings_i.enable && line_used && is_port && st.synced && !message.aborted
              && message.session == st.session && message.last_in_packet) begin
            ns.carried[message.line==LINE_B] = 1'b1;
          end
        end

        EV_CLOSE: begin
          run_write_o = 1'b1;
          if (!settings_i.enable) begin
            // the GAP_DISCARD of the disable has freed the run already
            run_o    = '0;
            run_done = 1'b1;
          end else if ((run_i.sync || run_i.fresh) && !st.synced && run_i.heartbeat) begin
            // the channel was flushed while a heartbeat of a new id waited
            run_o    = '0;
            run_done = 1'b1;
          end else if ((run_i.sync || run_i.fresh) && !st.synced) begin
            // first packet of the channel: SESSION, then the whole run drains
            ns.carried            = 2'b01 << (run_i.line == LINE_B);
            ns.synced             = 1'b1;
            ns.session            = run_i.session;
            ns.epoch              = st.epoch + 8'd1;
            ns.expected           = close_after;
            ns.high               = close_after;
            ns.index              = '0;
            ns.heartbeat_done     = 1'b0;
            ns.draining           = 1'b1;
            ns.gaps               = '0;
            job_valid_o           = 1'b1;
            emits_item            = 1'b1;
            command_valid_o[0]    = 1'b1;
            command_o[0].op       = GAP_COMMIT;
            command_o[0].place    = PLACE_DRAIN;
            command_o[0].first    = '0;
            command_o[0].last     = ProvisionalW'(run_i.count - RunCountW'(1));
            command_o[0].position = run_i.first;
            command_o[0].epoch    = st.epoch + 8'd1;
            run_o                 = '0;
            run_done              = 1'b1;
          end else if (run_i.fresh && run_i.session != st.session && !pending_close) begin
            // a run of a third id during the hold is stale
            command_valid_o[0] = !run_i.heartbeat;
            command_o[0].op    = GAP_COMMIT;
            command_o[0].place = PLACE_FREE;
            command_o[0].first = ProvisionalW'(run_i.cursor);
            command_o[0].last  = ProvisionalW'(run_i.count - RunCountW'(1));
            run_o              = '0;
            run_done           = 1'b1;
          end else if (run_i.heartbeat) begin
            heartbeat_judged = 1'b1;
            run_o            = '0;
            run_done         = 1'b1;
          end else begin
            taken        = piece_length;
            close_free   = region == REGION_DUP || !piece_ok;
            close_refuse = !piece_ok;
            if (packet_mode_i) begin
              // a packet is one position, so the run is one piece unless E is inside it
              taken = close_left;
              case (region)
                REGION_AT_E: begin
                  if (close_index < cs.index) begin
                    taken        = close_below;
                    close_free   = 1'b1;
                    close_refuse = 1'b0;
                  end else if (close_index != cs.index) begin
                    close_free   = 1'b1;
                    close_refuse = cs.index == '0;
                  end else if (!run_i.ends) begin
                    close_part = 1'b1;
                  end
                end
                REGION_BOTTOM, REGION_JOIN, REGION_TOP, REGION_SPLIT: begin
                  if (close_index != '0 || !run_i.ends) begin
                    close_free   = 1'b1;
                    close_refuse = 1'b1;
                  end
                end
                default: begin
                end
              endcase
            end
            command_valid_o[0]    = 1'b1;
            command_o[0].op       = GAP_COMMIT;
            command_o[0].first    = ProvisionalW'(run_i.cursor);
            command_o[0].last     = ProvisionalW'(run_i.cursor + taken - RunCountW'(1));
            command_o[0].position = piece_c;
            stat_valid_o          = 1'b1;
            if (close_free) begin
              dup_valid_o        = !close_refuse;
              dup_count_o        = taken;
              command_o[0].place = PLACE_FREE;
              stat_o.refused     = close_refuse ? IndexW'(taken) : '0;
            end else if (close_part) begin
              // the run ends inside packet E, so E stays and the index moves past the run
              ns                 = cs;
              ns.index           = close_index + IndexW'(taken);
              ns.heartbeat_done  = 1'b0;
              ns.draining        = 1'b1;
              command_o[0].place = PLACE_DRAIN;
              placed_drain       = 1'b1;
            end else begin
              ns                     = piece_state;
              command_o[0].place     = piece_place;
              command_o[0].slot      = {cs_bank, piece_slot};
              command_o[0].slot_next = {cs_bank, piece_slot_next};
              if (region == REGION_AT_E) begin
                ns.draining  = 1'b1;
                ns.index     = '0;
                placed_drain = 1'b1;
              end
              for (int unsigned k = 0; k < 2; k++) begin
                command_valid_o[k+1] = effect_valid[k];
                command_o[k+1]       = effect[k];
              end
              stat_o.gaps   = piece_opened && gap_counted;
              recov_valid_o = effect_recov_valid;
              recov_o       = effect_recov;
            end
            ns.carried[run_i.line==LINE_B] = 1'b1;
            run_o.cursor = run_i.cursor + taken;
            if (run_o.cursor >= run_i.count) begin
              run_o    = '0;
              run_done = 1'b1;
            end else begin
              reinject_valid_o = 1'b1;
            end
          end
        end

        EV_KICK, EV_GAP, EV_COMMIT, EV_LINE_DOWN, EV_RECOV: begin
          ns               = control_state;
          command_valid_o  = control_command_valid;
          command_o        = control_command;
          recov_valid_o    = control_recov_valid;
          recov_o          = control_recov;
          stat_valid_o     = control_stat_valid;
          stat_o           = control_stat;
          settings_write_o = control_settings_write;
          settings_o       = control_settings;
          commit_done_o    = control_commit_done;
          enable_lines_o   = control_enable_lines;
          job_valid_o      = control_emits_item;
          emits_item       = control_emits_item;
          emits_session    = control_emits_session;
        end
        default: begin
        end
      endcase
    end

    // a heartbeat of the current session
    if (heartbeat_judged) begin
      ns.carried[(event_i.kind==EV_CLOSE?run_i.line : message.line)==LINE_B] = 1'b1;
      if (heartbeat_at_e) begin
        // a heartbeat has no beats, so its item leaves like one the lane makes
        job_valid_o       = 1'b1;
        job_o.source      = SourceLane;
        ns.heartbeat_done = 1'b1;
        if (event_i.kind == EV_CLOSE) begin
          job_o.item                 = '0;
          job_o.item.kind            = KIND_HEARTBEAT;
          job_o.item.channel         = event_i.channel;
          job_o.item.line            = run_i.line;
          job_o.item.position        = run_i.first;
          job_o.item.position_last   = run_i.first;
          job_o.item.timestamp       = run_i.timestamp;
          job_o.item.epoch           = st.epoch;
          job_o.item.packet_mode     = packet_mode_i;
          job_o.item.first_in_packet = 1'b1;
          job_o.item.last_in_packet  = 1'b1;
        end
      end else if (heartbeat_above && open_ok) begin
        ns.gaps = open_gaps;
        ns.high = heartbeat_position;
        if (open_new) begin
          stat_valid_o = 1'b1;
          stat_o.gaps  = 1'b1;
          if (pending_close) begin
            // the window starts when the bank becomes current
          end else if (open_state == GAP_WAITING) begin
            command_valid_o[0] = 1'b1;
            command_o[0].op    = GAP_TIMER_START;
            command_o[0].slot  = {1'b0, free_slot};
            command_o[0].ticks = settings_i.gap_window;
          end else if (open_state == GAP_REQUESTED) begin
            recov_valid_o = 1'b1;
            recov_o.kind  = RECOV_PENDING;
            recov_o.head  = !st.gaps[0].valid;
            recov_o.slot  = free_slot;
            recov_o.first = high;
            recov_o.last  = (heartbeat_position - One) & mask_i;
          end
        end
      end
    end

    // items the lane makes
    if (emits_item) begin
      job_o.source           = SourceLane;
      job_o.hold             = 1'b0;
      job_o.item             = '0;
      job_o.item.channel     = event_i.channel;
      job_o.item.line        = LINE_BLOCK;
      job_o.item.timestamp   = time_i;
      job_o.item.epoch       = ns.epoch;
      job_o.item.packet_mode = packet_mode_i;
      if (event_i.kind == EV_KICK && !emits_session) begin
        job_o.item.kind          = KIND_GAP;
        job_o.item.position      = st.gaps[0].first;
        job_o.item.position_last = st.gaps[0].last;
        job_o.item.length        = LengthW'(8);
      end else begin
        job_o.item.kind = KIND_SESSION;
        job_o.item.position = (event_i.kind == EV_CLOSE) ? run_i.first
            : (event_i.kind == EV_KICK) ? first_sequence_i & mask_i : message.position & mask_i;
        job_o.item.position_last = job_o.item.position;
        job_o.item.length = LengthW'(10);
        job_o.payload = ns.session;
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
          command_valid_o[2]   = 1'b1;
          command_o[2]         = '0;
          command_o[2].op      = GAP_TIMER_START;
          command_o[2].channel = event_i.channel;
          command_o[2].epoch   = st.epoch;
          command_o[2].slot    = SlotW'(SessionTimerSlot);
          command_o[2].ticks   = settings_i.gap_window;
        end
      end else if ((run_i.line == LINE_B) != st.hold_line && !st.switching) begin
        held = begin_switch(held);
      end
      held.pending_bank.expected = ns.expected;
      held.pending_bank.index = ns.index;
      held.pending_bank.high = ns.high;
      held.pending_bank.gaps = ns.gaps;
      held.pending_bank.filled = pending_base.filled || placed_drain;
      held.pending_bank.carried = pending_base.carried | (2'b01 << (run_i.line == LINE_B));
      ns = held;
    end

    // a lost head gap of a settled channel is reported by a follow-up event
    kick = (ns.synced && !ns.draining && ns.cutting && settings_i.enable)
        || (ns.synced && !ns.draining && ns.gaps[0].valid && ns.gaps[0].first == ns.expected
        && ns.gaps[0].state == GAP_LOST && settings_i.enable && (ns.index == '0 || ns.switching))
        || (ns.synced && ns.gaps[0].valid && ns.gaps[0].first == ns.expected
        && ns.gaps[0].state == GAP_SNAP_WAIT && settings_i.enable)
        || (ns.switching && !ns.gaps[0].valid && !ns.draining);
    for (int unsigned i = 0; i < NumGaps; i++) begin
      if (ns.synced && settings_i.enable && ns.gaps[i].valid && ns.gaps[i].dormant) begin
        kick = 1'b1;
      end
    end

    if (valid_i && kick && !reinject_valid_o && event_i.kind != EV_COMMIT) begin
      reinject_valid_o    = 1'b1;
      reinject_o.kind     = EV_KICK;
      reinject_o.blocking = 1'b0;
    end

    // the arbiter holds a port after a packet end until its close has run
    release_o = valid_i && event_i.blocking
        && ((event_i.kind == EV_MESSAGE && !(reinject_valid_o && reinject_o.kind == EV_CLOSE
        && reinject_o.source == event_i.source)) || (event_i.kind == EV_CLOSE && run_done));

    state_o = ns;
  end


`ifndef SYNTHESIS
  quota_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && event_i.kind == EV_MESSAGE |-> need_quota_check == hold_wanted);

  // items the lane makes carry no packet flags
  lane_item_flags_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && job_valid_o
      && job_o.item.kind inside {KIND_SNAP_BEGIN, KIND_SNAP_END, KIND_SESSION, KIND_GAP}
      |-> !job_o.item.first_in_packet && !job_o.item.last_in_packet);

  close_has_run_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && event_i.kind == EV_CLOSE |-> run_i.count != '0 || run_i.heartbeat);
`endif

endmodule
