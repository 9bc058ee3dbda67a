module hfh_ring_format #(
    parameter  hfh_pkg::hfh_cfg_t CFG        = hfh_pkg::HFH_CFG,
    localparam int unsigned       GroupWords = 11
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                        ctx_valid_i,
    input hfh_ring_pkg::hfh_ring_ctx_t ctx_i,
    input hfh_pkg::hfh_flit_t          flit_i,

    output logic                          event_valid_o,
    output hfh_ring_pkg::hfh_ring_event_t event_o,

    output logic                                group_valid_o,
    output logic [          hfh_pkg::RingW-1:0] group_ring_o,
    output logic [                         4:0] group_word_o,
    output logic [hfh_ring_pkg::StageSlotW-1:0] group_slot_o,
    output logic [                         3:0] group_words_o,
    output logic [                        63:0] group_data_o [GroupWords],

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

  assign event_valid_o        = ctx_valid_i;
  assign event_o.marker       = ctx_i.marker;
  assign event_o.eop          = ctx_i.eop && !ctx_i.marker;
  assign event_o.ring         = ctx_i.ring;
  assign event_o.position     = ctx_i.position;
  assign event_o.end_position = ctx_i.end_position;
  assign event_o.slot         = ctx_i.slot;
  assign event_o.straddle     = ctx_i.straddle;
  assign event_o.jump         = ctx_i.jump;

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
    flit = flit_i;

    payload = payload_bytes(flit.item.kind, flit.item.length);
    data_kind = !(flit.item.kind inside {KIND_GAP, KIND_SNAP_BEGIN, KIND_HEARTBEAT, KIND_SNAP_END});
    // request records are always urgent
    urgent = flit.urgent || ctx_i.request;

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
    tail_bytes    = ctx_i.sop ? payload[5:0] : tail_bytes_q;
    keep_bytes    = '1;
    if (ctx_i.eop && tail_bytes != 6'd0) begin
      keep_bytes = ~({BeatBytes{1'b1}} << tail_bytes);
    end
    for (int b = 0; b < BeatBytes; b++) begin
      keep_data[8*b+:8] = {8{keep_bytes[b]}};
    end
    for (int w = 0; w < 8; w++) begin
      payload_word[w] = flit.data[64*w+:64] & keep_data[64*w+:64];
    end
    if (ctx_i.sop && !data_kind) begin
      payload_word[0] = flit.item.position_last;
    end

    if (ctx_i.marker) begin
      for (int i = 0; i < GroupWords; i++) begin
        words[i] = '0;
      end
      words[0] = marker;
    end else begin
      words[0] = ctx_i.sop ? header : carry_q[0];
      words[1] = ctx_i.sop ? flit.item.timestamp : carry_q[1];
      words[2] = ctx_i.sop ? flit.item.position : carry_q[2];
      for (int w = 0; w < 8; w++) begin
        words[3+w] = payload_word[w];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_bytes_q <= '0;
      urgent_q     <= 1'b0;
    end else if (ctx_valid_i && !ctx_i.marker && ctx_i.sop) begin
      tail_bytes_q <= payload[5:0];
      urgent_q     <= urgent;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_valid_i && !ctx_i.marker) begin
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
      group_valid_o  <= ctx_valid_i;
      record_valid_o <= ctx_valid_i && ctx_i.eop && !ctx_i.marker;
      if (ctx_valid_i) begin
        group_ring_o    <= ctx_i.ring;
        group_word_o    <= ctx_i.position[7:3];
        group_slot_o    <= ctx_i.slot;
        group_words_o   <= ctx_i.words;
        record_ring_o   <= ctx_i.ring;
        record_end_o    <= ctx_i.end_position;
        record_urgent_o <= ctx_i.sop ? urgent : urgent_q;
        record_bytes_o  <= ctx_i.bytes;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_valid_i) begin
      group_data_o <= words;
    end
  end

`ifndef SYNTHESIS
  flit_framing_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_i && !ctx_i.marker |-> flit.sop == ctx_i.sop && flit.eop == ctx_i.eop);

  record_bytes_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_i && !ctx_i.marker && ctx_i.sop |-> record_bytes(
      payload
  ) == ctx_i.bytes);

  group_words_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_i |-> ctx_i.words != 4'd0 && 32'(ctx_i.words) <= GroupWords);

  ring_index_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_i |-> 32'(ctx_i.ring) <= CFG.num_rings);
`endif

endmodule
