module hfh_ring_pop #(
    parameter  hfh_pkg::hfh_cfg_t CFG   = hfh_pkg::HFH_CFG,
    localparam int unsigned       Rings = CFG.num_rings + 1,
    localparam int unsigned       Lanes = CFG.num_lanes
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [     31:0] ring_size_i   [Rings],
    input logic [     31:0] ring_mask_i   [Rings],
    input logic [     31:0] read_pointer_i[Rings],
    input logic [Rings-1:0] ring_active_i,
    input logic [Rings-1:0] ring_clear_i,
    input logic             quiesce_i,

    input logic                      pop_valid_i,
    input logic [hfh_pkg::RingW-1:0] pop_ring_i,
    input logic                      pop_sop_i,
    input logic [              16:0] pop_bytes_i,

    input logic               pop_flit_valid_i,
    input hfh_pkg::hfh_flit_t pop_flit_i,

    input logic [ 7:0] queue_items_i     [CFG.num_rings][Lanes],
    input logic [16:0] queue_head_bytes_i[CFG.num_rings][Lanes],

    input  logic                      request_valid_i,
    input  hfh_pkg::hfh_flit_t        request_flit_i,
    output logic                      request_ready_o,
    output logic                      request_pending_o,
    output logic               [16:0] request_bytes_o,
    output logic                      request_next_valid_o,
    output logic               [16:0] request_next_bytes_o,

    output logic [Rings-1:0] space_ok_o,
    output logic             hold_o,
    output logic [Rings-1:0] room_o,
    output logic [     31:0] space_return_o[Rings],
    output logic [Rings-1:0] busy_o,

    input logic                      release_valid_i,
    input logic [hfh_pkg::RingW-1:0] release_ring_i,

    output logic                        ctx_valid_o,
    output hfh_ring_pkg::hfh_ring_ctx_t ctx_o,
    output hfh_pkg::hfh_flit_t          ctx_flit_o
);

  import hfh_pkg::*;
  import hfh_ring_pkg::*;

  localparam int unsigned RequestIndex = CFG.num_rings;
  localparam int unsigned LiveW = $clog2(StageBlocks + 1);
  // pops issued before hold_o takes effect bring up to three more record starts or flits
  localparam int unsigned Depth = 4;
  localparam int unsigned FlitDepth = Depth + 1;
  localparam int unsigned TagPointerW = $clog2(Depth);
  localparam int unsigned FlitPointerW = $clog2(FlitDepth);
  localparam int unsigned CountW = $clog2(FlitDepth + 1);
  localparam logic [CountW-1:0] HoldLevel = 1;

  function automatic logic [15:0] payload_bytes(input hfh_kind_e kind, input logic [15:0] length);
    case (kind)
      KIND_GAP, KIND_SNAP_BEGIN:     payload_bytes = 16'd8;
      KIND_HEARTBEAT, KIND_SNAP_END: payload_bytes = 16'd0;
      KIND_SESSION:                  payload_bytes = 16'd10;
      default:                       payload_bytes = length;
    endcase
  endfunction

  function automatic logic crosses(input logic [4:0] word, input logic [3:0] words);
    crosses = (6'(word) + 6'(words)) > 6'd32;
  endfunction

  function automatic logic [TagPointerW-1:0] advance_tag(input logic [TagPointerW-1:0] pointer);
    advance_tag = (32'(pointer) == Depth - 1) ? '0 : pointer + TagPointerW'(1);
  endfunction

  function automatic logic [FlitPointerW-1:0] advance_flit(input logic [FlitPointerW-1:0] pointer);
    advance_flit = (32'(pointer) == FlitDepth - 1) ? '0 : pointer + FlitPointerW'(1);
  endfunction

  typedef struct packed {
    logic [RingW-1:0] ring;
    logic             request;
    logic             sop;
    logic [16:0]      bytes;
  } entry_t;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // request record input
  hfh_flit_t        request_flit_q     [2];
  logic      [16:0] request_bytes_q    [2];
  logic             request_read_q;
  logic             request_write_q;
  logic      [ 1:0] request_count_q;
  logic             request_push;
  logic             request_take;
  logic             request_drop;
  hfh_flit_t        request_head;
  logic             request_head_valid;

  assign request_ready_o = running_q && request_count_q != 2'd2;
  assign request_push = request_valid_i && request_ready_o;
  assign request_head = request_flit_q[request_read_q];
  assign request_head_valid = request_count_q != 2'd0;
  assign request_pending_o = request_head_valid && request_head.sop;
  assign request_bytes_o = request_bytes_q[request_read_q];
  assign request_next_valid_o = request_count_q == 2'd2 && request_flit_q[!request_read_q].sop;
  assign request_next_bytes_o = request_bytes_q[!request_read_q];
  assign request_take = pop_valid_i && pop_ring_i == RingW'(RequestRing);

  // a disabled request ring or a flit without its start leaves flits no pop will take
  assign request_drop = request_head_valid && !request_take &&
      (!ring_active_i[RequestIndex] || !request_head.sop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_read_q  <= 1'b0;
      request_write_q <= 1'b0;
      request_count_q <= '0;
    end else begin
      if (request_push) begin
        request_write_q <= !request_write_q;
      end
      if (request_take || request_drop) begin
        request_read_q <= !request_read_q;
      end
      request_count_q <= request_count_q + 2'(request_push) - 2'(request_take || request_drop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_push) begin
      request_flit_q[request_write_q] <= request_flit_i;
      request_bytes_q[request_write_q] <= record_bytes(
          payload_bytes(request_flit_i.item.kind, request_flit_i.item.length)
      );
    end
  end

  // pop tags, one cycle after the pop
  logic   tag_valid_q;
  entry_t tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
      tag_q       <= '0;
    end else begin
      tag_valid_q   <= pop_valid_i;
      tag_q.ring    <= (pop_ring_i == RingW'(RequestRing)) ? RingW'(RequestIndex) : pop_ring_i;
      tag_q.request <= pop_ring_i == RingW'(RequestRing);
      tag_q.sop     <= pop_sop_i;
      tag_q.bytes   <= pop_bytes_i;
    end
  end

  // tags wait here while the action stage stalls, passed through while empty
  entry_t                   tag_fifo_q  [Depth];
  logic   [TagPointerW-1:0] tag_read_q;
  logic   [TagPointerW-1:0] tag_write_q;
  logic   [     CountW-1:0] tag_count_q;
  logic                     head_valid;
  entry_t                   head;
  logic                     take;
  logic                     tag_push;

  assign head_valid = tag_valid_q || tag_count_q != '0;
  assign head = (tag_count_q != '0) ? tag_fifo_q[tag_read_q] : tag_q;
  assign tag_push = tag_valid_q && !(tag_count_q == '0 && take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_read_q  <= '0;
      tag_write_q <= '0;
      tag_count_q <= '0;
    end else begin
      if (tag_push) begin
        tag_write_q <= advance_tag(tag_write_q);
      end
      if (take && tag_count_q != '0) begin
        tag_read_q <= advance_tag(tag_read_q);
      end
      tag_count_q <= tag_count_q + CountW'(tag_push) - CountW'(take && tag_count_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_push) begin
      tag_fifo_q[tag_write_q] <= tag_q;
    end
  end

  assign hold_o = tag_count_q >= HoldLevel || quiesce_i;

  // flits two cycles after their pop, request flits delayed to match
  hfh_flit_t                    request_late_q      [        2];
  logic                         request_late_valid_q[        2];
  logic                         flit_valid;
  hfh_flit_t                    flit_incoming;
  hfh_flit_t                    flit_fifo_q         [FlitDepth];
  logic      [FlitPointerW-1:0] flit_read_q;
  logic      [FlitPointerW-1:0] flit_write_q;
  logic      [      CountW-1:0] flit_count_q;
  logic                         flit_take;
  logic                         flit_push;
  logic                         discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_late_valid_q[0] <= 1'b0;
      request_late_valid_q[1] <= 1'b0;
    end else begin
      request_late_valid_q[0] <= request_take;
      request_late_valid_q[1] <= request_late_valid_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_take) begin
      request_late_q[0] <= request_head;
    end
    request_late_q[1] <= request_late_q[0];
  end

  assign flit_valid = pop_flit_valid_i || request_late_valid_q[1];
  assign flit_incoming = request_late_valid_q[1] ? request_late_q[1] : pop_flit_i;
  assign ctx_flit_o = (flit_count_q != '0) ? flit_fifo_q[flit_read_q] : flit_incoming;
  // a discarded tag still owns a flit, which leaves in the cycle its context would have
  assign flit_take = (ctx_valid_o && !ctx_o.marker) || discard_q;
  assign flit_push = flit_valid && !(flit_count_q == '0 && flit_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_read_q  <= '0;
      flit_write_q <= '0;
      flit_count_q <= '0;
    end else begin
      if (flit_push) begin
        flit_write_q <= advance_flit(flit_write_q);
      end
      if (flit_take && flit_count_q != '0) begin
        flit_read_q <= advance_flit(flit_read_q);
      end
      flit_count_q <= flit_count_q + CountW'(flit_push) - CountW'(flit_take && flit_count_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (flit_push) begin
      flit_fifo_q[flit_write_q] <= flit_incoming;
    end
  end

  // per-ring allocation table, read and written by the record in the action stage
  logic [          31:0] position_q      [Rings];
  logic [StageSlotW-1:0] slot_q          [Rings];
  logic [     LiveW-1:0] live_q          [Rings];

  // record in progress
  logic [          31:0] flit_position_q;
  logic [          10:0] flits_left_q;
  logic [           3:0] last_words_q;
  logic [          16:0] item_bytes_q;
  logic [          31:0] skip_q;

  // view of the head ring
  logic                  ring_on;
  logic [          31:0] position_now;
  logic [          31:0] size_now;
  logic [          31:0] mask_now;
  logic [StageSlotW-1:0] slot_now;
  logic [     LiveW-1:0] live_now;

  always_comb begin
    ring_on      = 1'b0;
    position_now = '0;
    size_now     = '0;
    mask_now     = '0;
    slot_now     = '0;
    live_now     = '0;
    for (int r = 0; r < Rings; r++) begin
      if (head.ring == RingW'(r)) begin
        ring_on      = ring_active_i[r];
        position_now = position_q[r];
        size_now     = ring_size_i[r];
        mask_now     = ring_mask_i[r];
        slot_now     = slot_q[r];
        live_now     = live_q[r];
      end
    end
  end

  // words and flits of the head record
  logic [10:0] flits_after;
  logic [ 3:0] last_words;
  logic [ 3:0] first_words;
  logic [31:0] tail;
  logic [31:0] lap;
  logic        wrap;

  always_comb begin
    logic [13:0] payload_words;
    logic [13:0] payload_less;
    payload_words = head.bytes[16:3] - 14'd3;
    payload_less  = payload_words - 14'd1;
    if (payload_words == '0) begin
      flits_after = '0;
      last_words  = 4'd3;
    end else begin
      flits_after = payload_less[13:3];
      last_words  = 4'd4 + 4'(payload_less[2:0]);
    end
    first_words = (flits_after == '0) ? last_words : 4'd8;
    tail        = size_now - (position_now & mask_now);
    lap         = position_now + tail;
    wrap        = {15'd0, head.bytes} > tail;
  end

  // action of this cycle
  logic                  action;
  logic                  action_marker;
  logic                  action_eop;
  logic [           3:0] action_words;
  logic [          31:0] action_position;
  logic                  action_enter;
  logic                  action_cross;
  logic [StageSlotW-1:0] action_slot;
  logic [StageSlotW-1:0] slot_next;
  logic [          31:0] position_next;
  logic                  window;
  logic                  discard;

  always_comb begin
    action          = 1'b0;
    action_marker   = 1'b0;
    action_eop      = 1'b0;
    action_words    = '0;
    action_position = position_now;
    action_enter    = 1'b0;
    action_cross    = 1'b0;
    position_next   = position_now;
    take            = 1'b0;
    discard         = 1'b0;

    if (head.sop && wrap) begin
      action_words = 4'd1;
    end else if (head.sop) begin
      action_words = first_words;
    end else begin
      action_position = flit_position_q;
      action_words    = (flits_left_q == 11'd1) ? last_words_q : 4'd8;
    end
    action_enter = action_position[7:0] == 8'd0;
    action_cross = crosses(action_position[7:3], action_words);
    action_slot = action_enter ? slot_now + StageSlotW'(1) : slot_now;
    slot_next = action_cross ? action_slot + StageSlotW'(1) : action_slot;
    window       = {1'b0, live_now} + (LiveW + 1)'(action_enter || action_cross) <=
        (LiveW + 1)'(StageBlocks);

    if (head_valid && !ring_on) begin
      // the ring stopped, and its queues are flushed with it
      take    = 1'b1;
      discard = 1'b1;
    end else if (head_valid && window) begin
      action = 1'b1;
      if (head.sop && wrap) begin
        // wrap marker, the record follows at offset 0 in the next cycle
        action_marker = 1'b1;
        position_next = lap;
      end else if (head.sop) begin
        take          = 1'b1;
        action_eop    = flits_after == '0;
        position_next = position_now + 32'(head.bytes);
      end else begin
        take       = 1'b1;
        action_eop = flits_left_q == 11'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < Rings; r++) begin
        position_q[r] <= '0;
        slot_q[r]     <= '1;
        live_q[r]     <= '0;
      end
      flit_position_q <= '0;
      flits_left_q    <= '0;
      last_words_q    <= '0;
      item_bytes_q    <= '0;
      skip_q          <= '0;
    end else begin
      for (int r = 0; r < Rings; r++) begin
        if (ring_clear_i[r]) begin
          position_q[r] <= '0;
          slot_q[r]     <= '1;
          live_q[r]     <= '0;
        end else begin
          if (action && head.ring == RingW'(r)) begin
            position_q[r] <= position_next;
            slot_q[r]     <= slot_next;
          end
          live_q[r] <= live_q[r]
              + LiveW'(action && (action_enter || action_cross) && head.ring == RingW'(r))
              - LiveW'(release_valid_i && release_ring_i == RingW'(r));
        end
      end

      if (action && action_marker) begin
        skip_q <= tail;
      end else if (take && head.sop) begin
        skip_q <= '0;
      end
      if (action && !action_marker && head.sop) begin
        flit_position_q <= position_now + 32'd64;
        flits_left_q    <= flits_after;
        last_words_q    <= last_words;
        item_bytes_q    <= head.bytes;
      end else if (action && !action_marker) begin
        flit_position_q <= flit_position_q + 32'd64;
        flits_left_q    <= flits_left_q - 11'd1;
      end
    end
  end

  // group context, one cycle after the action
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_o <= 1'b0;
      ctx_o       <= '0;
      discard_q   <= 1'b0;
    end else begin
      ctx_valid_o <= action;
      discard_q   <= take && discard;
      if (action) begin
        ctx_o.marker       <= action_marker;
        ctx_o.request      <= head.request;
        ctx_o.ring         <= head.ring;
        ctx_o.sop          <= head.sop && !action_marker;
        ctx_o.eop          <= action_eop;
        ctx_o.words        <= action_words;
        ctx_o.position     <= action_position;
        ctx_o.end_position <= action_position + {25'd0, action_words, 3'd0};
        ctx_o.slot         <= action_slot;
        ctx_o.straddle     <= action_cross;
        ctx_o.jump         <= lap;
        ctx_o.bytes        <= head.sop ? head.bytes : item_bytes_q;
      end
    end
  end

  // space returned to the credit of hfh_sched, freed by the host or not needed for a wrap
  logic [     31:0] read_q       [Rings];
  logic [Rings-1:0] read_clear_q;

  // read_pointer_i is registered in hfh_ring and lags the ring state by a cycle, so the
  // clear is held one cycle longer to take the pointer the host left at enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < Rings; r++) begin
        read_q[r]         <= '0;
        space_return_o[r] <= '0;
      end
      read_clear_q <= '1;
    end else begin
      read_clear_q <= ring_clear_i;
      for (int r = 0; r < Rings; r++) begin
        logic [31:0] freed;
        logic [31:0] refund;
        freed  = (read_pointer_i[r] - read_q[r]) & ring_mask_i[r] & ~32'd7;
        refund = '0;
        if (take && head.sop && !discard && head.ring == RingW'(r)) begin
          refund = 32'(head.bytes) - 32'd8 - skip_q;
        end
        read_q[r] <= read_q[r] + freed;
        if (ring_clear_i[r]) begin
          read_q[r]         <= read_pointer_i[r] & ~32'd7;
          space_return_o[r] <= '0;
        end else if (read_clear_q[r]) begin
          read_q[r]         <= read_pointer_i[r] & ~32'd7;
          space_return_o[r] <= refund;
        end else begin
          space_return_o[r] <= freed + refund;
        end
      end
    end
  end

  // per-ring status for hfh_sched and the drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_o <= '0;
      busy_o <= '0;
    end else begin
      for (int r = 0; r < Rings; r++) begin
        logic busy;
        busy = (pop_valid_i && ((pop_ring_i == RingW'(RequestRing)) ? r == RequestIndex :
            pop_ring_i == RingW'(r))) || (tag_valid_q && tag_q.ring == RingW'(r)) ||
            (ctx_valid_o && ctx_o.ring == RingW'(r));
        for (int k = 0; k < Depth; k++) begin
          logic [TagPointerW-1:0] slot;
          slot = TagPointerW'((32'(tag_read_q) + k) % Depth);
          if (CountW'(k) < tag_count_q && tag_fifo_q[slot].ring == RingW'(r)) begin
            busy = 1'b1;
          end
        end
        busy_o[r] <= busy;
        room_o[r] <= live_q[r] < LiveW'(StageBlocks);
      end
    end
  end

  hfh_ring_space #(
      .CFG(CFG)
  ) u_space (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ring_size_i       (ring_size_i),
      .ring_mask_i       (ring_mask_i),
      .read_pointer_i    (read_pointer_i),
      .alloc_position_i  (position_q),
      .ring_active_i     (ring_active_i),
      .queue_items_i     (queue_items_i),
      .queue_head_bytes_i(queue_head_bytes_i),
      .request_pending_i (request_pending_o),
      .request_bytes_i   (request_bytes_o),
      .space_ok_o        (space_ok_o)
  );

`ifndef SYNTHESIS
  logic [31:0] record_offset;
  assign record_offset = position_now & mask_now;

  record_inside_ring_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      action && head.sop && !action_marker |->
      33'(record_offset) + 33'(head.bytes) <= 33'(size_now));

  record_bytes_sane_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid && head.sop |-> head.bytes >= 17'(RecordHeaderBytes) && head.bytes[2:0] == 3'd0);

  live_blocks_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_now <= LiveW'(StageBlocks));

  tag_fifo_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tag_push && tag_count_q == CountW'(Depth)) && tag_count_q <= CountW'(Depth));

  flit_fifo_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(flit_push && flit_count_q == CountW'(FlitDepth)) && flit_count_q <= CountW'(FlitDepth));

  flit_present_for_group_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flit_take |-> flit_count_q != '0 || flit_valid);

  discard_without_group_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(discard_q && ctx_valid_o));

  one_flit_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pop_flit_valid_i && request_late_valid_q[1]));

  request_take_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_take |-> request_head_valid && request_head.sop && request_head.eop);

  request_fifo_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_count_q <= 2'd2);

  continuation_follows_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      action && !head.sop |-> flits_left_q != '0);

  two_lanes_a :
  assert property (@(posedge clk_i) Lanes == 2);
`endif

endmodule
