module hfh_ring_format #(
    parameter  hfh_pkg::hfh_cfg_t CFG        = hfh_pkg::HFH_CFG,
    localparam int unsigned       GroupWords = 11
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                                    ctx_valid_i,
    input logic                                    ctx_marker_i,
    input logic                                    ctx_request_i,
    input logic               [hfh_pkg::RingW-1:0] ctx_ring_i,
    input logic                                    ctx_sop_i,
    input logic                                    ctx_eop_i,
    input logic               [               3:0] ctx_words_i,
    input logic               [              31:0] ctx_position_i,
    input logic               [               1:0] ctx_slot_i,
    input logic                                    ctx_cross_i,
    input logic               [              31:0] ctx_jump_i,
    input logic               [              16:0] ctx_bytes_i,
    input hfh_pkg::hfh_flit_t                      ctx_flit_i,

    input logic               pop_flit_valid_i,
    input hfh_pkg::hfh_flit_t pop_flit_i,

    output logic                      event_valid_o,
    output logic                      event_marker_o,
    output logic                      event_eop_o,
    output logic [hfh_pkg::RingW-1:0] event_ring_o,
    output logic [              31:0] event_position_o,
    output logic [              31:0] event_end_o,
    output logic [               1:0] event_slot_o,
    output logic                      event_cross_o,
    output logic [              31:0] event_jump_o,

    output logic                      group_valid_o,
    output logic [hfh_pkg::RingW-1:0] group_ring_o,
    output logic [               4:0] group_word_o,
    output logic [               1:0] group_slot_o,
    output logic [               3:0] group_words_o,
    output logic [              63:0] group_data_o [GroupWords],

    output logic                      record_valid_o,
    output logic [hfh_pkg::RingW-1:0] record_ring_o,
    output logic [              31:0] record_end_o,
    output logic                      record_urgent_o,
    output logic [              16:0] record_bytes_o
);

  import hfh_pkg::*;

  function automatic logic [15:0] payload_bytes(input hfh_kind_e kind, input logic [15:0] length);
    case (kind)
      KIND_GAP, KIND_SNAP_BEGIN:     payload_bytes = 16'd8;
      KIND_HEARTBEAT, KIND_SNAP_END: payload_bytes = 16'd0;
      KIND_SESSION:                  payload_bytes = 16'd10;
      default:                       payload_bytes = length;
    endcase
  endfunction

  // context meets its flit two cycles after the pop
  logic                  align_valid_q;
  logic                  align_marker_q;
  logic                  align_request_q;
  logic      [RingW-1:0] align_ring_q;
  logic                  align_sop_q;
  logic                  align_eop_q;
  logic      [      3:0] align_words_q;
  logic      [     31:0] align_position_q;
  logic      [     31:0] align_end_q;
  logic      [      1:0] align_slot_q;
  logic                  align_cross_q;
  logic      [     31:0] align_jump_q;
  logic      [     16:0] align_bytes_q;
  hfh_flit_t             align_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q    <= 1'b0;
      align_marker_q   <= 1'b0;
      align_request_q  <= 1'b0;
      align_ring_q     <= '0;
      align_sop_q      <= 1'b0;
      align_eop_q      <= 1'b0;
      align_words_q    <= '0;
      align_position_q <= '0;
      align_end_q      <= '0;
      align_slot_q     <= '0;
      align_cross_q    <= 1'b0;
      align_jump_q     <= '0;
      align_bytes_q    <= '0;
    end else begin
      align_valid_q <= ctx_valid_i;
      if (ctx_valid_i) begin
        align_marker_q   <= ctx_marker_i;
        align_request_q  <= ctx_request_i;
        align_ring_q     <= ctx_ring_i;
        align_sop_q      <= ctx_sop_i;
        align_eop_q      <= ctx_eop_i;
        align_words_q    <= ctx_words_i;
        align_position_q <= ctx_position_i;
        align_end_q      <= ctx_position_i + {25'd0, ctx_words_i, 3'd0};
        align_slot_q     <= ctx_slot_i;
        align_cross_q    <= ctx_cross_i;
        align_jump_q     <= ctx_jump_i;
        align_bytes_q    <= ctx_bytes_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_valid_i && ctx_request_i) begin
      align_flit_q <= ctx_flit_i;
    end
  end

  assign event_valid_o    = align_valid_q;
  assign event_marker_o   = align_marker_q;
  assign event_eop_o      = align_eop_q && !align_marker_q;
  assign event_ring_o     = align_ring_q;
  assign event_position_o = align_position_q;
  assign event_end_o      = align_end_q;
  assign event_slot_o     = align_slot_q;
  assign event_cross_o    = align_cross_q;
  assign event_jump_o     = align_jump_q;

  // record words
  hfh_flit_t                          flit;

  logic               [         15:0] payload;
  logic                               data_kind;
  logic                               framed;
  logic                               urgent;
  hfh_record_header_t                 header;
  hfh_record_header_t                 marker;
  logic               [          5:0] tail_bytes;
  logic               [BeatBytes-1:0] keep_bytes;
  logic               [    BeatW-1:0] keep_data;
  logic               [         63:0] payload_word [         8];
  logic               [         63:0] words        [GroupWords];

  logic               [         63:0] carry_q      [         3];
  logic               [          5:0] tail_bytes_q;
  logic                               urgent_q;

  always_comb begin
    flit = align_request_q ? align_flit_q : pop_flit_i;

    payload = payload_bytes(flit.item.kind, flit.item.length);
    data_kind = !(flit.item.kind inside {KIND_GAP, KIND_SNAP_BEGIN, KIND_HEARTBEAT, KIND_SNAP_END});
    // request records are always urgent
    urgent = flit.urgent || align_request_q;

    header = '0;
    header.length = 16'(RecordHeaderBytes) + payload;
    header.kind = flit.item.kind;
    header.line = {2'b00, flit.item.line};
    if (flit.item.kind inside {KIND_GAP, KIND_SESSION, KIND_REQUEST}) begin
      header.line = {2'b00, LINE_BLOCK};
    end
    header.flags[FlagUrgent] = urgent;
    header.flags[FlagPacketMode] = flit.item.packet_mode;
    header.flags[FlagDeliveryDrop] = flit.item.delivery_drop;
    framed = flit.item.kind inside {KIND_MESSAGE, KIND_SNAP_MESSAGE, KIND_HEARTBEAT};
    header.flags[FlagFirstInPacket] = framed && flit.item.first_in_packet;
    header.flags[FlagLastInPacket] = framed && flit.item.last_in_packet;
    header.channel = 8'(flit.item.channel);
    header.epoch = flit.item.epoch;
    if (flit.item.kind inside {KIND_MESSAGE, KIND_SNAP_MESSAGE}) begin
      header.index = flit.item.index;
    end

    marker        = '0;
    marker.length = 16'd8;
    marker.kind   = KIND_WRAP;

    // zero the bytes past the payload in the last beat
    tail_bytes    = align_sop_q ? payload[5:0] : tail_bytes_q;
    keep_bytes    = '1;
    if (align_eop_q && tail_bytes != 6'd0) begin
      keep_bytes = ~({BeatBytes{1'b1}} << tail_bytes);
    end
    for (int b = 0; b < BeatBytes; b++) begin
      keep_data[8*b+:8] = {8{keep_bytes[b]}};
    end
    for (int w = 0; w < 8; w++) begin
      payload_word[w] = flit.data[64*w+:64] & keep_data[64*w+:64];
    end
    if (align_sop_q && !data_kind) begin
      payload_word[0] = flit.item.position_last;
    end

    if (align_marker_q) begin
      for (int i = 0; i < GroupWords; i++) begin
        words[i] = '0;
      end
      words[0] = marker;
    end else begin
      words[0] = align_sop_q ? header : carry_q[0];
      words[1] = align_sop_q ? flit.item.timestamp : carry_q[1];
      words[2] = align_sop_q ? flit.item.position : carry_q[2];
      for (int w = 0; w < 8; w++) begin
        words[3+w] = payload_word[w];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_bytes_q <= '0;
      urgent_q     <= 1'b0;
    end else if (align_valid_q && !align_marker_q && align_sop_q) begin
      tail_bytes_q <= payload[5:0];
      urgent_q     <= urgent;
    end
  end

  always_ff @(posedge clk_i) begin
    if (align_valid_q && !align_marker_q) begin
      for (int w = 0; w < 3; w++) begin
        carry_q[w] <= payload_word[5+w];
      end
    end
  end

  // formatted group and record report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_o   <= 1'b0;
      group_ring_o    <= '0;
      group_word_o    <= '0;
      group_slot_o    <= '0;
      group_words_o   <= '0;
      record_valid_o  <= 1'b0;
      record_ring_o   <= '0;
      record_end_o    <= '0;
      record_urgent_o <= 1'b0;
      record_bytes_o  <= '0;
    end else begin
      group_valid_o  <= align_valid_q;
      record_valid_o <= align_valid_q && align_eop_q && !align_marker_q;
      if (align_valid_q) begin
        group_ring_o    <= align_ring_q;
        group_word_o    <= align_position_q[7:3];
        group_slot_o    <= align_slot_q;
        group_words_o   <= align_words_q;
        record_ring_o   <= align_ring_q;
        record_end_o    <= align_end_q;
        record_urgent_o <= align_sop_q ? urgent : urgent_q;
        record_bytes_o  <= align_bytes_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (align_valid_q) begin
      group_data_o <= words;
    end
  end

`ifndef SYNTHESIS
  logic queue_flit_due;
  assign queue_flit_due = align_valid_q && !align_marker_q && !align_request_q;

  flit_arrives_when_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_flit_due |-> pop_flit_valid_i);

  flit_only_when_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_flit_valid_i |-> queue_flit_due);

  flit_framing_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_valid_q && !align_marker_q |-> flit.sop == align_sop_q && flit.eop == align_eop_q);

  record_bytes_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_valid_q && !align_marker_q && align_sop_q |-> record_bytes(
      payload
  ) == align_bytes_q);

  group_words_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_i |-> ctx_words_i != 4'd0 && 32'(ctx_words_i) <= GroupWords);

  ring_index_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_i |-> 32'(ctx_ring_i) <= CFG.num_rings);
`endif

endmodule
