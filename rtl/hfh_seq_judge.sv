module hfh_seq_judge
  import hfh_pkg::*;
  import hfh_seq_pkg::*;
(
    input  logic                                     clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // each outcome reads only some fields of the state, event and settings
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                     valid_i,
    input  hfh_seq_pkg::event_t                      event_i,
    input  hfh_seq_pkg::chan_state_t                 state_i,
    // the state of the event, with the pending bank in place for a run of the new id
    input  hfh_seq_pkg::chan_state_t                 judged_state_i,
    input  hfh_seq_pkg::settings_t                   settings_i,
    input  hfh_seq_pkg::run_t                        run_i,
    // the provisional run of the lane's other port
    input  hfh_seq_pkg::run_t                        other_run_i,
    input  logic                     [PositionW-1:0] mask_i,
    input  logic                                     packet_mode_i,
    input  logic                                     other_down_i,
    input  logic                     [PositionW-1:0] open_top_i,
    input  hfh_seq_pkg::piece_t                      piece_i,
    output hfh_seq_pkg::judge_t                      judge_o,
    output logic                                     quota_valid_o,
    output hfh_pkg::hfh_quota_req_t                  quota_o,
    output logic                                     quota_second_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [PositionW-1:0] One = 1;

  /* verilator lint_off UNUSEDSIGNAL */
  chan_state_t                    st;
  chan_state_t                    cs;
  hfh_message_t                   message;
  /* verilator lint_on UNUSEDSIGNAL */
  region_e                        region;
  logic           [PositionW-1:0] off_high;
  logic                           piece_ok;
  logic                           is_port;
  logic                           line_used;
  logic                           fresh_id;
  logic                           lagging;
  logic                           run_cut;
  logic                           run_active;
  logic                           run_break;
  logic                           run_continues;
  logic                           run_next;
  logic                           run_follows;
  logic                           run_drop;
  logic                           recovery_dup;
  logic                           other_contains;
  logic                           other_holds;
  logic                           start_late;
  packet_action_e                 packet_action;
  packet_action_e                 judge;
  logic                           packet_step;
  logic                           gap_counted;
  logic                           hold_wanted;
  logic           [   IndexW-1:0] close_index;
  logic           [RunCountW-1:0] close_left;
  logic           [RunCountW-1:0] close_below;
  logic           [PositionW-1:0] close_after;
  logic           [PositionW-1:0] sync_first;

  assign st = state_i;
  assign cs = judged_state_i;
  assign message = event_i.message;
  assign region = piece_i.region;
  assign off_high = piece_i.off_high;
  assign piece_ok = piece_i.ok;
  assign line_used = !(settings_i.arbitration == ARB_A_ONLY && message.line == LINE_B)
      && !(settings_i.arbitration == ARB_B_ONLY && message.line == LINE_A);
  assign is_port = event_i.source != SourceRecovery;

  // a line that has not carried the current session cannot start a change
  assign lagging = settings_i.arbitration == ARB_AB && !other_down_i
      && !st.carried[message.line == LINE_B] && !(st.hold && message.session == st.pending);

  // a packet with an id that is neither current nor previous starts a run of the new session
  assign fresh_id = is_port && st.synced && message.session != st.session
      && !(st.previous_valid && message.session == st.previous)
      && !(st.hold && message.session != st.pending) && !lagging;

  // A message at E is never provisional. Every position of the source's run lies below it then,
  // so the run is discarded as duplicate and the rest of the packet is judged afresh. A run of
  // the recovery input is cut so only by the message that follows it.
  assign run_cut = run_active && st.synced && message.kind == KIND_MESSAGE
      && message.session == st.session && region == REGION_AT_E
      && (!packet_mode_i || message.index == st.index) && (is_port || run_follows);
  // A message that skips a position of the run (its predecessor was dropped as a duplicate) is
  // judged as usual unless it would be provisional, and the run still closes with the packet.
  assign run_active = (run_i.open || run_i.refusing) && run_i.channel == event_i.channel;
  // In packet sequencing a run stays provisional while its packet lies in a gap, at or above H,
  // or at E with the expected index still ahead of the message, also once packet E is part
  // delivered. Its close then drains it from the expected index.
  assign run_break = is_port && run_active && run_i.open && !run_i.refusing && !run_cut
      && st.synced
      && message.kind == KIND_MESSAGE && message.session == st.session && message.line != LINE_R
      && (packet_mode_i ? region == REGION_DUP
        || (region == REGION_AT_E && (message.index < st.index || !run_next))
        : message.position != ((run_i.first + PositionW'(run_i.count)) & mask_i)
        && region != REGION_ABOVE);
  assign run_continues = run_active && !run_cut && !run_break && !run_drop;

  // A line R message that does not follow the recovery run discards the run as an abort does,
  // and is judged without it.
  assign run_follows = message.session == st.session && (run_i.refusing
      ? (message.position & mask_i) == run_i.first && !message.first_in_packet : run_next);
  assign run_drop = !is_port && (run_i.open || run_i.refusing) && message.kind == KIND_MESSAGE
      && !run_cut && !(run_active && run_follows);

  // the message that extends the port's run
  assign run_next = packet_mode_i
      ? (message.position & mask_i) == run_i.first
        && message.index == run_i.index + IndexW'(run_i.count)
      : message.position == ((run_i.first + PositionW'(run_i.count)) & mask_i);

  // A port's message that would open a run or be held at the tail, and is refused, is a duplicate
  // instead while the other port's open run holds its position. The refusal follows the grant, so
  // this compare stays off the quota request and only picks DUP over REFUSED after the grant.
  assign other_contains = is_port && message.kind == KIND_MESSAGE && !other_run_i.gap
      && other_run_i.channel == event_i.channel && other_run_i.session == message.session
      && run_holds(
      other_run_i.open,
      other_run_i.count,
      other_run_i.first,
      message.position,
      mask_i,
      packet_mode_i
  );
  assign other_holds = other_contains && !run_active
      && (!st.synced || fresh_id || (message.session == st.session && region == REGION_ABOVE));

  // a packet-sequenced first packet starts no run above index 0
  assign start_late = packet_mode_i && message.index != '0;

  assign recovery_dup = message.line == LINE_R && (!(region inside {REGION_AT_E, REGION_BOTTOM,
      REGION_JOIN, REGION_TOP, REGION_SPLIT}) || (region == REGION_AT_E && off_high == '0));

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
            : !message.last_in_packet ? PACKET_RUN
            : piece_i.held != '0 ? PACKET_DUP : PACKET_PIECE;
      end
      REGION_ABOVE: begin
        packet_action = message.index != '0 ? PACKET_REFUSE
            : message.last_in_packet ? PACKET_PIECE : PACKET_RUN;
      end
      default: packet_action = PACKET_DUP;
    endcase
    // the discard of a dropped run follows the event's hold, so no new run can start here
    if ((run_break || run_drop) && packet_action == PACKET_RUN) begin
      packet_action = PACKET_REFUSE;
    end
  end

  // a message at E that does not end its packet leaves E and the gaps alone
  assign packet_step = packet_mode_i && !message.last_in_packet;

  // A gap opened at E while packet E is part delivered only anchors the run behind it, and the
  // specification counts no gap there.
  assign gap_counted = !(cs.index != '0 && ((open_top_i - cs.expected) & mask_i) == One);

  // The close of a packet-sequenced run: messages below the index of E, or below the index that
  // a gap holds for its first packet, are duplicates.
  assign close_index = run_i.index + IndexW'(run_i.cursor);
  assign close_left = run_i.count - run_i.cursor;
  assign close_after = packet_mode_i ? (run_i.first + One) & mask_i
      : (run_i.first + PositionW'(run_i.count)) & mask_i;
  // a first packet synchronizes at its message 0, also when its run starts later
  assign sync_first = packet_mode_i ? run_i.first : (run_i.first - PositionW'(run_i.index)) & mask_i;

  always_comb begin
    logic [IndexW-1:0] floor;
    floor = region == REGION_AT_E ? cs.index : IndexW'(piece_i.held);
    close_below = close_left;
    if (floor - close_index < IndexW'(close_left)) begin
      close_below = RunCountW'(floor - close_index);
    end
  end

  // the judgment of a message of the current session that does not continue a run
  always_comb begin
    // a line R message is judged like a port's message, and inside a gap away from E its packet
    // starts a run of the recovery input
    if (packet_mode_i) begin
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
  // on the answer of hfh_buf in the same cycle. A provisional hold whose position the other
  // port's run contains is a second copy, which hfh_buf checks beside that port's rest. The compare
  // with that run runs beside each branch and gates the flag last.
  always_comb begin
    logic provisional;
    hold_wanted = 1'b0;
    provisional = 1'b0;
    if (valid_i && event_i.kind == EV_MESSAGE && settings_i.enable && line_used
        && !message.aborted && message.kind == KIND_MESSAGE) begin
      if (run_continues) begin
        hold_wanted = !run_i.refusing && run_i.count < RunCountW'(ProvisionalDepth) && run_next;
        provisional = !run_i.gap;
      end else if (!st.synced || fresh_id) begin
        hold_wanted = message.line != LINE_R && !start_late;
        provisional = 1'b1;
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
        provisional = region == REGION_ABOVE;
      end
    end
    quota_second_o  = hold_wanted && provisional && other_contains;
    quota_valid_o   = hold_wanted || (valid_i && event_i.kind == EV_COMMIT);
    quota_o         = '0;
    quota_o.op      = (event_i.kind == EV_COMMIT) ? QUOTA_COMMIT : QUOTA_HOLD;
    quota_o.channel = event_i.channel;
    quota_o.cells   = (event_i.kind == EV_COMMIT) ? '0 : message_cells(message.length);
  end


  always_comb begin
    judge_o               = '0;
    judge_o.fresh_id      = fresh_id;
    judge_o.line_used     = line_used;
    judge_o.is_port       = is_port;
    judge_o.run_cut       = run_cut;
    judge_o.run_break     = run_break;
    judge_o.run_continues = run_continues;
    judge_o.run_next      = run_next;
    judge_o.run_drop      = run_drop;
    judge_o.recovery_dup  = recovery_dup;
    judge_o.other_holds   = other_holds;
    judge_o.start_late    = start_late;
    judge_o.packet_step   = packet_step;
    judge_o.gap_counted   = gap_counted;
    judge_o.action        = judge;
    judge_o.hold_wanted   = hold_wanted;
    judge_o.close_index   = close_index;
    judge_o.close_left    = close_left;
    judge_o.close_below   = close_below;
    judge_o.close_after   = close_after;
    judge_o.sync_first    = sync_first;
  end

`ifndef SYNTHESIS
  close_has_run_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && event_i.kind == EV_CLOSE |-> run_i.count != '0 || run_i.heartbeat);

  second_copy_is_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quota_second_o |-> quota_valid_o && quota_o.op == QUOTA_HOLD);
`endif

endmodule
