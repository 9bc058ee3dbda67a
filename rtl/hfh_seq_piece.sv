module hfh_seq_piece
  import hfh_pkg::*;
  import hfh_seq_pkg::*;
(
    input  hfh_seq_pkg::chan_state_t                  state_i,
    input  logic                      [PositionW-1:0] mask_i,
    input  logic                      [ ChannelW-1:0] channel_i,
    input  logic                      [PositionW-1:0] first_i,
    input  logic                      [PositionW-1:0] last_i,
    input  logic                      [PositionW-1:0] top_i,
    // the piece is the start of its packet, which stays in the gap with this next index
    input  logic                                      partial_i,
    input  logic                      [RunCountW-1:0] next_index_i,
    input  hfh_seq_pkg::gap_state_e                   open_state_i,
    input  logic                      [    TickW-1:0] gap_window_i,
    input  logic                      [    TickW-1:0] tick_count_i,
    // the state is the pending bank of a session hold: no window starts and hfh_recov hears nothing
    input  logic                                      pending_i,
    input  logic                                      bank_i,
    output hfh_seq_pkg::region_e                      region_o,
    output logic                      [RunCountW-1:0] held_o,
    output logic                      [RunCountW-1:0] length_o,
    output logic                                      ok_o,
    output hfh_pkg::hfh_place_e                       place_o,
    output logic                      [     GapW-1:0] slot_o,
    output logic                      [     GapW-1:0] slot_next_o,
    output hfh_seq_pkg::chan_state_t                  state_o,
    output logic                                      drain_o,
    output logic                                      opened_o,
    output logic                      [PositionW-1:0] off_high_o,
    output logic                                      open_ok_o,
    output logic                                      open_new_o,
    output hfh_seq_pkg::gap_t         [  NumGaps-1:0] open_gaps_o,
    output logic                      [     GapW-1:0] free_slot_o,
    output logic                      [          1:0] effect_valid_o,
    output hfh_pkg::hfh_gap_cmd_t                     effect_o      [2],
    output logic                                      recov_valid_o,
    output hfh_pkg::hfh_recov_event_t                 recov_o
);

  localparam logic [PositionW-1:0] One = 1;



  chan_state_t                 st;
  logic        [PositionW-1:0] expected;
  logic        [PositionW-1:0] high;
  logic        [PositionW-1:0] off_high;
  logic        [PositionW-1:0] off_first            [NumGaps];
  logic        [PositionW-1:0] off_last             [NumGaps];
  logic        [          2:0] gap_count;
  logic        [     GapW-1:0] free_slot;
  logic                        free_found;

  // region of the piece start and the end of the piece
  logic        [PositionW-1:0] off_c;
  logic        [PositionW-1:0] off_q;
  logic        [PositionW-1:0] off_e;
  logic        [PositionW-1:0] piece_e;
  logic        [PositionW-1:0] next_first;
  logic        [RunCountW-1:0] piece_length;
  logic                        below_c;
  region_e                     region;
  int unsigned                 hit;
  logic                        hit_any;

  // results
  logic                        piece_ok;
  hfh_place_e                  piece_place;
  logic        [     GapW-1:0] piece_slot;
  logic        [     GapW-1:0] piece_slot_next;
  chan_state_t                 piece_state;
  logic                        piece_drain;
  logic        [     GapW-1:0] piece_drain_slot;
  logic        [PositionW-1:0] piece_drain_position;
  logic                        piece_stop;
  logic        [     GapW-1:0] piece_stop_slot;
  logic                        piece_closed;
  // only the slot and range of these gaps are reported
  /* verilator lint_off UNUSEDSIGNAL */
  gap_t                        piece_closed_gap;
  logic                        piece_timer;
  logic        [     GapW-1:0] piece_timer_slot;
  logic                        piece_pending;
  gap_t                        piece_pending_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        piece_opened;

  // opening [H, top) above H
  logic                        open_needed;
  logic                        open_extend;
  logic                        open_ok;
  gaps_t                       open_gaps;
  logic        [     GapW-1:0] open_tail_slot;

  assign st = state_i;

  always_comb begin
    expected = st.expected;
    high = st.high;
    off_high = (high - expected) & mask_i;
    gap_count = '0;
    for (int unsigned i = 0; i < NumGaps; i++) begin
      off_first[i] = (st.gaps[i].first - expected) & mask_i;
      off_last[i]  = (st.gaps[i].last - expected) & mask_i;
      if (st.gaps[i].valid) begin
        gap_count = gap_count + 3'd1;
      end
    end
    free_slot  = '0;
    free_found = 1'b0;
    for (int i = NumGaps - 1; i >= 0; i--) begin
      logic used;
      used = 1'b0;
      for (int unsigned j = 0; j < NumGaps; j++) begin
        if (st.gaps[j].valid && st.gaps[j].slot == GapW'(i)) begin
          used = 1'b1;
        end
      end
      if (!used) begin
        free_slot  = GapW'(i);
        free_found = 1'b1;
      end
    end
  end

  // opening [H, top_i) for a piece, a final hold or a heartbeat above H
  always_comb begin
    int unsigned tail;
    gap_t        fresh;
    open_needed = ((top_i - expected) & mask_i) > off_high;
    tail = (gap_count == '0) ? 0 : int'(gap_count) - 1;
    open_extend = open_needed && gap_count != '0 && st.gaps[tail].last == ((high - One) & mask_i)
        && st.gaps[tail].state != GAP_LOST;
    open_ok = !open_needed || open_extend || gap_count < 3'(NumGaps);
    open_gaps = st.gaps;
    fresh = '0;
    fresh.valid = 1'b1;
    fresh.dormant = pending_i;
    fresh.state = open_state_i;
    fresh.slot = free_slot;
    fresh.start = tick_count_i;
    fresh.first = high;
    fresh.last = (top_i - One) & mask_i;
    if (open_extend) begin
      open_gaps[tail].last = (top_i - One) & mask_i;
    end else if (open_needed && open_ok) begin
      open_gaps = insert_gap(st.gaps, int'(gap_count), fresh);
    end
    open_tail_slot = free_slot;
    for (int unsigned i = 0; i < NumGaps; i++) begin
      if (open_gaps[i].valid) begin
        open_tail_slot = open_gaps[i].slot;
      end
    end
  end

  // region of the piece start and the end of the piece
  always_comb begin
    below_c = position_below(first_i, expected, mask_i);
    off_c = (first_i - expected) & mask_i;
    off_q = (last_i - expected) & mask_i;
    hit = 0;
    hit_any = 1'b0;
    for (int i = NumGaps - 1; i >= 0; i--) begin
      if (st.gaps[i].valid && off_c >= off_first[i] && off_c <= off_last[i]) begin
        hit = i;
        hit_any = 1'b1;
      end
    end
    next_first = off_high;
    for (int i = NumGaps - 1; i >= 0; i--) begin
      if (st.gaps[i].valid && off_first[i] > off_c) begin
        next_first = off_first[i];
      end
    end
    region = REGION_DUP;
    off_e  = off_c;
    if (below_c) begin
      region = REGION_DUP;
      off_e  = position_below(last_i, expected, mask_i) ? off_q : (mask_i & ~'0);
    end else if (off_c == '0) begin
      region = REGION_AT_E;
      off_e  = (off_high == '0 || off_q < off_last[0]) ? off_q : off_last[0];
    end else if (off_c >= off_high) begin
      region = REGION_ABOVE;
      off_e  = off_q;
    end else if (hit_any) begin
      if (off_c == off_first[hit]) begin
        region = (off_q >= off_last[hit]) ? REGION_JOIN : REGION_BOTTOM;
      end else begin
        region = (off_q >= off_last[hit]) ? REGION_TOP : REGION_SPLIT;
      end
      off_e = (off_q >= off_last[hit]) ? off_last[hit] : off_q;
    end else begin
      region = REGION_DUP;
      off_e  = (off_q < next_first) ? off_q : next_first - One;
    end
    piece_e = (expected + off_e) & mask_i;
    if (below_c && !position_below(last_i, expected, mask_i)) begin
      piece_e = (expected - One) & mask_i;
    end else if (below_c) begin
      piece_e = last_i;
    end
    piece_length = RunCountW'(((piece_e - first_i) & mask_i) + One);
  end

  // state after the piece, with the hfh_gap placement it needs
  always_comb begin
    gap_t upper;
    piece_ok             = 1'b1;
    piece_place          = PLACE_FREE;
    piece_slot           = '0;
    piece_slot_next      = '0;
    piece_state          = st;
    piece_drain          = 1'b0;
    piece_drain_slot     = st.gaps[0].slot;
    piece_drain_position = (piece_e + One) & mask_i;
    piece_stop           = 1'b0;
    piece_stop_slot      = '0;
    piece_closed         = 1'b0;
    piece_closed_gap     = '0;
    piece_timer          = 1'b0;
    piece_timer_slot     = free_slot;
    piece_pending        = 1'b0;
    piece_pending_gap    = '0;
    piece_opened         = 1'b0;
    upper                = '0;
    case (region)
      REGION_AT_E: begin
        piece_place = PLACE_DRAIN;
        piece_state.heartbeat_done = 1'b0;
        piece_state.index = '0;
        if (off_high == '0) begin
          piece_state.expected = (piece_e + One) & mask_i;
          piece_state.high     = (piece_e + One) & mask_i;
        end else if (off_e == off_last[0]) begin
          // The head gap closes and E crosses the run behind it, which ends with the held start
          // of the next gap's first packet.
          piece_state.gaps = remove_gap(st.gaps, 0);
          piece_state.expected = st.gaps[1].valid ? st.gaps[1].first : high;
          piece_state.index = st.gaps[1].valid ? IndexW'(st.gaps[1].index) : '0;
          piece_drain = piece_state.expected != ((piece_e + One) & mask_i)
              || piece_state.index != '0;
          piece_stop = st.gaps[0].state == GAP_WAITING;
          piece_stop_slot = st.gaps[0].slot;
          piece_closed = 1'b1;
          piece_closed_gap = st.gaps[0];
        end else begin
          piece_state.gaps[0].first = (piece_e + One) & mask_i;
          piece_state.gaps[0].index = '0;
          piece_state.expected      = (piece_e + One) & mask_i;
        end
      end
      REGION_BOTTOM, REGION_JOIN: begin
        if (partial_i) begin
          // the start of the gap's first packet ends the run before it, and the gap stays
          piece_place = PLACE_APPEND;
          piece_slot = st.gaps[(hit==0)?0 : hit-1].slot;
          piece_state.gaps[hit].index = next_index_i;
        end else if (region == REGION_BOTTOM) begin
          piece_place = PLACE_APPEND;
          piece_slot = st.gaps[(hit==0)?0 : hit-1].slot;
          piece_state.gaps[hit].first = (piece_e + One) & mask_i;
          piece_state.gaps[hit].index = '0;
        end else begin
          piece_place = PLACE_JOIN;
          piece_slot = st.gaps[(hit==0)?0 : hit-1].slot;
          piece_slot_next = st.gaps[hit].slot;
          piece_state.gaps = remove_gap(st.gaps, hit);
          piece_stop = st.gaps[hit].state == GAP_WAITING;
          piece_stop_slot = st.gaps[hit].slot;
          piece_closed = 1'b1;
          piece_closed_gap = st.gaps[hit];
        end
      end
      REGION_TOP, REGION_SPLIT: begin
        if (region == REGION_TOP && !partial_i) begin
          piece_place = PLACE_PREPEND;
          piece_slot = st.gaps[hit].slot;
          piece_state.gaps[hit].last = (first_i - One) & mask_i;
        end else begin
          // a split keeps the lower part in its slot, and the start of a packet stays in the upper
          piece_place = PLACE_NEW_RUN;
          piece_slot = st.gaps[hit].slot;
          piece_slot_next = free_slot;
          piece_ok = free_found;
          upper.valid = 1'b1;
          upper.dormant = pending_i;
          upper.state = (st.gaps[hit].state == GAP_LOST) ? GAP_LOST : open_state_i;
          upper.slot = free_slot;
          upper.start = tick_count_i;
          upper.first = partial_i ? first_i : (piece_e + One) & mask_i;
          upper.last = st.gaps[hit].last;
          upper.index = partial_i ? next_index_i : '0;
          piece_state.gaps[hit].last = (first_i - One) & mask_i;
          piece_state.gaps = insert_gap(piece_state.gaps, hit + 1, upper);
          piece_timer = upper.state == GAP_WAITING;
          piece_pending = upper.state == GAP_REQUESTED;
          piece_pending_gap = upper;
        end
      end
      REGION_ABOVE: begin
        piece_place = PLACE_APPEND;
        piece_slot = open_tail_slot;
        piece_ok = open_ok;
        piece_state.gaps = open_gaps;
        piece_state.high = (piece_e + One) & mask_i;
        piece_opened = open_needed && !open_extend;
        piece_timer = piece_opened && open_state_i == GAP_WAITING;
        piece_pending = piece_opened && open_state_i == GAP_REQUESTED;
        piece_pending_gap = open_gaps[gap_count];
      end
      default: begin
        piece_place = PLACE_FREE;
      end
    endcase
  end

  // commands and recovery event that the piece causes
  always_comb begin
    hfh_gap_cmd_t base;
    logic [1:0] count;
    base           = '0;
    base.channel   = channel_i;
    base.epoch     = st.epoch;
    effect_valid_o = '0;
    effect_o[0]    = base;
    effect_o[1]    = base;
    count          = '0;
    if (piece_drain) begin
      effect_o[count[0]]          = base;
      effect_o[count[0]].op       = GAP_DRAIN;
      effect_o[count[0]].slot     = {bank_i, piece_drain_slot};
      effect_o[count[0]].position = piece_drain_position;
      effect_valid_o[count[0]]    = 1'b1;
      count                       = count + 2'd1;
    end
    if (piece_stop && !pending_i) begin
      effect_o[count[0]]       = base;
      effect_o[count[0]].op    = GAP_TIMER_STOP;
      effect_o[count[0]].slot  = {1'b0, piece_stop_slot};
      effect_valid_o[count[0]] = 1'b1;
      count                    = count + 2'd1;
    end
    if (piece_timer && !pending_i) begin
      effect_o[count[0]]       = base;
      effect_o[count[0]].op    = GAP_TIMER_START;
      effect_o[count[0]].slot  = {1'b0, piece_timer_slot};
      effect_o[count[0]].ticks = gap_window_i;
      effect_valid_o[count[0]] = 1'b1;
    end
    recov_valid_o   = (piece_closed || piece_pending) && !pending_i;
    recov_o         = '0;
    recov_o.channel = channel_i;
    recov_o.epoch   = st.epoch;
    recov_o.session = st.session;
    if (piece_closed) begin
      recov_o.kind  = RECOV_CLOSED;
      recov_o.slot  = piece_closed_gap.slot;
      recov_o.first = piece_closed_gap.first;
      recov_o.last  = piece_closed_gap.last;
    end else begin
      recov_o.kind  = RECOV_PENDING;
      recov_o.head  = region == REGION_ABOVE && gap_count == '0;
      recov_o.slot  = piece_pending_gap.slot;
      recov_o.first = piece_pending_gap.first;
      recov_o.last  = piece_pending_gap.last;
    end
  end

  assign region_o    = region;
  assign held_o      = (region inside {REGION_BOTTOM, REGION_JOIN}) ? st.gaps[hit].index : '0;
  assign length_o    = piece_length;
  assign ok_o        = piece_ok;
  assign place_o     = piece_place;
  assign slot_o      = piece_slot;
  assign slot_next_o = piece_slot_next;
  assign state_o     = piece_state;
  assign drain_o     = piece_drain;
  assign opened_o    = piece_opened;
  assign off_high_o  = off_high;
  assign open_ok_o   = open_ok;
  assign open_new_o  = open_needed && !open_extend;
  assign open_gaps_o = open_gaps;
  assign free_slot_o = free_slot;

endmodule
