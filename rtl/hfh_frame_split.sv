module hfh_frame_split
  import hfh_frame_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         in_valid_i,
    input  staged_beat_t in_i,
    input  candidate_t   in_candidates_i[Lanes],
    output logic         in_ready_o,
    input  logic         may_stall_i,
    output logic         event_valid_o,
    output split_event_t event_o,
    output split_slice_t slice_o,
    output packet_info_t packet_o
);

  hfh_pkg::hfh_payload_beat_t beat;
  // the length field settings were used by the extract stage
  /* verilator lint_off UNUSEDSIGNAL */
  settings_t                  settings;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat = in_i.entry.beat;
  assign settings = in_i.settings;

  // walk state
  logic                                             resume_q;
  logic                                             skip_q;
  close_e                                           skip_outcome_q;
  logic                                             known_q;
  logic                       [           FarW-1:0] field_q;
  logic                       [           FarW-1:0] last_q;
  logic                       [           FarW-1:0] next_q;
  logic                       [           PosW-1:0] first_q;
  logic                       [hfh_pkg::IndexW-1:0] index_q;

  // packet values
  logic                       [ 8*CaptureBytes-1:0] capture_q;
  logic                       [ 8*CaptureBytes-1:0] capture;
  hfh_pkg::hfh_payload_meta_t                       meta_q;
  logic                                             packet_mode_q;
  logic                       [                3:0] sequence_bytes_q;
  logic                       [  PayloadFlitsW-1:0] payload_flits_q;
  logic                       [           PosW-1:0] message_bound_q;
  logic                                             has_count_q;

  logic                                             opening;
  logic                                             walk_skip;
  logic                                             walk_known;
  logic                       [           FarW-1:0] walk_field;
  logic                       [           PosW-1:0] walk_first;
  logic                       [hfh_pkg::IndexW-1:0] walk_index;
  logic                       [          LaneW-1:0] last_lane;
  logic                       [           PosW-1:0] final_byte;
  logic                       [       BeatIndexW:0] beat_tag;
  logic                                             error_beat;
  logic                                             started;
  logic                                             starts_here;

  assign opening = beat.first && !resume_q;
  assign walk_skip = !opening && skip_q;
  assign walk_known = !opening && known_q;
  assign walk_field = opening ? FarW'(settings.first_field) : field_q;
  assign walk_first = opening ? settings.header_bytes : first_q;
  assign walk_index = opening ? '0 : index_q;
  assign last_lane = LaneW'(beat.bytes - 5'd1);
  assign final_byte = {in_i.index, last_lane};
  assign beat_tag = {1'b0, in_i.index};
  assign error_beat = beat.last && beat.error;
  assign started = walk_first <= final_byte;
  assign starts_here = started && (walk_first[PosW-1:LaneW] == in_i.index);

  // flit bound of the packet, from the payload length and the message count or its bound
  logic [PayloadFlitsW-1:0] payload_flits;

  assign payload_flits = PayloadFlitsW'(({1'b0, beat.meta.payload_bytes}
      + (PosW + 1)'(hfh_pkg::BeatBytes - 1)) >> BeatShift);

  // header capture
  for (genvar k = 0; k < CaptureBytes; k++) begin : gen_capture
    logic [OffsetW-1:0] position;
    logic               hit;

    assign position = settings.capture_position[k];
    assign hit = settings.capture_enable[k]
        && (BeatIndexW'(position[OffsetW-1:LaneW]) == in_i.index)
        && (position[LaneW-1:0] <= last_lane);
    assign capture[8*k+:8] = hit ? beat.data[8*position[LaneW-1:0]+:8]
                           : opening ? 8'h00 : capture_q[8*k+:8];
  end

  // count rule
  logic [             15:0] count_now;
  logic [hfh_pkg::IndexW:0] index_next;
  logic                     count_reached;
  logic                     count_last;
  logic                     count_short;

  assign count_now = capture[8*CountFirst+:16];
  assign index_next = {1'b0, walk_index} + 1'b1;
  assign count_reached = settings.has_count && ({1'b0, walk_index} >= {1'b0, count_now});
  assign count_last = settings.has_count && (index_next == {1'b0, count_now});
  assign count_short = settings.has_count && (index_next < {1'b0, count_now});

  // current message, its length field and its end
  candidate_t            first_pick;
  logic                  field_here;
  logic                  bad_first;
  logic       [FarW-1:0] message_last;
  logic       [FarW-1:0] following;
  logic                  ends;
  logic                  exact;
  logic                  next_here;

  assign first_pick = in_candidates_i[walk_field[LaneW-1:0]];
  assign field_here = !walk_known && (walk_field[FarW-1:LaneW] == beat_tag)
      && (walk_field[LaneW-1:0] <= last_lane);
  assign bad_first = field_here && !first_pick.valid;
  assign message_last = field_here ? first_pick.last : last_q;
  assign following = field_here ? first_pick.next : next_q;
  assign ends = (walk_known || field_here) && !bad_first
      && (message_last[FarW-1:LaneW] == beat_tag) && (message_last[LaneW-1:0] <= last_lane);
  assign exact = ends && beat.last && (message_last[LaneW-1:0] == last_lane);
  assign next_here = ends && !exact && (message_last[LaneW-1:0] != '1);

  // next message, when it starts in this beat
  candidate_t second_pick;
  logic       second_field_here;
  logic       bad_second;
  logic       second_ends;
  logic       more;

  assign second_pick = in_candidates_i[following[LaneW-1:0]];
  assign second_field_here = next_here && (following[FarW-1:LaneW] == beat_tag)
      && (following[LaneW-1:0] <= last_lane);
  assign bad_second = second_field_here && !second_pick.valid;
  assign second_ends = second_field_here && !bad_second
      && (second_pick.last[FarW-1:LaneW] == beat_tag)
      && (second_pick.last[LaneW-1:0] <= last_lane);

  // A beat that holds a second event, or a second message start, is walked again in the
  // next cycle. When the input buffer is full the packet ends instead, as an overrun.
  assign more = ends && (exact ? count_short
                               : (beat.last || (!count_last && (second_ends || (starts_here && next_here)))));

  logic                               stall;
  split_event_t                       event_d;
  split_slice_t                       slice_d;
  logic                               skip_d;
  close_e                             skip_outcome_d;
  logic                               known_d;
  logic         [           FarW-1:0] field_d;
  logic         [           FarW-1:0] last_d;
  logic         [           FarW-1:0] next_d;
  logic         [           PosW-1:0] first_d;
  logic         [hfh_pkg::IndexW-1:0] index_d;

  always_comb begin
    stall = 1'b0;

    event_d = '0;
    event_d.index = walk_index;
    event_d.first_in_packet = walk_index == '0;
    event_d.first_byte = walk_first;
    event_d.last_byte = message_last[PosW-1:0];
    event_d.outcome = CLOSE_DONE;
    event_d.aborted = walk_index != '0;
    event_d.stamp = in_i.entry.stamp;

    slice_d = '0;
    slice_d.data = beat.data;
    slice_d.current_first = starts_here;
    slice_d.current_low = starts_here ? walk_first[LaneW-1:0] : '0;
    slice_d.current_high = ends ? message_last[LaneW-1:0] : last_lane;
    slice_d.current_rotate = {in_i.index[1:0], LaneW'(1'b0)} - walk_first[SlotW-1:0];
    slice_d.next_low = message_last[LaneW-1:0] + LaneW'(1'b1);

    skip_d = walk_skip;
    skip_outcome_d = skip_outcome_q;
    known_d = walk_known;
    field_d = walk_field;
    last_d = last_q;
    next_d = next_q;
    first_d = walk_first;
    index_d = walk_index;

    if (walk_skip) begin
      // the first fault found decides, even when the last beat has an error
      if (beat.last) begin
        event_d.close   = 1'b1;
        event_d.outcome = skip_outcome_q;
      end
    end else if (error_beat) begin
      event_d.close   = 1'b1;
      event_d.outcome = CLOSE_ERROR;
    end else if ((started && count_reached) || bad_first) begin
      // bytes after the counted messages, or a length below the end of its field
      if (beat.last) begin
        event_d.close   = 1'b1;
        event_d.outcome = bad_first ? CLOSE_SPLIT : CLOSE_COUNT;
      end else begin
        skip_d = 1'b1;
        skip_outcome_d = bad_first ? CLOSE_SPLIT : CLOSE_COUNT;
      end
    end else if (ends) begin
      slice_d.current_valid = 1'b1;
      if (more && !may_stall_i) begin
        if (beat.last) begin
          event_d.close   = 1'b1;
          event_d.outcome = CLOSE_OVERRUN;
        end else begin
          event_d.release_message = 1'b1;
          slice_d.current_last = 1'b1;
          index_d = index_next[hfh_pkg::IndexW-1:0];
          skip_d = 1'b1;
          skip_outcome_d = CLOSE_OVERRUN;
        end
      end else begin
        event_d.release_message = 1'b1;
        slice_d.current_last = 1'b1;
        index_d = index_next[hfh_pkg::IndexW-1:0];
        stall = more;
        if (exact && !count_short) begin
          event_d.last_in_packet = 1'b1;
          event_d.close = 1'b1;
          event_d.outcome = CLOSE_DONE;
        end else if (exact || count_last) begin
          skip_d = 1'b1;
          skip_outcome_d = CLOSE_COUNT;
        end else begin
          first_d = message_last[PosW-1:0] + PosW'(1'b1);
          known_d = second_field_here && !bad_second;
          field_d = following;
          last_d = second_pick.last;
          next_d = second_pick.next;
          slice_d.next_valid = !more && next_here && !bad_second;
          if (bad_second) begin
            skip_d = 1'b1;
            skip_outcome_d = CLOSE_SPLIT;
          end
        end
      end
    end else begin
      slice_d.current_valid = started;
      if (beat.last) begin
        event_d.close = 1'b1;
        if (started || ({1'b0, walk_first} != {1'b0, final_byte} + 1'b1)) begin
          event_d.outcome = CLOSE_SPLIT;
        end else if (settings.has_count && (count_now != '0)) begin
          event_d.outcome = CLOSE_COUNT;
        end else begin
          event_d.outcome = CLOSE_HEARTBEAT;
        end
      end else begin
        known_d = walk_known || field_here;
        last_d  = message_last;
        next_d  = following;
      end
    end
  end

  assign in_ready_o = !in_valid_i || !stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_q <= 1'b0;
      skip_q <= 1'b0;
      skip_outcome_q <= CLOSE_DONE;
      known_q <= 1'b0;
      field_q <= '0;
      last_q <= '0;
      next_q <= '0;
      first_q <= '0;
      index_q <= '0;
      meta_q <= '0;
      packet_mode_q <= 1'b0;
      sequence_bytes_q <= '0;
      payload_flits_q <= '0;
      message_bound_q <= '0;
      has_count_q <= 1'b0;
    end else if (in_valid_i) begin
      resume_q <= stall;
      skip_q <= skip_d;
      skip_outcome_q <= skip_outcome_d;
      known_q <= known_d;
      field_q <= field_d;
      last_q <= last_d;
      next_q <= next_d;
      first_q <= first_d;
      index_q <= index_d;
      if (opening) begin
        meta_q <= beat.meta;
        packet_mode_q <= settings.packet_mode;
        sequence_bytes_q <= settings.sequence_bytes;
        payload_flits_q <= payload_flits;
        message_bound_q <= beat.meta.payload_bytes >> settings.message_shift;
        has_count_q <= settings.has_count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      capture_q <= capture;
    end
  end

  // events and beat slices for the next stage
  logic         event_valid_q;
  split_event_t event_q;
  split_slice_t slice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    event_q <= event_d;
    slice_q <= slice_d;
  end

  assign event_valid_o = event_valid_q;
  assign event_o = event_q;
  assign slice_o = slice_q;
  assign packet_o = '{
          meta: meta_q,
          packet_mode: packet_mode_q,
          sequence_bytes: sequence_bytes_q,
          session: capture_q[8*SessionFirst+:hfh_pkg::SessionW],
          sequence_number: capture_q[8*SequenceFirst+:hfh_pkg::PositionW],
          payload_flits: payload_flits_q,
          message_bound: has_count_q ? capture_q[8*CountFirst+:16] : message_bound_q
      };

`ifndef SYNTHESIS
  logic [PosW-1:0] released_last_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i && event_d.release_message) begin
      released_last_q <= event_d.last_byte;
    end
  end

  stall_allowed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall |-> may_stall_i);

  one_message_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> !(slice_d.current_valid && slice_d.current_first && slice_d.next_valid));

  close_with_release_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && event_d.release_message && event_d.close |-> event_d.last_in_packet);

  back_to_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && event_d.release_message && !event_d.first_in_packet
      |-> event_d.first_byte == released_last_q + PosW'(1'b1));

  release_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && event_d.release_message |-> event_d.first_byte <= event_d.last_byte);
`endif

endmodule
