module hfh_frame_input
  import hfh_frame_pkg::*;
#(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned PtrW = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               in_valid_i,
    input  hfh_pkg::hfh_payload_beat_t                         in_i,
    // first_sequence is used by sequencing only, and session_big_endian has no effect
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_pkg::hfh_profile_t                              profile_i        [CFG.num_profiles],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       [hfh_pkg::ProfileW-1:0] channel_profile_i[CFG.num_channels],
    input  logic                       [  hfh_pkg::StampW-1:0] cycle_i,
    output logic                                               out_valid_o,
    output staged_beat_t                                       out_o,
    input  logic                                               out_ready_i,
    output logic                                               may_stall_o,
    output logic                                               busy_o
);

  localparam int unsigned ChannelIndexW = $clog2(CFG.num_channels);
  localparam int unsigned ProfileIndexW = $clog2(CFG.num_profiles);

  // first_sequence is used by sequencing only, and session_big_endian has no effect
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic settings_t derive(hfh_pkg::hfh_profile_t chosen);
    /* verilator lint_on UNUSEDSIGNAL */
    settings_t            settings;
    logic      [     1:0] field_bytes;
    logic      [     3:0] session_width;
    logic      [     3:0] sequence_width;
    logic      [     1:0] count_width;
    logic      [     3:0] order;
    logic      [SumW-1:0] adjust;
    logic      [SumW-1:0] field_end;

    // widths outside the profile ranges are clamped
    field_bytes = (chosen.length_bytes >= 2'd2) ? 2'd2 : 2'd1;
    session_width = (chosen.session_bytes > 4'(SessionBytes)) ? 4'(SessionBytes)
                                                               : chosen.session_bytes;
    sequence_width = (chosen.sequence_bytes > 4'(SequenceBytes)) ? 4'(SequenceBytes)
                                                                  : chosen.sequence_bytes;
    count_width = (chosen.count_bytes > 2'(CountBytes)) ? 2'(CountBytes) : chosen.count_bytes;

    adjust = unsigned'(SumW'($signed(chosen.length_adjust)));
    field_end = SumW'(chosen.length_offset) + SumW'(field_bytes);

    settings.length_wide = field_bytes == 2'd2;
    settings.length_big_endian = chosen.length_big_endian;
    settings.end_offset = adjust - field_end;
    settings.next_offset = adjust;
    settings.length_floor = field_end - adjust;
    settings.header_bytes = PosW'(chosen.header_bytes);
    settings.first_field = PosW'(chosen.header_bytes) + PosW'(field_end) - PosW'(1'b1);
    settings.has_count = count_width != 2'd0;
    settings.packet_mode = chosen.packet_sequencing;
    settings.sequence_bytes = sequence_width;

    // smallest message the profile allows, rounded down to a power of two
    settings.message_shift = '0;
    for (int unsigned k = 1; k < 9; k++) begin
      if (field_end[k]) begin
        settings.message_shift = ShiftW'(k);
      end
    end

    // session ids are byte strings kept in wire order, so their byte order flag is ignored
    for (int unsigned k = 0; k < SessionBytes; k++) begin
      settings.capture_enable[k]   = 4'(k) < session_width;
      settings.capture_position[k] = OffsetW'(chosen.session_offset) + OffsetW'(k);
    end

    // value byte k of a big-endian field is wire byte width - 1 - k
    for (int unsigned k = 0; k < SequenceBytes; k++) begin
      order = chosen.sequence_big_endian ? sequence_width - 4'(k) - 4'd1 : 4'(k);
      settings.capture_enable[SequenceFirst+k] = 4'(k) < sequence_width;
      settings.capture_position[SequenceFirst+k] = OffsetW'(chosen.sequence_offset)
          + OffsetW'(order);
    end
    for (int unsigned k = 0; k < CountBytes; k++) begin
      order = chosen.count_big_endian ? 4'(count_width) - 4'(k) - 4'd1 : 4'(k);
      settings.capture_enable[CountFirst+k] = 2'(k) < count_width;
      settings.capture_position[CountFirst+k] = OffsetW'(chosen.count_offset) + OffsetW'(order);
    end
    return settings;
  endfunction

  // packet boundaries at the input
  logic inside_q;
  logic accept;

  assign accept = in_valid_i && (in_i.first || inside_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= 1'b0;
    end else if (accept) begin
      inside_q <= !in_i.last;
    end
  end

  // skid buffer
  input_beat_t               buffer_q     [DEPTH];
  logic         [  PtrW-1:0] head_q;
  logic         [  PtrW-1:0] tail_q;
  logic         [CountW-1:0] count_q;
  input_beat_t               incoming;
  input_beat_t               source;
  logic                      source_valid;
  logic                      load;
  logic                      push;
  logic                      pop;
  logic                      out_valid_q;
  staged_beat_t              out_q;

  assign incoming = '{stamp: cycle_i, beat: in_i};
  assign source_valid = (count_q != '0) || accept;
  assign source = (count_q != '0) ? buffer_q[head_q] : incoming;
  assign load = source_valid && (!out_valid_q || out_ready_i);
  assign pop = load && (count_q != '0);
  assign push = accept && !(load && (count_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + PtrW'(1'b1);
      end
      if (pop) begin
        head_q <= head_q + PtrW'(1'b1);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // The channel's profile is chosen when the first beat is accepted. Its fields are read when
  // that beat leaves the buffer, so the frame stays busy while a first beat waits.
  logic [ProfileIndexW-1:0] profile_buffer_q [DEPTH];
  logic [ProfileIndexW-1:0] incoming_profile;
  logic [ProfileIndexW-1:0] source_profile;
  logic [       CountW-1:0] firsts_q;
  logic                     first_push;
  logic                     first_pop;

  assign incoming_profile = channel_profile_i[in_i.meta.channel[ChannelIndexW-1:0]][ProfileIndexW-1:0];
  assign source_profile = (count_q != '0) ? profile_buffer_q[head_q] : incoming_profile;
  assign first_push = push && in_i.first;
  assign first_pop = pop && buffer_q[head_q].beat.first;

  always_ff @(posedge clk_i) begin
    if (push) begin
      buffer_q[tail_q] <= incoming;
      profile_buffer_q[tail_q] <= incoming_profile;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      firsts_q <= '0;
    end else begin
      firsts_q <= firsts_q + CountW'(first_push) - CountW'(first_pop);
    end
  end

  assign busy_o = (accept && in_i.first) || inside_q || (firsts_q != '0);

  // profile lookup at packet start
  hfh_pkg::hfh_profile_t profile;
  staged_beat_t          staged;

  assign profile = profile_i[source_profile];

  always_comb begin
    staged.entry = source;
    if (source.beat.first) begin
      staged.index = '0;
      staged.settings = derive(profile);
    end else begin
      staged.index = out_q.index + BeatIndexW'(1'b1);
      staged.settings = out_q.settings;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (!out_valid_q || out_ready_i) begin
      out_valid_q <= source_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q <= staged;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign may_stall_o = count_q < CountW'(DEPTH);

`ifndef SYNTHESIS
  depth_power_of_two_a :
  assert property (@(posedge clk_i) (DEPTH & (DEPTH - 1)) == 0);

  buffer_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && !pop |-> count_q < CountW'(DEPTH));

  bytes_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> in_i.bytes >= 5'd1 && in_i.bytes <= 5'(Lanes));

  full_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_i.last |-> in_i.bytes == 5'(Lanes));

  first_between_packets_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_i.first |-> !inside_q);

  channel_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_i.first |-> 32'(in_i.meta.channel) < CFG.num_channels);

  profile_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && in_i.first
      |-> 32'(channel_profile_i[in_i.meta.channel[ChannelIndexW-1:0]]) < CFG.num_profiles);

  firsts_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) firsts_q <= count_q);

  beat_index_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && !source.beat.first |-> out_q.index != '1);
`endif

endmodule
