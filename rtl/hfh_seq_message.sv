module hfh_seq_message
  import hfh_pkg::*;
  import hfh_seq_pkg::*;
(
    // each outcome reads only some fields of the state, event and settings
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_seq_pkg::event_t                      event_i,
    input  hfh_seq_pkg::chan_state_t                 state_i,
    input  hfh_seq_pkg::chan_state_t                 judged_state_i,
    input  logic                                     bank_i,
    input  hfh_seq_pkg::settings_t                   settings_i,
    input  hfh_seq_pkg::run_t                        run_i,
    input  logic                     [PositionW-1:0] mask_i,
    input  logic                                     packet_mode_i,
    input  logic                     [    TimeW-1:0] time_i,
    input  logic                                     quota_grant_i,
    input  hfh_seq_pkg::piece_t                      piece_i,
    input  hfh_seq_pkg::judge_t                      judge_i,
    // the outputs of an event that changes nothing
    input  hfh_seq_pkg::outcome_t                    base_i,
    output hfh_seq_pkg::outcome_t                    outcome_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [PositionW-1:0] One = 1;

  /* verilator lint_off UNUSEDSIGNAL */
  chan_state_t                  st;
  chan_state_t                  cs;
  logic                         cs_bank;
  logic         [PositionW-1:0] expected;
  hfh_message_t                 message;
  piece_t                       piece;
  judge_t                       judged;
  /* verilator lint_on UNUSEDSIGNAL */
  outcome_t                     out;

  assign st       = state_i;
  assign cs       = judged_state_i;
  assign cs_bank  = bank_i;
  assign expected = cs.expected;
  assign message  = event_i.message;
  assign piece    = piece_i;
  assign judged   = judge_i;

  // A copy of a packet of the current session that opened its run inside a gap and ends without
  // its last message, by an abort or, on line R, by a message that does not follow the run, keeps
  // what the run holds. Its close places the run where the packet lies by then.
  logic keep_run;
  assign keep_run = packet_mode_i && st.synced && run_i.gap && run_i.open && run_i.count != '0
      && run_i.channel == event_i.channel && run_i.session == st.session;

  always_comb begin
    logic              hold;
    logic              deliver;
    logic              apply;
    logic              need_quota;
    logic              dup;
    logic              stale;
    logic              refused;
    logic [IndexW-1:0] refused_count;

    out           = base_i;
    hold          = 1'b0;
    deliver       = 1'b0;
    apply         = 1'b0;
    need_quota    = 1'b0;
    dup           = 1'b0;
    stale         = 1'b0;
    refused       = 1'b0;
    refused_count = '0;

    if (!settings_i.enable || !judged.line_used) begin
      // ignored and not counted
    end else if (message.aborted || message.kind == KIND_NONE) begin
      out.run_write = 1'b1;
      if (keep_run) begin
        // the released messages stand, and the close places them like a packet end
        out.run            = run_i;
        out.run.closing    = 1'b1;
        out.reinject_valid = 1'b1;
        out.reinject.kind  = EV_CLOSE;
      end else begin
        out.command_valid[0]   = run_i.open && run_i.count != '0;
        out.command[0].op      = GAP_DISCARD;
        out.command[0].place   = PLACE_PROVISIONAL;
        out.command[0].port    = event_i.source[0];
        out.command[0].channel = run_i.channel;
        out.run                = '0;
      end
    end else if (message.kind == KIND_HEARTBEAT) begin
      if (message.line == LINE_R) begin
        // dropped uncounted
      end else if (!st.synced) begin
        // the heartbeat is judged again once the channel is synchronized
        out.reinject_valid       = 1'b1;
        out.reinject.blocking    = 1'b0;
        out.state.synced         = 1'b1;
        out.state.session        = message.session;
        out.state.epoch          = st.epoch + 8'd1;
        out.state.expected       = message.position & mask_i;
        out.state.high           = message.position & mask_i;
        out.state.index          = '0;
        out.state.heartbeat_done = 1'b0;
        out.state.draining       = 1'b0;
        out.state.gaps           = '0;
        out.state.carried        = 2'b01 << (message.line == LINE_B);
        out.job_valid            = 1'b1;
        out.emits_item           = 1'b1;
      end else if (judged.fresh_id) begin
        // a heartbeat of a new id is a packet of its own and waits for the change like one
        out.run            = '0;
        out.run.channel    = event_i.channel;
        out.run.fresh      = 1'b1;
        out.run.heartbeat  = 1'b1;
        out.run.open       = 1'b1;
        out.run.closing    = 1'b1;
        out.run.ends       = 1'b1;
        out.run.first      = message.position & mask_i;
        out.run.session    = message.session;
        out.run.line       = message.line;
        out.run.timestamp  = message.timestamp;
        out.run_write      = 1'b1;
        out.reinject_valid = 1'b1;
        out.reinject.kind  = EV_CLOSE;
      end else if (message.session == st.session) begin
        out.heartbeat_judged = 1'b1;
      end
    end else if (message.kind == KIND_SNAP_BEGIN) begin
      if (!st.synced || st.snapshot || st.cutting) begin
        // dropped uncounted
      end else if (st.draining) begin
        // the arbiter takes no recovery item while this waits in the follow-up queue
        out.reinject_valid    = 1'b1;
        out.reinject.blocking = 1'b0;
      end else begin
        out.state.snapshot         = 1'b1;
        out.job_valid              = 1'b1;
        out.job.source             = SourceLane;
        out.job.item               = '0;
        out.job.item.kind          = KIND_SNAP_BEGIN;
        out.job.item.channel       = event_i.channel;
        out.job.item.line          = LINE_R;
        out.job.item.position      = expected;
        out.job.item.position_last = message.position & mask_i;
        out.job.item.length        = LengthW'(8);
        out.job.item.timestamp     = time_i;
        out.job.item.epoch         = st.epoch;
        out.job.item.packet_mode   = packet_mode_i;
      end
    end else if (message.kind == KIND_SNAP_END) begin
      if (st.synced && st.snapshot) begin
        out.state.snapshot       = 1'b0;
        out.job_valid            = 1'b1;
        out.job.source           = SourceLane;
        out.job.item             = '0;
        out.job.item.kind        = KIND_SNAP_END;
        out.job.item.channel     = event_i.channel;
        out.job.item.line        = LINE_R;
        out.job.item.position    = message.position & mask_i;
        out.job.item.timestamp   = time_i;
        out.job.item.epoch       = st.epoch;
        out.job.item.packet_mode = packet_mode_i;
        // what lies below q + 1 goes in follow-up steps, one gap each
        if (position_below(expected, (message.position + One) & mask_i, mask_i)) begin
          out.state.cutting = 1'b1;
          out.state.cut     = (message.position + One) & mask_i;
        end
      end
    end else if (message.kind == KIND_SNAP_MESSAGE) begin
      if (st.synced && st.snapshot) begin
        out.job_valid = 1'b1;
        out.verdict   = VERDICT_OUT;
      end else begin
        dup = 1'b1;
      end
    end else if (message.kind != KIND_MESSAGE) begin
      // dropped uncounted
    end else if (judged.run_continues) begin
      // the rest of a packet with a provisional run stays provisional
      if (run_i.refusing || run_i.count >= RunCountW'(ProvisionalDepth) || !judged.run_next) begin
        refused = 1'b1;
        out.run.refusing = 1'b1;
      end else begin
        need_quota = 1'b1;
        if (quota_grant_i) begin
          hold          = 1'b1;
          out.job.place = PLACE_PROVISIONAL;
          out.run.count = run_i.count + RunCountW'(1);
          out.run.ends  = message.last_in_packet;
        end else if (packet_mode_i) begin
          // a refused packet is recovered whole, so its held messages go too
          refused_count          = IndexW'(run_i.count) + IndexW'(1);
          out.command_valid[0]   = run_i.count != '0;
          out.command[0].op      = GAP_DISCARD;
          out.command[0].place   = PLACE_PROVISIONAL;
          out.command[0].channel = run_i.channel;
          out.run.count          = '0;
          out.run.refusing       = 1'b1;
        end else begin
          refused = 1'b1;
          out.run.refusing = 1'b1;
        end
      end
      out.run_write = 1'b1;
      if (message.last_in_packet) begin
        if (out.run.count != '0) begin
          out.run.closing    = 1'b1;
          out.reinject_valid = 1'b1;
          out.reinject.kind  = EV_CLOSE;
        end else begin
          out.run = '0;
        end
      end
    end else if ((!st.synced || judged.fresh_id) && message.line != LINE_R
        && judged.start_late) begin
      refused = 1'b1;
    end else if ((!st.synced || judged.fresh_id) && message.line != LINE_R) begin
      // the first packet of an unsynchronized channel, or of a new session, is provisional
      // as a whole
      need_quota      = 1'b1;
      out.run         = '0;
      out.run.channel = event_i.channel;
      out.run.sync    = !st.synced;
      out.run.fresh   = st.synced;
      out.run.first   = message.position & mask_i;
      out.run.index   = message.index;
      out.run.session = message.session;
      out.run.line    = message.line;
      out.run_write   = 1'b1;
      if (quota_grant_i) begin
        hold          = 1'b1;
        out.job.place = PLACE_PROVISIONAL;
        out.run.open  = 1'b1;
        out.run.ends  = message.last_in_packet;
        out.run.count = RunCountW'(1);
      end else begin
        refused          = 1'b1;
        out.run.refusing = !judged.other_holds;
      end
      if (message.last_in_packet) begin
        if (quota_grant_i) begin
          out.run.closing    = 1'b1;
          out.reinject_valid = 1'b1;
          out.reinject.kind  = EV_CLOSE;
        end else begin
          out.run = '0;
        end
      end
    end else if (!st.synced) begin
      dup = 1'b1;
    end else if (message.session != st.session) begin
      stale = 1'b1;
    end else if (judged.recovery_dup) begin
      dup = 1'b1;
    end else begin
      case (judged.action)
        PACKET_AT_E: begin
          if (judged.run_cut) begin
            out.dup_valid        = run_i.open && run_i.count != '0;
            out.dup_count        = run_i.count;
            out.command_valid[2] = run_i.open && run_i.count != '0;
            out.command[2].op    = GAP_DISCARD;
            out.command[2].place = PLACE_PROVISIONAL;
            out.run              = '0;
            out.run_write        = 1'b1;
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
          if (!piece.ok) begin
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
          need_quota      = 1'b1;
          out.run         = '0;
          out.run.channel = event_i.channel;
          out.run.line    = message.line;
          out.run.session = message.session;
          out.run.first   = message.position & mask_i;
          out.run.index   = message.index;
          out.run.gap     = packet_mode_i && piece.region != REGION_ABOVE;
          out.run_write   = 1'b1;
          if (quota_grant_i) begin
            hold          = 1'b1;
            out.job.place = PLACE_PROVISIONAL;
            out.run.open  = 1'b1;
            out.run.count = RunCountW'(1);
          end else begin
            refused          = 1'b1;
            out.run.refusing = !judged.other_holds;
          end
        end
        PACKET_REFUSE: begin
          refused = 1'b1;
        end
        default: begin
          dup = 1'b1;
        end
      endcase
      if (apply && judged.action == PACKET_AT_E && judged.packet_step) begin
        out.state                = st;
        out.state.index          = st.index + IndexW'(1);
        out.state.heartbeat_done = 1'b0;
        if (hold) begin
          out.job.place = PLACE_DRAIN;
        end else begin
          out.job_valid = 1'b1;
          out.verdict   = VERDICT_OUT;
        end
      end else if (apply) begin
        out.state = piece.state;
        if (hold) begin
          out.job.place     = piece.place;
          out.job.slot      = {cs_bank, piece.slot};
          out.job.slot_next = {cs_bank, piece.slot_next};
          if (piece.place == PLACE_DRAIN) begin
            out.state.draining = 1'b1;
          end
        end
        if (deliver) begin
          out.job_valid = 1'b1;
          out.verdict = VERDICT_OUT;
          out.state.draining = piece.drain;
        end
        if (piece.drain) begin
          out.state.draining = 1'b1;
        end
        for (int unsigned k = 0; k < 2; k++) begin
          out.command_valid[k] = piece.effect_valid[k];
          out.command[k]       = piece.effect[k];
        end
        out.stat.gaps   = piece.opened && judged.gap_counted;
        out.recov_valid = piece.recov_valid;
        out.recov       = piece.recov;
      end
    end
    if (judged.run_drop && keep_run) begin
      out.run            = run_i;
      out.run.closing    = 1'b1;
      out.run_write      = 1'b1;
      out.reinject_valid = 1'b1;
      out.reinject.kind  = EV_CLOSE;
    end else if (judged.run_drop) begin
      out.command_valid[2]   = run_i.open && run_i.count != '0;
      out.command[2].op      = GAP_DISCARD;
      out.command[2].place   = PLACE_PROVISIONAL;
      out.command[2].channel = run_i.channel;
      out.run                = '0;
      out.run_write          = 1'b1;
    end
    if (judged.run_break && message.last_in_packet) begin
      out.run            = run_i;
      out.run.closing    = 1'b1;
      out.run_write      = 1'b1;
      out.reinject_valid = 1'b1;
      out.reinject.kind  = EV_CLOSE;
    end
    if (hold) begin
      out.job_valid = 1'b1;
      out.job.hold  = 1'b1;
      out.verdict   = VERDICT_HOLD;
    end
    // a refused copy whose position the other port's run holds is left to that run
    if (refused && judged.other_holds) begin
      refused = 1'b0;
      dup     = 1'b1;
    end

    out.need_quota = need_quota;
    out.stat_valid = 1'b1;
    if (dup) begin
      out.stat.dup_a = message.line == LINE_A;
      out.stat.dup_b = message.line == LINE_B;
      out.stat.dup_r = message.line == LINE_R;
    end
    out.stat.stale   = stale;
    out.stat.refused = refused ? IndexW'(1) : refused_count;
    if (settings_i.enable && judged.line_used && judged.is_port && st.synced && !message.aborted
        && message.session == st.session && message.last_in_packet) begin
      out.state.carried[message.line==LINE_B] = 1'b1;
    end

    outcome_o = out;
  end

endmodule
