package hfh_seq_pkg;

  // sources of beats: two ports and the recovery stream
  localparam int unsigned NumSources = 3;
  localparam int unsigned SourceW = 2;
  localparam logic [SourceW-1:0] SourceRecovery = 2'd2;
  localparam logic [SourceW-1:0] SourceLane = 2'd3;

  localparam int unsigned NumGaps = 4;
  localparam int unsigned RunCountW = hfh_pkg::ProvisionalW + 1;

  // queue sizes
  localparam int unsigned VerdictDepth = 16;
  localparam int unsigned VerdictW = 4;
  localparam int unsigned JobDepth = 8;
  localparam int unsigned CommandDepth = 16;
  localparam int unsigned CommandsPerEvent = 3;
  localparam int unsigned ReinjectDepth = 4;
  localparam int unsigned CommitDepth = 4;
  localparam int unsigned MarkW = 8;

  typedef enum logic [1:0] {
    GAP_WAITING   = 2'd0,
    GAP_REQUESTED = 2'd1,
    GAP_SNAP_WAIT = 2'd2,
    GAP_LOST      = 2'd3
  } gap_state_e;

  // one open gap, kept sorted by position in the channel state
  // a dormant gap came from the pending bank and has not started its window yet
  // index is the next expected index of the first packet, whose messages below it end the run
  // before the gap
  typedef struct packed {
    logic                          valid;
    logic                          dormant;
    gap_state_e                    state;
    logic [hfh_pkg::GapW-1:0]      slot;
    logic [hfh_pkg::TickW-1:0]     start;
    logic [hfh_pkg::PositionW-1:0] first;
    logic [hfh_pkg::PositionW-1:0] last;
    logic [RunCountW-1:0]          index;
  } gap_t;

  typedef gap_t [NumGaps-1:0] gaps_t;

  // the second bank, tracking the pending session during a hold
  typedef struct packed {
    logic                          filled;
    logic [1:0]                    carried;
    logic [hfh_pkg::PositionW-1:0] expected;
    logic [hfh_pkg::IndexW-1:0]    index;
    logic [hfh_pkg::PositionW-1:0] high;
    gaps_t                         gaps;
  } bank_t;

  typedef struct packed {
    logic                          synced;
    logic                          draining;
    logic                          heartbeat_done;
    logic                          previous_valid;
    logic                          hold;
    logic                          switching;
    logic                          hold_line;
    logic [1:0]                    carried;
    logic                          snapshot;
    logic                          cutting;
    logic [hfh_pkg::PositionW-1:0] cut;
    logic                          bank;
    logic [hfh_pkg::SessionW-1:0]  pending;
    bank_t                         pending_bank;
    logic [hfh_pkg::EpochW-1:0]    epoch;
    logic [hfh_pkg::PositionW-1:0] expected;
    logic [hfh_pkg::IndexW-1:0]    index;
    logic [hfh_pkg::PositionW-1:0] high;
    logic [hfh_pkg::SessionW-1:0]  session;
    logic [hfh_pkg::SessionW-1:0]  previous;
    gap_t [NumGaps-1:0]            gaps;
  } chan_state_t;

  typedef enum logic [2:0] {
    REGION_DUP,
    REGION_AT_E,
    REGION_BOTTOM,
    REGION_JOIN,
    REGION_TOP,
    REGION_SPLIT,
    REGION_ABOVE
  } region_e;

  function automatic gaps_t remove_gap(input gaps_t gaps, input int unsigned at);
    gaps_t result;
    result = gaps;
    for (int unsigned i = 0; i < NumGaps; i++) begin
      if (i >= at) begin
        result[i] = (i + 1 < NumGaps) ? gaps[i+1] : '0;
      end
    end
    return result;
  endfunction

  function automatic gaps_t insert_gap(input gaps_t gaps, input int unsigned at, input gap_t gap);
    gaps_t result;
    result = gaps;
    for (int unsigned i = 0; i < NumGaps; i++) begin
      if (i == at) begin
        result[i] = gap;
      end else if (i > at) begin
        result[i] = gaps[i-1];
      end
    end
    return result;
  endfunction

  // the old session closes: every open gap is reported lost in position order
  function automatic chan_state_t begin_switch(input chan_state_t state);
    chan_state_t result;
    result = state;
    result.switching = 1'b1;
    for (int unsigned i = 0; i < NumGaps; i++) begin
      if (state.gaps[i].valid) begin
        result.gaps[i].state = GAP_LOST;
      end
    end
    return result;
  endfunction

  // settings loaded at the commit event
  typedef struct packed {
    logic                      enable;
    hfh_pkg::hfh_arb_e         arbitration;
    hfh_pkg::hfh_recover_e     recovery;
    logic [hfh_pkg::TickW-1:0] gap_window;
    logic [hfh_pkg::TickW-1:0] line_timeout;
  } settings_t;

  // the arbiter's copy of a channel
  typedef struct packed {
    logic                          valid;
    hfh_pkg::hfh_arb_e             arbitration;
    logic [3:0]                    sequence_bytes;
    logic [hfh_pkg::SessionW-1:0]  session;
    logic [hfh_pkg::PositionW-1:0] expected;
  } copy_t;

  typedef enum logic [2:0] {
    EV_MESSAGE   = 3'd0,
    EV_CLOSE     = 3'd1,
    EV_KICK      = 3'd2,
    EV_GAP       = 3'd3,
    EV_COMMIT    = 3'd4,
    EV_LINE_DOWN = 3'd5,
    EV_RECOV     = 3'd6
  } event_e;

  typedef struct packed {
    event_e                       kind;
    logic [hfh_pkg::ChannelW-1:0] channel;
    logic [SourceW-1:0]           source;
    logic                         has_beats;
    logic                         blocking;
    logic [VerdictW-1:0]          verdict;
    logic                         line;
    hfh_pkg::hfh_message_t        message;
    hfh_pkg::hfh_gap_event_t      gap_event;
    hfh_pkg::hfh_recov_cmd_t      recov_cmd;
  } event_t;

  typedef enum logic [1:0] {
    VERDICT_DROP = 2'd0,
    VERDICT_OUT  = 2'd1,
    VERDICT_HOLD = 2'd2
  } verdict_e;

  // one item for the lane output or for hfh_gap, in event order
  typedef struct packed {
    logic                         hold;
    logic [SourceW-1:0]           source;
    hfh_pkg::hfh_item_t           item;
    logic [hfh_pkg::SessionW-1:0] payload;
    hfh_pkg::hfh_place_e          place;
    logic                         port;
    logic [hfh_pkg::SlotW-1:0]    slot;
    logic [hfh_pkg::SlotW-1:0]    slot_next;
    logic [MarkW-1:0]             mark;
  } job_t;

  typedef struct packed {
    hfh_pkg::hfh_gap_cmd_t command;
    logic [MarkW-1:0]      mark;
  } command_t;

  // provisional run of one port or of the recovery input
  // a run that opened inside a gap keeps what it holds when its copy ends without its last message
  typedef struct packed {
    logic                          open;
    logic                          refusing;
    logic                          sync;
    logic                          fresh;
    logic                          closing;
    logic                          ends;
    logic                          gap;
    logic                          heartbeat;
    logic [hfh_pkg::TimeW-1:0]     timestamp;
    logic [hfh_pkg::ChannelW-1:0]  channel;
    logic [hfh_pkg::PositionW-1:0] first;
    logic [hfh_pkg::IndexW-1:0]    index;
    logic [RunCountW-1:0]          count;
    logic [RunCountW-1:0]          cursor;
    logic [hfh_pkg::SessionW-1:0]  session;
    hfh_pkg::hfh_line_e            line;
  } run_t;

  // a port message's change to the rest of its packet, prepared a stage ahead
  typedef struct packed {
    logic                             update;
    logic                             port;
    logic                             ends;
    logic                             first;
    logic [hfh_pkg::PacketFlitsW-1:0] bound;
    logic [hfh_pkg::CellW:0]          cells;
  } rest_step_t;

  // judgment of a message by kind of position, in both sequencing modes
  typedef enum logic [2:0] {
    PACKET_DUP,
    PACKET_AT_E,
    PACKET_REFUSE,
    PACKET_RUN,
    PACKET_PIECE
  } packet_action_e;

  // outcome of a piece or message against the gap list (hfh_seq_piece)
  typedef struct packed {
    region_e                       region;
    logic [RunCountW-1:0]          held;
    logic [RunCountW-1:0]          length;
    logic                          ok;
    hfh_pkg::hfh_place_e           place;
    logic [hfh_pkg::GapW-1:0]      slot;
    logic [hfh_pkg::GapW-1:0]      slot_next;
    chan_state_t                   state;
    logic                          drain;
    logic                          opened;
    logic [hfh_pkg::PositionW-1:0] off_high;
    logic                          open_ok;
    logic                          open_new;
    gaps_t                         open_gaps;
    logic [hfh_pkg::GapW-1:0]      free_slot;
    logic [1:0]                    effect_valid;
    hfh_pkg::hfh_gap_cmd_t [1:0]   effect;
    logic                          recov_valid;
    hfh_pkg::hfh_recov_event_t     recov;
  } piece_t;

  // decisions about a message that do not wait for the quota answer
  typedef struct packed {
    logic                          fresh_id;
    logic                          line_used;
    logic                          is_port;
    logic                          run_cut;
    logic                          run_break;
    logic                          run_continues;
    logic                          run_next;
    logic                          run_drop;
    logic                          recovery_dup;
    logic                          other_holds;
    logic                          start_late;
    logic                          packet_step;
    logic                          gap_counted;
    packet_action_e                action;
    logic                          hold_wanted;
    logic [hfh_pkg::IndexW-1:0]    close_index;
    logic [RunCountW-1:0]          close_left;
    logic [RunCountW-1:0]          close_below;
    logic [hfh_pkg::PositionW-1:0] close_after;
    logic [hfh_pkg::PositionW-1:0] sync_first;
  } judge_t;

  // everything an event changes and sends
  typedef struct packed {
    chan_state_t                 state;
    run_t                        run;
    logic                        run_write;
    logic                        run_done;
    logic                        job_valid;
    job_t                        job;
    verdict_e                    verdict;
    logic [2:0]                  command_valid;
    hfh_pkg::hfh_gap_cmd_t [2:0] command;
    logic                        recov_valid;
    hfh_pkg::hfh_recov_event_t   recov;
    logic                        stat_valid;
    hfh_pkg::hfh_seq_stat_t      stat;
    logic                        reinject_valid;
    event_t                      reinject;
    logic                        dup_valid;
    logic [RunCountW-1:0]        dup_count;
    logic                        heartbeat_judged;
    logic                        emits_item;
    logic                        need_quota;
    logic                        placed_drain;
  } outcome_t;

  // position arithmetic modulo the sequence width
  function automatic logic [hfh_pkg::PositionW-1:0] position_mask(input logic [3:0] bytes);
    logic [hfh_pkg::PositionW-1:0] mask;
    mask = '1;
    if (bytes != 4'd0 && bytes < 4'd8) begin
      mask = ~({hfh_pkg::PositionW{1'b1}} << {bytes, 3'b000});
    end
    return mask;
  endfunction

  // a is below b when (b - a) lies in [1, 2^(w-1))
  function automatic logic position_below(input logic [hfh_pkg::PositionW-1:0] a,
                                          input logic [hfh_pkg::PositionW-1:0] b,
                                          input logic [hfh_pkg::PositionW-1:0] mask);
    logic [hfh_pkg::PositionW-1:0] distance;
    distance = (b - a) & mask;
    return distance != '0 && (distance & ~(mask >> 1)) == '0;
  endfunction

  // the head gap slot starts at E
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic head_at_expected(input chan_state_t state);
    return state.gaps[0].first == state.expected;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // an open run holds a position: its packet in packet sequencing, its consecutive positions from
  // first otherwise
  function automatic logic run_holds(
      input logic open, input logic [RunCountW-1:0] count,
      input logic [hfh_pkg::PositionW-1:0] first, input logic [hfh_pkg::PositionW-1:0] position,
      input logic [hfh_pkg::PositionW-1:0] mask, input logic packet_mode);
    return open && count != '0 && (packet_mode ? (position & mask) == first
        : ((position - first) & mask) < hfh_pkg::PositionW'(count));
  endfunction

  // stamp a older than stamp b
  function automatic logic stamp_older(input logic [hfh_pkg::StampW-1:0] a,
                                       input logic [hfh_pkg::StampW-1:0] b);
    logic [hfh_pkg::StampW-1:0] distance;
    distance = b - a;
    return distance != '0 && !distance[hfh_pkg::StampW-1];
  endfunction

  function automatic logic [hfh_pkg::CellW:0] message_cells(
      input logic [hfh_pkg::LengthW-1:0] length);
    logic [hfh_pkg::LengthW:0] beats;
    beats = ({1'b0, length} + 17'd63) >> 6;
    if (beats == '0) begin
      beats = 17'd1;
    end
    return (hfh_pkg::CellW + 1)'(beats);
  endfunction

endpackage
