module hfh_seq_close
  import hfh_pkg::*;
  import hfh_seq_pkg::*;
(
    // each outcome reads only some fields of the state, event and settings
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_seq_pkg::chan_state_t                 state_i,
    input  hfh_seq_pkg::chan_state_t                 judged_state_i,
    input  logic                                     bank_i,
    input  hfh_seq_pkg::settings_t                   settings_i,
    input  hfh_seq_pkg::run_t                        run_i,
    input  logic                                     packet_mode_i,
    input  logic                                     pending_i,
    input  logic                     [PositionW-1:0] piece_first_i,
    input  hfh_seq_pkg::piece_t                      piece_i,
    input  hfh_seq_pkg::judge_t                      judge_i,
    // the outputs of an event that changes nothing
    input  hfh_seq_pkg::outcome_t                    base_i,
    output hfh_seq_pkg::outcome_t                    outcome_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  /* verilator lint_off UNUSEDSIGNAL */
  chan_state_t                 st;
  chan_state_t                 cs;
  logic                        cs_bank;
  logic                        pending_close;
  logic        [PositionW-1:0] piece_c;
  piece_t                      piece;
  judge_t                      judged;
  /* verilator lint_on UNUSEDSIGNAL */
  outcome_t                    out;

  assign st            = state_i;
  assign cs            = judged_state_i;
  assign cs_bank       = bank_i;
  assign pending_close = pending_i;
  assign piece_c       = piece_first_i;
  assign piece         = piece_i;
  assign judged        = judge_i;

  always_comb begin
    logic [RunCountW-1:0] taken;
    logic                 close_free;
    logic                 close_refuse;
    logic                 close_part;

    out           = base_i;
    taken         = piece.length;
    close_free    = 1'b0;
    close_refuse  = 1'b0;
    close_part    = 1'b0;

    out.run_write = 1'b1;
    if (!settings_i.enable) begin
      // the GAP_DISCARD of the disable has freed the run already
      out.run    = '0;
      out.run_done = 1'b1;
    end else if ((run_i.sync || run_i.fresh) && !st.synced && run_i.heartbeat) begin
      // the channel was flushed while a heartbeat of a new id waited
      out.run    = '0;
      out.run_done = 1'b1;
    end else if ((run_i.sync || run_i.fresh) && !st.synced) begin
      // First packet of the channel: SESSION, then the whole run drains. When the other port's
      // run held the packet's first messages, the channel synchronizes at message 0 instead, and
      // the next close event places the run above H.
      out.state.carried        = 2'b01 << (run_i.line == LINE_B);
      out.state.synced         = 1'b1;
      out.state.session        = run_i.session;
      out.state.epoch          = st.epoch + 8'd1;
      out.state.index          = '0;
      out.state.heartbeat_done = 1'b0;
      out.state.gaps           = '0;
      out.job_valid            = 1'b1;
      out.emits_item           = 1'b1;
      if (judged.sync_first != run_i.first) begin
        out.state.expected = judged.sync_first;
        out.state.high     = judged.sync_first;
        out.state.draining = 1'b0;
        out.reinject_valid = 1'b1;
      end else begin
        out.state.expected      = judged.close_after;
        out.state.high          = judged.close_after;
        out.state.draining      = 1'b1;
        out.command_valid[0]    = 1'b1;
        out.command[0].op       = GAP_COMMIT;
        out.command[0].place    = PLACE_DRAIN;
        out.command[0].first    = '0;
        out.command[0].last     = ProvisionalW'(run_i.count - RunCountW'(1));
        out.command[0].position = run_i.first;
        out.command[0].epoch    = st.epoch + 8'd1;
        out.run                 = '0;
        out.run_done            = 1'b1;
      end
    end else if (run_i.fresh && run_i.session != st.session && !pending_close) begin
      // a run of a third id during the hold is stale
      out.command_valid[0] = !run_i.heartbeat;
      out.command[0].op    = GAP_COMMIT;
      out.command[0].place = PLACE_FREE;
      out.command[0].first = ProvisionalW'(run_i.cursor);
      out.command[0].last  = ProvisionalW'(run_i.count - RunCountW'(1));
      out.run              = '0;
      out.run_done         = 1'b1;
    end else if (run_i.heartbeat) begin
      out.heartbeat_judged = 1'b1;
      out.run              = '0;
      out.run_done         = 1'b1;
    end else begin
      taken        = piece.length;
      close_free   = piece.region == REGION_DUP || !piece.ok;
      close_refuse = !piece.ok;
      if (packet_mode_i) begin
        // a packet is one position, so the run is one piece unless E is inside it
        taken = judged.close_left;
        case (piece.region)
          REGION_AT_E: begin
            if (judged.close_index < cs.index) begin
              taken        = judged.close_below;
              close_free   = 1'b1;
              close_refuse = 1'b0;
            end else if (judged.close_index != cs.index) begin
              close_free   = 1'b1;
              close_refuse = cs.index == '0;
            end else if (!run_i.ends) begin
              close_part = 1'b1;
            end
          end
          REGION_BOTTOM, REGION_JOIN, REGION_TOP, REGION_SPLIT: begin
            // the messages below the index that the gap holds for its first packet are duplicates
            if (run_i.index != '0 || !(run_i.ends || run_i.gap)) begin
              close_free   = 1'b1;
              close_refuse = 1'b1;
            end else if (judged.close_index < IndexW'(piece.held)) begin
              taken        = judged.close_below;
              close_free   = 1'b1;
              close_refuse = 1'b0;
            end
          end
          default: begin
            // a cut run never joins the tail, where its packet would pass for whole
            if (run_i.gap && !run_i.ends) begin
              close_free   = 1'b1;
              close_refuse = 1'b0;
            end
          end
        endcase
      end
      out.command_valid[0]    = 1'b1;
      out.command[0].op       = GAP_COMMIT;
      out.command[0].first    = ProvisionalW'(run_i.cursor);
      out.command[0].last     = ProvisionalW'(run_i.cursor + taken - RunCountW'(1));
      out.command[0].position = piece_c;
      out.stat_valid          = 1'b1;
      if (close_free) begin
        out.dup_valid        = !close_refuse;
        out.dup_count        = taken;
        out.command[0].place = PLACE_FREE;
        out.stat.refused     = close_refuse ? IndexW'(taken) : '0;
      end else if (close_part) begin
        // the run ends inside packet E, so E stays and the index moves past the run
        out.state                = cs;
        out.state.index          = judged.close_index + IndexW'(taken);
        out.state.heartbeat_done = 1'b0;
        out.state.draining       = 1'b1;
        out.command[0].place     = PLACE_DRAIN;
        out.placed_drain         = 1'b1;
      end else begin
        out.state                = piece.state;
        out.command[0].place     = piece.place;
        out.command[0].slot      = {cs_bank, piece.slot};
        out.command[0].slot_next = {cs_bank, piece.slot_next};
        if (piece.region == REGION_AT_E) begin
          out.state.draining = 1'b1;
          out.placed_drain   = 1'b1;
        end
        for (int unsigned k = 0; k < 2; k++) begin
          out.command_valid[k+1] = piece.effect_valid[k];
          out.command[k+1]       = piece.effect[k];
        end
        out.stat.gaps   = piece.opened && judged.gap_counted;
        out.recov_valid = piece.recov_valid;
        out.recov       = piece.recov;
      end
      if (run_i.line != LINE_R && !(run_i.gap && !run_i.ends)) begin
        out.state.carried[run_i.line==LINE_B] = 1'b1;
      end
      out.run.cursor = run_i.cursor + taken;
      if (out.run.cursor >= run_i.count) begin
        out.run    = '0;
        out.run_done = 1'b1;
      end else begin
        out.reinject_valid = 1'b1;
      end
    end

    outcome_o = out;
  end

endmodule
