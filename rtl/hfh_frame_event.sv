module hfh_frame_event
  import hfh_frame_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  event_valid_i,
    input  split_event_t          event_i,
    // the payload length is not needed once the last beat marks the end
    /* verilator lint_off UNUSEDSIGNAL */
    input  packet_info_t          packet_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  beat_write_i [2],
    input  logic                  beat_room_i  [2],
    input  logic                  desc_room_i  [2],
    output logic                  beat_enable_o,
    output logic                  push_o,
    output hfh_pkg::hfh_message_t descriptor_o,
    output logic                  commit_o,
    output logic                  rollback_o,
    output logic                  drop_valid_o,
    output hfh_pkg::hfh_drop_e    drop_reason_o
);

  logic                                        live;
  logic                                        failure;
  logic                                        heartbeat;
  logic                                        complete;
  logic                                        beat_full;
  logic                                        desc_full;
  logic                                        overrun;
  logic                                        message;
  logic                                        abort;
  logic                                        discard_q;
  logic               [hfh_pkg::PositionW-1:0] mask;
  logic               [hfh_pkg::PositionW-1:0] position;
  hfh_pkg::hfh_drop_e                          reason;

  // events of a packet cut short by a full queue are ignored up to its last beat
  assign live = event_valid_i && !discard_q;
  assign failure = live && event_i.close
      && (event_i.outcome inside {CLOSE_SPLIT, CLOSE_COUNT, CLOSE_OVERRUN, CLOSE_ERROR});
  assign heartbeat = live && event_i.close && (event_i.outcome == CLOSE_HEARTBEAT);
  assign complete = live && event_i.release_message;

  // queue space
  assign beat_full = (beat_write_i[0] && !beat_room_i[0]) || (beat_write_i[1] && !beat_room_i[1]);

  // A message that is not the last of its packet leaves one descriptor entry free, because an
  // aborted descriptor may have to follow it.
  assign desc_full = complete ? !(event_i.last_in_packet ? desc_room_i[0] : desc_room_i[1])
                             : heartbeat && !desc_room_i[0];

  // a framing error found in the same beat keeps its own reason
  assign overrun = live && !failure && (beat_full || desc_full);
  assign message = complete && !overrun;
  assign abort = (failure || overrun) && event_i.aborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
    end else if (event_valid_i) begin
      discard_q <= (discard_q || overrun) && !event_i.close;
    end
  end

  // flit bound on the first descriptor of a packet, saturating
  localparam int unsigned BoundW = PosW + 1;
  localparam logic [BoundW-1:0] FlitsMax = (1 << hfh_pkg::PacketFlitsW) - 1;

  logic [BoundW-1:0] flit_bound;
  logic [hfh_pkg::PacketFlitsW-1:0] packet_flits;

  assign flit_bound = BoundW'(packet_i.payload_flits) + BoundW'(packet_i.message_bound);
  assign packet_flits = (flit_bound > FlitsMax) ? FlitsMax[hfh_pkg::PacketFlitsW-1:0]
                                                : flit_bound[hfh_pkg::PacketFlitsW-1:0];

  // positions wrap at the width of the sequence field
  always_comb begin
    for (int unsigned k = 0; k < SequenceBytes; k++) begin
      mask[8*k+:8] = (4'(k) < packet_i.sequence_bytes) ? 8'hff : 8'h00;
    end
  end

  assign position = (packet_i.packet_mode ? packet_i.sequence_number
                                          : packet_i.sequence_number + hfh_pkg::PositionW'(event_i.index)) & mask;

  always_comb begin
    case (event_i.outcome)
      CLOSE_COUNT:                                           reason = hfh_pkg::DROP_FRAME_COUNT;
      CLOSE_OVERRUN:                                         reason = hfh_pkg::DROP_OVERRUN;
      CLOSE_DONE, CLOSE_HEARTBEAT, CLOSE_SPLIT, CLOSE_ERROR: reason = hfh_pkg::DROP_FRAME_SPLIT;
      default:                                               reason = hfh_pkg::DROP_FRAME_SPLIT;
    endcase
  end

  assign push_o = message || (heartbeat && !overrun) || abort;
  assign commit_o = message;
  assign rollback_o = failure || overrun;
  assign beat_enable_o = live && !overrun;

  always_comb begin
    descriptor_o = '0;
    descriptor_o.kind = message ? hfh_pkg::KIND_MESSAGE
                      : heartbeat ? hfh_pkg::KIND_HEARTBEAT : hfh_pkg::KIND_NONE;
    descriptor_o.channel = packet_i.meta.channel;
    descriptor_o.line = packet_i.meta.line;
    descriptor_o.port = packet_i.meta.port;
    descriptor_o.position = position;
    descriptor_o.index = event_i.index;
    descriptor_o.timestamp = packet_i.meta.timestamp;
    descriptor_o.length = message
                        ? event_i.last_byte - event_i.first_byte + hfh_pkg::LengthW'(1'b1) : '0;
    descriptor_o.stamp = event_i.stamp;
    descriptor_o.packet_mode = packet_i.packet_mode;
    descriptor_o.first_in_packet = message ? event_i.first_in_packet : heartbeat;
    descriptor_o.last_in_packet = message ? event_i.last_in_packet : heartbeat;
    descriptor_o.aborted = abort;
    descriptor_o.session = packet_i.session;
    descriptor_o.request_context = packet_i.meta.request_context;
    descriptor_o.generation = packet_i.meta.generation;
    descriptor_o.packet_flits = descriptor_o.first_in_packet ? packet_flits : '0;
  end

  // one drop pulse per failed packet
  logic               drop_valid_q;
  hfh_pkg::hfh_drop_e drop_reason_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q  <= 1'b0;
      drop_reason_q <= hfh_pkg::DROP_FRAME_SPLIT;
    end else begin
      // ingress counts a packet that ends with an error on its last beat
      drop_valid_q <= (failure && (event_i.outcome != CLOSE_ERROR)) || overrun;
      if (failure || overrun) begin
        drop_reason_q <= overrun ? hfh_pkg::DROP_OVERRUN : reason;
      end
    end
  end

  assign drop_valid_o  = drop_valid_q;
  assign drop_reason_o = drop_reason_q;

`ifndef SYNTHESIS
  single_push_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) message |-> !heartbeat && !abort);

  commit_or_rollback_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_o && rollback_o));

  abort_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort |-> desc_room_i[0]);

  discard_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i && discard_q |-> !push_o && !commit_o && !rollback_o && !beat_enable_o);
`endif

endmodule
