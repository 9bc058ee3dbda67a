module hfh_sched #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic tick_i,
    input hfh_pkg::hfh_ring_cfg_t ring_cfg_i[CFG.num_rings+1],
    input logic [15:0] quantum_i,
    input logic [15:0] urgent_rate_i,

    input logic        queue_present_i     [CFG.num_rings][CFG.num_lanes],
    input logic        queue_more_i        [CFG.num_rings][CFG.num_lanes],
    input logic [16:0] queue_head_bytes_i  [CFG.num_rings][CFG.num_lanes],
    input logic        queue_next_valid_i  [CFG.num_rings][CFG.num_lanes],
    input logic [16:0] queue_next_bytes_i  [CFG.num_rings][CFG.num_lanes],
    input logic        queue_urgent_i      [CFG.num_rings],
    input logic        request_pending_i,
    input logic [16:0] request_bytes_i,
    input logic        request_next_valid_i,
    input logic [16:0] request_next_bytes_i,

    input logic        ring_active_i [CFG.num_rings+1],
    input logic        ring_clear_i  [CFG.num_rings+1],
    input logic        ring_room_i   [CFG.num_rings+1],
    input logic [31:0] space_return_i[CFG.num_rings+1],
    input logic        hold_i,

    output logic                      pop_valid_o,
    output logic [hfh_pkg::RingW-1:0] pop_ring_o,
    output logic                      pop_lane_o,
    output logic                      pop_sop_o,
    output logic [              16:0] pop_bytes_o
);

  import hfh_pkg::*;

  localparam int unsigned NumRings = CFG.num_rings;
  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumSlots = NumRings + 1;
  localparam int unsigned Request = NumRings;
  localparam int unsigned SlotAddrW = $clog2(NumSlots);
  localparam int unsigned BytesW = 17;
  localparam int unsigned QuantumW = 20;
  localparam int unsigned BucketW = 20;
  localparam int unsigned DeficitW = 24;
  localparam int unsigned CreditW = 33;
  localparam int unsigned FlitsW = 8;

  localparam logic signed [BucketW-1:0] UrgentCap = 20'sd16384;
  localparam logic signed [BucketW-1:0] MinCap = 20'sd65536;
  localparam logic signed [BucketW-1:0] BucketFloor = -20'sd131072;
  localparam logic signed [DeficitW-1:0] DeficitMax = 24'sd4194303;
  localparam logic signed [DeficitW-1:0] DeficitFloor = -24'sd4194304;

  typedef enum logic [1:0] {
    CLASS_NONE   = 2'd0,
    CLASS_URGENT = 2'd1,
    CLASS_MIN    = 2'd2,
    CLASS_DWRR   = 2'd3
  } class_e;

  // first requesting slot after the pointer, wrapping around, as a one-hot vector
  function automatic logic [NumSlots-1:0] pick_after(input logic [NumSlots-1:0] request,
                                                     input logic [SlotAddrW-1:0] pointer);
    logic [NumSlots-1:0] after;
    logic [NumSlots-1:0] pool;
    logic [NumSlots-1:0] first;
    logic                below;
    after = request & ({NumSlots{1'b1}} << (32'(pointer) + 1));
    pool  = (after != '0) ? after : request;
    below = 1'b0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      first[s] = pool[s] && !below;
      below = below || pool[s];
    end
    return first;
  endfunction

  function automatic logic [SlotAddrW-1:0] slot_index(input logic [NumSlots-1:0] one_hot);
    logic [SlotAddrW-1:0] index;
    index = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (one_hot[s]) begin
        index = index | SlotAddrW'(s);
      end
    end
    return index;
  endfunction

  function automatic logic signed [BucketW-1:0] clamp_bucket(input logic signed [BucketW+1:0] value,
                                                             input logic signed [BucketW-1:0] cap);
    if (value > (BucketW + 2)'(cap)) begin
      return cap;
    end else if (value < (BucketW + 2)'(BucketFloor)) begin
      return BucketFloor;
    end
    return BucketW'(value);
  endfunction

  function automatic logic signed [DeficitW-1:0] clamp_deficit(
      input logic signed [DeficitW+1:0] value);
    if (value > (DeficitW + 2)'(DeficitMax)) begin
      return DeficitMax;
    end else if (value < (DeficitW + 2)'(DeficitFloor)) begin
      return DeficitFloor;
    end
    return DeficitW'(value);
  endfunction

  // the charge is twice the head less 8, so half the credit plus 4 is compared with the head
  // itself, which keeps the adder on the register side of the compare
  function automatic logic credit_covers(input logic signed [CreditW-1:0] credit,
                                         input logic [BytesW-1:0] head);
    logic signed [CreditW:0] half;
    half = ($signed({credit[CreditW-1], credit}) + (CreditW + 1)'(8)) >>> 1;
    return half >= $signed((CreditW + 1)'(head));
  endfunction

  function automatic logic reaches(input logic signed [DeficitW+1:0] amount,
                                   input logic [BytesW-1:0] head);
    return amount >= $signed((DeficitW + 2)'(head));
  endfunction

  // pop register
  logic                        pop_valid_q;
  logic        [    RingW-1:0] pop_ring_q;
  logic                        pop_lane_q;
  logic        [   FlitsW-1:0] flits_left_q;
  logic        [SlotAddrW-1:0] hold_slot_q;

  // per slot state
  logic signed [  BucketW-1:0] urgent_bucket_q   [NumSlots];
  logic signed [  BucketW-1:0] min_bucket_q      [NumSlots];
  logic signed [ DeficitW-1:0] deficit_q         [NumSlots];
  logic signed [  CreditW-1:0] credit_q          [NumSlots];
  logic        [ QuantumW-1:0] quantum_q         [NumSlots];
  logic signed [  BucketW-1:0] min_cap_q         [NumSlots];
  logic        [ NumRings-1:0] lane_turn_q;
  logic        [SlotAddrW-1:0] urgent_pointer_q;
  logic        [SlotAddrW-1:0] min_pointer_q;
  logic        [SlotAddrW-1:0] dwrr_pointer_q;

  // slot view
  logic        [ NumSlots-1:0] slot_data;
  logic        [ NumSlots-1:0] slot_stale;
  logic        [ NumSlots-1:0] slot_avail;
  logic        [ NumSlots-1:0] slot_lane;
  logic        [ NumSlots-1:0] slot_urgent;
  logic        [   BytesW-1:0] slot_head         [NumSlots];
  logic        [ NumSlots-1:0] head_fits;
  logic        [ NumSlots-1:0] head_covers;
  logic        [ NumSlots-1:0] head_covers_visit;
  logic        [   FlitsW-1:0] slot_flits        [NumSlots];
  logic        [ NumSlots-1:0] slot_fits;
  logic        [ NumSlots-1:0] slot_ok;
  logic        [ NumSlots-1:0] slot_live;

  // precomputed updates
  logic signed [  CreditW-1:0] charge            [NumSlots];
  logic signed [  CreditW-1:0] credit_keep       [NumSlots];
  logic signed [  CreditW-1:0] credit_take       [NumSlots];
  logic signed [  BucketW-1:0] urgent_keep       [NumSlots];
  logic signed [  BucketW-1:0] urgent_take       [NumSlots];
  logic signed [  BucketW-1:0] min_keep          [NumSlots];
  logic signed [  BucketW-1:0] min_take          [NumSlots];
  logic signed [ DeficitW-1:0] deficit_take      [NumSlots];
  logic signed [ DeficitW-1:0] deficit_visit     [NumSlots];
  logic signed [ DeficitW-1:0] deficit_spend     [NumSlots];
  logic        [ NumSlots-1:0] covers;
  logic        [ NumSlots-1:0] covers_visit;

  // choice
  logic        [ NumSlots-1:0] urgent_open;
  logic        [ NumSlots-1:0] min_open;
  logic        [ NumSlots-1:0] dwrr_open;
  logic        [ NumSlots-1:0] urgent_hot;
  logic        [ NumSlots-1:0] min_hot;
  logic        [ NumSlots-1:0] visit_hot;
  logic        [ NumSlots-1:0] turn_hot;
  logic        [ NumSlots-1:0] chosen_hot;
  logic        [ NumSlots-1:0] visited_hot;
  logic        [SlotAddrW-1:0] visit_pick;
  logic        [   BytesW-1:0] choice_head;
  logic        [   FlitsW-1:0] choice_flits;
  logic                        choice_lane;
  logic                        turn_go;
  logic                        turn_wait;
  logic                        choose;
  logic                        continue_pop;
  class_e                      choice_class;
  logic        [SlotAddrW-1:0] choice_slot;
  logic                        visit;

  // compares against both lane heads are made before the lane is known, because the queue
  // status inputs arrive late in the cycle
  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      logic        [NumLanes-1:0] present;
      logic        [NumLanes-1:0] blocked;
      logic        [NumLanes-1:0] usable;
      logic        [NumLanes-1:0] more;
      logic        [NumLanes-1:0] fits;
      logic        [NumLanes-1:0] enough;
      logic        [NumLanes-1:0] enough_visit;
      logic        [  BytesW-1:0] head         [NumLanes];
      logic signed [DeficitW+1:0] deficit_wide;
      logic signed [DeficitW+1:0] visit_wide;
      deficit_wide = (DeficitW + 2)'(deficit_q[r]);
      visit_wide   = deficit_wide + $signed((DeficitW + 2)'(quantum_q[r]));
      for (int unsigned l = 0; l < NumLanes; l++) begin
        present[l] = queue_present_i[r][l];
        more[l] = queue_more_i[r][l];
        // the status of a queue popped this cycle still shows the record being popped
        blocked[l] = pop_valid_q && pop_ring_q == RingW'(r) && pop_lane_q == 1'(l);
        usable[l] = blocked[l] ? more[l] && queue_next_valid_i[r][l] : present[l];
        head[l] = blocked[l] ? queue_next_bytes_i[r][l] : queue_head_bytes_i[r][l];
        fits[l] = credit_covers(credit_q[r], head[l]);
        enough[l] = reaches(deficit_wide, head[l]);
        enough_visit[l] = reaches(visit_wide, head[l]);
      end
      slot_data[r] = |present;
      slot_stale[r] = |(blocked & more & ~usable);
      slot_avail[r] = |usable;
      slot_lane[r] = usable[1] && (!usable[0] || lane_turn_q[r]);
      slot_head[r] = head[slot_lane[r]];
      slot_urgent[r] = queue_urgent_i[r];
      head_fits[r] = fits[slot_lane[r]];
      head_covers[r] = enough[slot_lane[r]];
      head_covers_visit[r] = enough_visit[slot_lane[r]];
    end
    slot_data[Request] = request_pending_i;
    if (pop_valid_q && pop_ring_q == RingW'(RequestRing)) begin
      slot_stale[Request] = request_pending_i && !request_next_valid_i;
      slot_avail[Request] = request_next_valid_i;
      slot_head[Request]  = request_next_bytes_i;
    end else begin
      slot_stale[Request] = 1'b0;
      slot_avail[Request] = request_pending_i;
      slot_head[Request]  = request_bytes_i;
    end
    slot_lane[Request] = 1'b0;
    slot_urgent[Request] = request_pending_i;
    head_fits[Request] = credit_covers(credit_q[Request], slot_head[Request]);
    head_covers[Request] = reaches((DeficitW + 2)'(deficit_q[Request]), slot_head[Request]);
    head_covers_visit[Request] = reaches(
      (DeficitW + 2)'(deficit_q[Request]) + $signed(
          (DeficitW + 2)'(quantum_q[Request])
      ),
      slot_head[Request]
    );

    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic [BytesW-1:0] payload;
      payload = slot_head[s] - BytesW'(RecordHeaderBytes);
      slot_flits[s] = (payload == '0) ? '0 : FlitsW'((payload - BytesW'(1)) >> 6);
    end
  end

  // credit charge, the record and the largest wrap skip (its own bytes less 8)
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      charge[s] = $signed({{(CreditW - BytesW - 1) {1'b0}}, slot_head[s], 1'b0}) - CreditW'(8);
      slot_live[s] = ring_active_i[s] && ring_cfg_i[s].enable;
      slot_fits[s] = slot_avail[s] && head_fits[s] && slot_live[s];
      slot_ok[s] = slot_fits[s] && ring_room_i[s];
    end
  end

  // next values with and without a charge
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic signed [ BucketW+1:0] urgent_sum;
      logic signed [ BucketW+1:0] min_sum;
      logic signed [DeficitW+1:0] deficit_sum;
      logic signed [DeficitW+1:0] head_wide;
      logic signed [DeficitW+1:0] quantum_wide;

      credit_keep[s] = credit_q[s] + $signed({1'b0, space_return_i[s]});
      credit_take[s] = credit_keep[s] - charge[s];

      urgent_sum = (BucketW + 2)'(urgent_bucket_q[s]);
      if (tick_i) begin
        urgent_sum = urgent_sum + $signed((BucketW + 2)'(urgent_rate_i));
      end
      urgent_keep[s] = clamp_bucket(urgent_sum, UrgentCap);
      urgent_take[s] = clamp_bucket(urgent_sum - $signed((BucketW + 2)'(slot_head[s])), UrgentCap);

      min_sum = (BucketW + 2)'(min_bucket_q[s]);
      if (tick_i) begin
        min_sum = min_sum + $signed((BucketW + 2)'(ring_cfg_i[s].min_rate));
      end
      min_keep[s] = clamp_bucket(min_sum, min_cap_q[s]);
      min_take[s] = clamp_bucket(min_sum - $signed((BucketW + 2)'(slot_head[s])), min_cap_q[s]);

      head_wide = $signed((DeficitW + 2)'(slot_head[s]));
      quantum_wide = $signed((DeficitW + 2)'(quantum_q[s]));
      deficit_sum = (DeficitW + 2)'(deficit_q[s]);
      deficit_take[s] = clamp_deficit(deficit_sum - head_wide);
      deficit_visit[s] = clamp_deficit(deficit_sum + quantum_wide);
      deficit_spend[s] = clamp_deficit(deficit_sum + quantum_wide - head_wide);
      covers[s] = head_covers[s];
      covers_visit[s] = head_covers_visit[s] && ring_room_i[s];
    end
  end

  // class choice
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      urgent_open[s] = slot_ok[s] && slot_urgent[s] && urgent_bucket_q[s] > 0;
      min_open[s]    = slot_ok[s] && min_bucket_q[s] > 0;
      dwrr_open[s]   = slot_fits[s] && s != Request && quantum_q[s] != '0;
    end
    urgent_hot = pick_after(urgent_open, urgent_pointer_q);
    min_hot = pick_after(min_open, min_pointer_q);
    visit_hot = pick_after(dwrr_open, dwrr_pointer_q);
    turn_hot = NumSlots'(1) << dwrr_pointer_q;
    visit_pick = slot_index(visit_hot);

    turn_go = dwrr_open[dwrr_pointer_q] && covers[dwrr_pointer_q] && ring_room_i[dwrr_pointer_q];

    // The turn ring keeps its turn while the queue it just popped holds its next record, and
    // while its staging blocks are all in flight. Staging room is freed only as the shared W
    // channel drains, so passing the ring over would let the write side and not the weights set
    // the shares.
    turn_wait = dwrr_pointer_q != SlotAddrW'(Request) && !turn_go &&
        ((slot_stale[dwrr_pointer_q] && !slot_avail[dwrr_pointer_q] &&
        deficit_q[dwrr_pointer_q] > 0) ||
        (dwrr_open[dwrr_pointer_q] && covers[dwrr_pointer_q] && !ring_room_i[dwrr_pointer_q]));

    continue_pop = !hold_i && flits_left_q != '0 && slot_live[hold_slot_q];
    choose = 1'b0;
    visit = 1'b0;
    choice_class = CLASS_NONE;
    chosen_hot = '0;
    visited_hot = '0;
    if (!hold_i && flits_left_q == '0) begin
      if (urgent_open != '0) begin
        choose       = 1'b1;
        choice_class = CLASS_URGENT;
        chosen_hot   = urgent_hot;
      end else if (min_open != '0) begin
        choose       = 1'b1;
        choice_class = CLASS_MIN;
        chosen_hot   = min_hot;
      end else if (turn_go) begin
        choose       = 1'b1;
        choice_class = CLASS_DWRR;
        chosen_hot   = turn_hot;
      end else if (!turn_wait && dwrr_open != '0) begin
        // a visit adds the quantum, and the record goes at once when the sum covers it and the
        // ring has staging room
        visit        = 1'b1;
        choose       = (visit_hot & covers_visit) != '0;
        choice_class = CLASS_DWRR;
        chosen_hot   = visit_hot & covers_visit;
        visited_hot  = visit_hot;
      end
    end
    choice_slot = slot_index(chosen_hot);
  end

  // fields of the chosen slot, selected by the one-hot choice to keep an index decode off the
  // queue status paths
  always_comb begin
    choice_head  = '0;
    choice_flits = '0;
    choice_lane  = 1'b0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      choice_head  = choice_head | (slot_head[s] & {BytesW{chosen_hot[s]}});
      choice_flits = choice_flits | (slot_flits[s] & {FlitsW{chosen_hot[s]}});
      choice_lane  = choice_lane | (slot_lane[s] && chosen_hot[s]);
    end
  end

  // state update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        urgent_bucket_q[s] <= '0;
        min_bucket_q[s]    <= '0;
        deficit_q[s]       <= '0;
        credit_q[s]        <= '0;
        quantum_q[s]       <= '0;
        min_cap_q[s]       <= '0;
      end
      lane_turn_q      <= '0;
      urgent_pointer_q <= SlotAddrW'(NumSlots - 1);
      min_pointer_q    <= SlotAddrW'(NumSlots - 1);
      dwrr_pointer_q   <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        logic chosen;
        chosen = chosen_hot[s];

        quantum_q[s] <= QuantumW'(ring_cfg_i[s].weight) * QuantumW'(quantum_i);
        min_cap_q[s] <= (ring_cfg_i[s].min_rate >= 16'd4096) ? MinCap : $signed(
            {ring_cfg_i[s].min_rate, 4'd0}
        );

        if (ring_clear_i[s]) begin
          credit_q[s] <= $signed((33'd1 << ring_cfg_i[s].size_log2) - 33'd64);
        end else if (chosen) begin
          credit_q[s] <= credit_take[s];
        end else begin
          credit_q[s] <= credit_keep[s];
        end

        urgent_bucket_q[s] <= (chosen && choice_class == CLASS_URGENT) ? urgent_take[s] :
            urgent_keep[s];
        min_bucket_q[s] <= chosen ? min_take[s] : min_keep[s];

        // an empty ring loses its deficit, and guaranteed service does not spend it
        if (!slot_data[s] || s == Request) begin
          deficit_q[s] <= '0;
        end else if (visited_hot[s]) begin
          deficit_q[s] <= chosen ? deficit_spend[s] : deficit_visit[s];
        end else if (chosen && choice_class != CLASS_MIN) begin
          deficit_q[s] <= deficit_take[s];
        end
      end

      for (int unsigned r = 0; r < NumRings; r++) begin
        if (chosen_hot[r]) begin
          lane_turn_q[r] <= !slot_lane[r];
        end
      end
      if (choose && choice_class == CLASS_URGENT) begin
        urgent_pointer_q <= choice_slot;
      end
      if (choose && choice_class == CLASS_MIN) begin
        min_pointer_q <= choice_slot;
      end
      if (visit) begin
        dwrr_pointer_q <= visit_pick;
      end
    end
  end

  // pop port, held for the other flits of a record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_valid_q  <= 1'b0;
      pop_ring_q   <= '0;
      pop_lane_q   <= 1'b0;
      flits_left_q <= '0;
      hold_slot_q  <= '0;
      pop_sop_o    <= 1'b0;
      pop_bytes_o  <= '0;
    end else begin
      pop_valid_q <= choose || continue_pop;
      if (choose) begin
        pop_ring_q   <= (choice_slot == SlotAddrW'(Request)) ? RingW'(RequestRing) :
            RingW'(32'(choice_slot));
        pop_lane_q <= choice_lane;
        flits_left_q <= choice_flits;
        hold_slot_q <= choice_slot;
        pop_sop_o <= 1'b1;
        pop_bytes_o <= choice_head;
      end else if (continue_pop) begin
        flits_left_q <= flits_left_q - FlitsW'(1);
        pop_sop_o    <= 1'b0;
      end else if (!slot_live[hold_slot_q]) begin
        // a ring stopped in mid-record has its queues flushed
        flits_left_q <= '0;
      end
    end
  end

  assign pop_valid_o = pop_valid_q;
  assign pop_ring_o  = pop_ring_q;
  assign pop_lane_o  = pop_lane_q;

`ifndef SYNTHESIS
  one_class_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(choose && continue_pop));

  chosen_ring_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      choose |-> slot_avail[choice_slot] && ring_active_i[choice_slot] && ring_room_i[choice_slot]);

  credit_never_short_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      choose |-> credit_q[choice_slot] >= charge[choice_slot]);

  record_bytes_sane_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      choose |-> slot_head[choice_slot] >= BytesW'(RecordHeaderBytes)
      && slot_head[choice_slot][2:0] == 3'd0);

  request_one_flit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      choose && choice_slot == SlotAddrW'(Request) |-> slot_flits[Request] == '0);

  continuation_in_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_q && !pop_sop_o |-> $past(
      flits_left_q
  ) != '0);

  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot_checks
    urgent_bucket_bounds_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        urgent_bucket_q[s] <= UrgentCap && urgent_bucket_q[s] >= BucketFloor);

    min_bucket_bounds_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        min_bucket_q[s] <= MinCap && min_bucket_q[s] >= BucketFloor);

    deficit_bounds_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deficit_q[s] <= DeficitMax && deficit_q[s] >= DeficitFloor);

    credit_not_negative_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q[s] >= 0);
  end
`endif

endmodule
