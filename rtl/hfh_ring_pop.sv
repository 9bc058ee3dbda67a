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

    input logic [      4:0] size_log2_i   [Rings],
    input logic [     31:0] read_pointer_i[Rings],
    input logic [Rings-1:0] ring_active_i,
    input logic [Rings-1:0] ring_clear_i,
    input logic             quiesce_i,

    input  logic                      grant_valid_i,
    input  logic [hfh_pkg::RingW-1:0] grant_ring_i,
    input  logic                      grant_urgent_i,
    input  logic [              16:0] grant_budget_i,
    output logic                      grant_ready_o,

    output logic                      served_valid_o,
    output logic [hfh_pkg::RingW-1:0] served_ring_o,
    output logic [              16:0] served_bytes_o,
    output logic                      served_urgent_o,

    input logic [ 7:0] queue_items_i     [CFG.num_rings][Lanes],
    input logic [16:0] queue_head_bytes_i[CFG.num_rings][Lanes],

    input  logic               request_valid_i,
    input  hfh_pkg::hfh_flit_t request_flit_i,
    output logic               request_ready_o,
    output logic               request_pending_o,

    output logic                      pop_valid_o,
    output logic [hfh_pkg::RingW-1:0] pop_ring_o,
    output logic                      pop_lane_o,

    output logic [Rings-1:0] space_ok_o,

    input logic                      release_valid_i,
    input logic [hfh_pkg::RingW-1:0] release_ring_i,

    output logic                      granted_o,
    output logic [hfh_pkg::RingW-1:0] granted_ring_o,

    output logic                                    ctx_valid_o,
    output logic                                    ctx_marker_o,
    output logic                                    ctx_request_o,
    output logic               [hfh_pkg::RingW-1:0] ctx_ring_o,
    output logic                                    ctx_sop_o,
    output logic                                    ctx_eop_o,
    output logic               [               3:0] ctx_words_o,
    output logic               [              31:0] ctx_position_o,
    output logic               [               1:0] ctx_slot_o,
    output logic                                    ctx_cross_o,
    output logic               [              31:0] ctx_jump_o,
    output logic               [              16:0] ctx_bytes_o,
    output hfh_pkg::hfh_flit_t                      ctx_flit_o
);

  import hfh_pkg::*;

  localparam int unsigned RequestIndex = CFG.num_rings;
  localparam int unsigned LiveBlocks = 4;
  // the background free space trails an alloc position by two register stages
  localparam int unsigned Settle = 2;

  typedef enum logic [2:0] {
    PopIdle,
    PopSettle,
    PopRun,
    PopFlits,
    PopDone
  } pop_state_e;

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

  // ring geometry
  logic [31:0] ring_size[Rings];

  always_comb begin
    for (int r = 0; r < Rings; r++) begin
      ring_size[r] = 32'd1 << size_log2_i[r];
    end
  end

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // request record input
  hfh_flit_t              request_flit_q     [2];
  logic       [     16:0] request_bytes_q    [2];
  logic                   request_read_q;
  logic                   request_write_q;
  logic       [      1:0] request_count_q;
  logic                   request_push;
  logic                   request_take;
  logic                   request_drop;
  hfh_flit_t              request_head;
  logic       [     16:0] request_head_bytes;
  logic                   request_head_valid;

  pop_state_e             state_q;
  pop_state_e             state_d;
  logic       [RingW-1:0] ring_q;
  logic       [RingW-1:0] ring_d;

  assign request_ready_o = running_q && request_count_q != 2'd2;
  assign request_push = request_valid_i && request_ready_o;
  assign request_head = request_flit_q[request_read_q];
  assign request_head_bytes = request_bytes_q[request_read_q];
  assign request_head_valid = request_count_q != 2'd0;
  assign request_pending_o = request_head_valid && request_head.sop;

  // a disabled request ring or a cut item leaves flits that no grant will take
  assign request_drop = request_head_valid && (!ring_active_i[RequestIndex] ||
      (!request_head.sop && !(state_q == PopFlits && ring_q == RingW'(RequestIndex))));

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

  // per-ring allocation state
  logic        [     31:0] alloc_position_q  [Rings];
  logic        [      1:0] alloc_slot_q      [Rings];
  logic        [      2:0] live_q            [Rings];
  logic        [Rings-1:0] alloc_locked_q;
  logic        [Rings-1:0] alloc_lock_lane_q;

  // background free space of every ring
  logic        [     31:0] space_tail        [Rings];
  logic        [     31:0] space_lap         [Rings];
  logic signed [     32:0] space_free        [Rings];
  logic signed [     32:0] space_wrap_free   [Rings];

  hfh_ring_space #(
      .CFG(CFG)
  ) u_space (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .size_log2_i       (size_log2_i),
      .read_pointer_i    (read_pointer_i),
      .alloc_position_i  (alloc_position_q),
      .ring_active_i     (ring_active_i),
      .queue_items_i     (queue_items_i),
      .queue_head_bytes_i(queue_head_bytes_i),
      .request_pending_i (request_pending_o),
      .request_bytes_i   (request_head_bytes),
      .tail_o            (space_tail),
      .lap_o             (space_lap),
      .free_o            (space_free),
      .wrap_free_o       (space_wrap_free),
      .space_ok_o        (space_ok_o)
  );

  // rings whose background values are not yet fresh
  logic [Rings-1:0] recent_q[Settle];
  logic [Rings-1:0] settled;
  logic             action;

  always_comb begin
    settled = '1;
    for (int k = 0; k < Settle; k++) begin
      settled = settled & ~recent_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Settle; k++) begin
        recent_q[k] <= '1;
      end
    end else begin
      for (int r = 0; r < Rings; r++) begin
        recent_q[0][r] <= ring_clear_i[r] || (action && ring_q == RingW'(r));
      end
      for (int k = 1; k < Settle; k++) begin
        recent_q[k] <= recent_q[k-1];
      end
    end
  end

  // grant state
  logic                    urgent_q;
  logic                    urgent_d;
  logic        [     16:0] budget_q;
  logic        [     16:0] budget_d;
  logic        [     16:0] served_q;
  logic        [     16:0] served_d;
  logic        [     31:0] position_q;
  logic        [     31:0] position_d;
  logic        [     31:0] lap_q;
  logic        [     31:0] lap_d;
  logic        [     31:0] tail_q;
  logic        [     31:0] tail_d;
  logic signed [     32:0] free_q;
  logic signed [     32:0] free_d;
  logic signed [     32:0] wrap_free_q;
  logic signed [     32:0] wrap_free_d;
  logic        [      1:0] slot_q;
  logic        [      1:0] slot_d;
  logic                    locked_q;
  logic                    locked_d;
  logic                    lock_lane_q;
  logic                    lock_lane_d;
  logic                    turn_q;
  logic                    turn_d;
  logic                    lane_q;
  logic                    lane_d;
  logic        [     31:0] flit_position_q;
  logic        [     31:0] flit_position_d;
  logic        [     10:0] flits_left_q;
  logic        [     10:0] flits_left_d;
  logic        [      3:0] last_words_q;
  logic        [      3:0] last_words_d;
  logic        [     16:0] item_bytes_q;
  logic        [     16:0] item_bytes_d;

  // views of the granted ring
  logic        [RingW-1:0] grant_index;
  logic                    grant_active;
  logic                    grant_settled;
  logic        [RingW-1:0] load_index;
  logic                    ring_active;
  logic                    ring_settled;
  logic        [     31:0] size_now;
  logic        [      2:0] live_now;
  logic        [Lanes-1:0] head_valid;
  logic        [     16:0] head_bytes      [Lanes];
  logic        [     10:0] flits_after     [Lanes];
  logic        [      3:0] last_words      [Lanes];
  logic        [      3:0] first_words     [Lanes];

  always_comb begin
    grant_index = grant_ring_i;
    if (grant_ring_i == RingW'(RequestRing)) begin
      grant_index = RingW'(RequestIndex);
    end
    grant_active  = 1'b0;
    grant_settled = 1'b0;
    ring_active   = 1'b0;
    ring_settled  = 1'b0;
    size_now      = '0;
    live_now      = '0;
    for (int r = 0; r < Rings; r++) begin
      if (grant_index == RingW'(r)) begin
        grant_active  = ring_active_i[r];
        grant_settled = settled[r];
      end
      if (ring_q == RingW'(r)) begin
        ring_active  = ring_active_i[r];
        ring_settled = settled[r];
        size_now     = ring_size[r];
        live_now     = live_q[r];
      end
    end
  end

  always_comb begin
    head_valid = '0;
    for (int l = 0; l < Lanes; l++) begin
      head_bytes[l] = '0;
    end
    if (ring_q == RingW'(RequestIndex)) begin
      head_valid[0] = request_head_valid && request_head.sop;
      head_bytes[0] = request_head_bytes;
    end else begin
      for (int r = 0; r < CFG.num_rings; r++) begin
        if (ring_q == RingW'(r)) begin
          for (int l = 0; l < Lanes; l++) begin
            head_valid[l] = queue_items_i[r][l] != 8'd0;
            head_bytes[l] = queue_head_bytes_i[r][l];
          end
        end
      end
    end
  end

  // flits and group words of each head item
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [13:0] payload_words;
      logic [13:0] payload_less;
      payload_words = head_bytes[l][16:3] - 14'd3;
      payload_less  = payload_words - 14'd1;
      if (payload_words == '0) begin
        flits_after[l] = '0;
        last_words[l]  = 4'd3;
      end else begin
        flits_after[l] = payload_less[13:3];
        last_words[l]  = 4'd4 + 4'(payload_less[2:0]);
      end
      first_words[l] = (flits_after[l] == '0) ? last_words[l] : 4'd8;
    end
  end

  // action of this cycle
  logic             action_marker;
  logic             action_queue;
  logic             action_sop;
  logic             action_eop;
  logic             action_lane;
  logic [      3:0] action_words;
  logic [     31:0] action_position;
  logic [     16:0] action_bytes;
  logic [      1:0] action_slot;
  logic             action_enter;
  logic             action_cross;

  logic [Lanes-1:0] wrap;
  logic [Lanes-1:0] usable;
  logic [Lanes-1:0] window;
  logic [Lanes-1:0] go;
  logic             pick;

  always_comb begin
    state_d         = state_q;
    ring_d          = ring_q;
    urgent_d        = urgent_q;
    budget_d        = budget_q;
    served_d        = served_q;
    position_d      = position_q;
    lap_d           = lap_q;
    tail_d          = tail_q;
    free_d          = free_q;
    wrap_free_d     = wrap_free_q;
    slot_d          = slot_q;
    locked_d        = locked_q;
    lock_lane_d     = lock_lane_q;
    turn_d          = turn_q;
    lane_d          = lane_q;
    flit_position_d = flit_position_q;
    flits_left_d    = flits_left_q;
    last_words_d    = last_words_q;
    item_bytes_d    = item_bytes_q;
    load_index      = ring_q;

    action          = 1'b0;
    action_marker   = 1'b0;
    action_queue    = 1'b0;
    action_sop      = 1'b0;
    action_eop      = 1'b0;
    action_lane     = 1'b0;
    action_words    = '0;
    action_position = '0;
    action_bytes    = '0;
    action_enter    = 1'b0;
    action_cross    = 1'b0;
    action_slot     = slot_q;

    wrap            = '0;
    usable          = '0;
    window          = '0;
    go              = '0;
    pick            = turn_q;

    case (state_q)
      PopIdle: begin
        if (grant_valid_i && grant_ready_o) begin
          ring_d     = grant_index;
          urgent_d   = grant_urgent_i;
          budget_d   = grant_budget_i;
          served_d   = '0;
          load_index = grant_index;
          if (!grant_active) begin
            state_d = PopDone;
          end else if (grant_settled) begin
            state_d = PopRun;
          end else begin
            state_d = PopSettle;
          end
        end
      end

      PopSettle: begin
        if (!ring_active) begin
          state_d = PopDone;
        end else if (ring_settled) begin
          state_d = PopRun;
        end
      end

      PopRun: begin
        for (int l = 0; l < Lanes; l++) begin
          wrap[l] = {15'd0, head_bytes[l]} > tail_q;
          // after a wrap marker only the record that needed it may follow
          usable[l] = head_valid[l] && head_bytes[l] <= budget_q &&
              (!locked_q || lock_lane_q == 1'(l)) &&
              (wrap[l] ? wrap_free_q >= 33'sd0 : free_q >= $signed({16'd0, head_bytes[l]}));
          if (wrap[l]) begin
            window[l] = {1'b0, live_now} + 4'(position_q[7:0] == 8'd0) <= 4'(LiveBlocks);
          end else begin
            window[l] = {1'b0, live_now} + 4'(position_q[7:0] == 8'd0 || crosses(
                                              position_q[7:3], first_words[l])) <= 4'(LiveBlocks);
          end
        end
        go = usable & window;

        if (go[turn_q]) begin
          pick = turn_q;
        end else begin
          pick = !turn_q;
        end

        if (!ring_active) begin
          state_d = PopDone;
        end else if (go[pick] && wrap[pick]) begin
          // wrap marker, the record follows at offset 0 once it fits
          action          = 1'b1;
          action_marker   = 1'b1;
          action_words    = 4'd1;
          action_position = position_q;
          action_enter    = position_q[7:0] == 8'd0;
          action_slot     = action_enter ? slot_q + 2'd1 : slot_q;
          slot_d          = action_slot;
          locked_d        = 1'b1;
          lock_lane_d     = pick;
          position_d      = lap_q;
          tail_d          = size_now;
          free_d          = wrap_free_q;
          wrap_free_d     = wrap_free_q - $signed({1'b0, size_now});
          lap_d           = lap_q + size_now;
        end else if (go[pick]) begin
          action          = 1'b1;
          action_queue    = ring_q != RingW'(RequestIndex);
          action_sop      = 1'b1;
          action_eop      = flits_after[pick] == '0;
          action_lane     = pick;
          action_words    = first_words[pick];
          action_position = position_q;
          action_bytes    = head_bytes[pick];
          action_enter    = position_q[7:0] == 8'd0;
          action_cross    = crosses(position_q[7:3], first_words[pick]);
          action_slot     = action_enter ? slot_q + 2'd1 : slot_q;
          slot_d          = action_cross ? action_slot + 2'd1 : action_slot;

          position_d      = position_q + 32'(head_bytes[pick]);
          free_d          = free_q - $signed({16'd0, head_bytes[pick]});
          if (tail_q == 32'(head_bytes[pick])) begin
            tail_d      = size_now;
            lap_d       = lap_q + size_now;
            wrap_free_d = wrap_free_q - $signed({1'b0, size_now});
          end else begin
            tail_d = tail_q - 32'(head_bytes[pick]);
          end
          budget_d = budget_q - head_bytes[pick];
          served_d = served_q + head_bytes[pick];
          turn_d   = !pick;
          locked_d = 1'b0;

          if (flits_after[pick] != '0) begin
            state_d         = PopFlits;
            lane_d          = pick;
            flit_position_d = position_q + 32'd64;
            flits_left_d    = flits_after[pick];
            last_words_d    = last_words[pick];
            item_bytes_d    = head_bytes[pick];
          end
        end else if (!(|(usable & ~window))) begin
          state_d = PopDone;
        end
      end

      PopFlits: begin
        action_words    = (flits_left_q == 11'd1) ? last_words_q : 4'd8;
        action_position = flit_position_q;
        action_enter    = flit_position_q[7:0] == 8'd0;
        action_cross    = crosses(flit_position_q[7:3], action_words);
        action_slot     = action_enter ? slot_q + 2'd1 : slot_q;
        if (!ring_active) begin
          // the ring is stopping and its queues are flushed with it
          state_d = PopDone;
        end else if ((ring_q != RingW'(RequestIndex) || request_head_valid) &&
                     {1'b0, live_now} + 4'(action_enter || action_cross) <= 4'(LiveBlocks)) begin
          action          = 1'b1;
          action_queue    = ring_q != RingW'(RequestIndex);
          action_eop      = flits_left_q == 11'd1;
          action_lane     = lane_q;
          action_bytes    = item_bytes_q;
          slot_d          = action_cross ? action_slot + 2'd1 : action_slot;
          flit_position_d = flit_position_q + 32'd64;
          flits_left_d    = flits_left_q - 11'd1;
          if (flits_left_q == 11'd1) begin
            state_d = PopRun;
          end
        end
      end

      PopDone: begin
        state_d = PopIdle;
      end

      default: begin
        state_d = PopIdle;
      end
    endcase

    // local copies of the granted ring
    if (state_d == PopRun && (state_q == PopIdle || state_q == PopSettle)) begin
      for (int r = 0; r < Rings; r++) begin
        if (load_index == RingW'(r)) begin
          position_d  = alloc_position_q[r];
          slot_d      = alloc_slot_q[r];
          locked_d    = alloc_locked_q[r];
          lock_lane_d = alloc_lock_lane_q[r];
          tail_d      = space_tail[r];
          lap_d       = space_lap[r];
          free_d      = space_free[r];
          wrap_free_d = space_wrap_free[r];
        end
      end
    end
  end

  assign grant_ready_o = running_q && state_q == PopIdle && !quiesce_i;
  assign request_take  = action && !action_marker && ring_q == RingW'(RequestIndex);

  assign pop_valid_o   = action && action_queue;
  assign pop_ring_o    = ring_q;
  assign pop_lane_o    = action_lane;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= PopIdle;
      ring_q          <= '0;
      urgent_q        <= 1'b0;
      budget_q        <= '0;
      served_q        <= '0;
      position_q      <= '0;
      lap_q           <= '0;
      tail_q          <= '0;
      free_q          <= '0;
      wrap_free_q     <= '0;
      slot_q          <= '0;
      locked_q        <= 1'b0;
      lock_lane_q     <= 1'b0;
      turn_q          <= 1'b0;
      lane_q          <= 1'b0;
      flit_position_q <= '0;
      flits_left_q    <= '0;
      last_words_q    <= '0;
      item_bytes_q    <= '0;
    end else begin
      state_q         <= state_d;
      ring_q          <= ring_d;
      urgent_q        <= urgent_d;
      budget_q        <= budget_d;
      served_q        <= served_d;
      position_q      <= position_d;
      lap_q           <= lap_d;
      tail_q          <= tail_d;
      free_q          <= free_d;
      wrap_free_q     <= wrap_free_d;
      slot_q          <= slot_d;
      locked_q        <= locked_d;
      lock_lane_q     <= lock_lane_d;
      turn_q          <= turn_d;
      lane_q          <= lane_d;
      flit_position_q <= flit_position_d;
      flits_left_q    <= flits_left_d;
      last_words_q    <= last_words_d;
      item_bytes_q    <= item_bytes_d;
    end
  end

  // per-ring state written back from the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_locked_q    <= '0;
      alloc_lock_lane_q <= '0;
      for (int r = 0; r < Rings; r++) begin
        alloc_position_q[r] <= '0;
        alloc_slot_q[r]     <= 2'd3;
        live_q[r]           <= '0;
      end
    end else begin
      for (int r = 0; r < Rings; r++) begin
        if (ring_clear_i[r]) begin
          alloc_position_q[r]  <= '0;
          alloc_slot_q[r]      <= 2'd3;
          alloc_locked_q[r]    <= 1'b0;
          alloc_lock_lane_q[r] <= 1'b0;
          live_q[r]            <= '0;
        end else begin
          if (action && ring_q == RingW'(r)) begin
            alloc_position_q[r]  <= position_d;
            alloc_slot_q[r]      <= slot_d;
            alloc_locked_q[r]    <= locked_d;
            alloc_lock_lane_q[r] <= lock_lane_d;
          end
          live_q[r] <= live_q[r]
              + 3'(action && (action_enter || action_cross) && ring_q == RingW'(r))
              - 3'(release_valid_i && release_ring_i == RingW'(r));
        end
      end
    end
  end

  // grant report
  assign served_valid_o  = state_q == PopDone;
  assign served_ring_o   = (ring_q == RingW'(RequestIndex)) ? RingW'(RequestRing) : ring_q;
  assign served_bytes_o  = served_q;
  assign served_urgent_o = urgent_q;
  assign granted_o       = state_q != PopIdle;
  assign granted_ring_o  = ring_q;

  // group context, one cycle after the pop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_o    <= 1'b0;
      ctx_marker_o   <= 1'b0;
      ctx_request_o  <= 1'b0;
      ctx_ring_o     <= '0;
      ctx_sop_o      <= 1'b0;
      ctx_eop_o      <= 1'b0;
      ctx_words_o    <= '0;
      ctx_position_o <= '0;
      ctx_slot_o     <= '0;
      ctx_cross_o    <= 1'b0;
      ctx_jump_o     <= '0;
      ctx_bytes_o    <= '0;
    end else begin
      ctx_valid_o <= action;
      if (action) begin
        ctx_marker_o   <= action_marker;
        ctx_request_o  <= ring_q == RingW'(RequestIndex);
        ctx_ring_o     <= ring_q;
        ctx_sop_o      <= action_sop;
        ctx_eop_o      <= action_eop;
        ctx_words_o    <= action_words;
        ctx_position_o <= action_position;
        ctx_slot_o     <= action_slot;
        ctx_cross_o    <= action_cross;
        ctx_jump_o     <= lap_q;
        ctx_bytes_o    <= action_bytes;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_take) begin
      ctx_flit_o <= request_head;
    end
  end

`ifndef SYNTHESIS
  logic [31:0] record_offset;
  assign record_offset = action_position & (size_now - 32'd1);

  record_inside_ring_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      action && action_sop |-> 33'(record_offset) + 33'(action_bytes) <= 33'(size_now));

  record_bytes_sane_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      action && action_sop |-> action_bytes >= 17'(RecordHeaderBytes) && action_bytes[2:0] == 3'd0);

  live_blocks_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_now <= 3'(LiveBlocks));

  request_fifo_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_count_q <= 2'd2);

  request_take_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_take |-> request_head_valid && (request_head.sop == action_sop) && !request_drop);

  grant_ring_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_i && grant_ready_o |-> 32'(grant_index) < Rings);

  two_lanes_a :
  assert property (@(posedge clk_i) Lanes == 2);
`endif

endmodule
