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
    input logic [7:0] queue_items_i[CFG.num_rings][CFG.num_lanes],
    input logic [16:0] queue_head_bytes_i[CFG.num_rings][CFG.num_lanes],
    input logic queue_urgent_i[CFG.num_rings],
    input logic request_pending_i,
    input logic space_ok_i[CFG.num_rings+1],
    output logic grant_valid_o,
    output logic [hfh_pkg::RingW-1:0] grant_ring_o,
    output logic grant_urgent_o,
    output logic [16:0] grant_budget_o,
    input logic grant_ready_i,
    input logic served_valid_i,
    input logic [hfh_pkg::RingW-1:0] served_ring_i,
    input logic [16:0] served_bytes_i,
    input logic served_urgent_i
);

  import hfh_pkg::*;

  localparam int unsigned NumRings = CFG.num_rings;
  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumSlots = NumRings + 1;
  localparam int unsigned Request = NumRings;
  localparam int unsigned SlotAddrW = $clog2(NumSlots);
  localparam int unsigned BudgetW = 17;
  localparam int unsigned QuantumW = 20;
  localparam int unsigned BucketW = 20;
  localparam int unsigned DeficitW = 24;

  localparam logic signed [BucketW-1:0] UrgentCap = 20'sd16384;
  localparam logic signed [BucketW-1:0] MinCap = 20'sd65536;
  localparam logic signed [BucketW-1:0] BucketFloor = -20'sd131072;
  localparam logic signed [DeficitW-1:0] DeficitMax = 24'sd4194303;
  localparam logic signed [DeficitW-1:0] DeficitFloor = -24'sd4194304;
  localparam logic [BudgetW-1:0] BudgetMax = '1;
  // request records are not visible here, so their grants carry enough for any request record
  localparam logic [BudgetW-1:0] RequestBudgetBytes = BudgetW'(4096);

  typedef enum logic [1:0] {
    CLASS_URGENT = 2'd0,
    CLASS_MIN    = 2'd1,
    CLASS_DWRR   = 2'd2
  } class_e;

  // slot view of the inputs
  logic        [ NumSlots-1:0] slot_ready;
  logic        [ NumSlots-1:0] slot_data;
  logic        [ NumSlots-1:0] slot_urgent;
  logic        [  BudgetW-1:0] slot_head         [NumSlots];

  // bucket and deficit state
  logic signed [  BucketW-1:0] urgent_bucket_q   [NumSlots];
  logic signed [  BucketW-1:0] urgent_bucket_d   [NumSlots];
  logic signed [  BucketW-1:0] min_bucket_q      [NumSlots];
  logic signed [  BucketW-1:0] min_bucket_d      [NumSlots];
  logic signed [ DeficitW-1:0] deficit_q         [NumSlots];
  logic signed [ DeficitW-1:0] deficit_base      [NumSlots];
  logic signed [ DeficitW-1:0] deficit_d         [NumSlots];
  logic signed [   DeficitW:0] head_wide         [NumSlots];
  logic signed [   DeficitW:0] visit_sum         [NumSlots];
  logic        [ QuantumW-1:0] quantum_q         [NumSlots];
  logic        [  BudgetW-1:0] min_cap_q         [NumSlots];

  // registered eligibility
  logic        [ NumSlots-1:0] eligible_urgent_q;
  logic        [ NumSlots-1:0] eligible_min_q;
  logic        [ NumSlots-1:0] eligible_dwrr_q;
  logic        [ NumSlots-1:0] fits_visit_q;
  logic        [  BudgetW-1:0] urgent_budget_q   [NumSlots];
  logic        [  BudgetW-1:0] min_budget_q      [NumSlots];
  logic        [  BudgetW-1:0] visit_budget_q    [NumSlots];

  // selection
  logic        [SlotAddrW-1:0] urgent_pointer_q;
  logic        [SlotAddrW-1:0] min_pointer_q;
  logic        [SlotAddrW-1:0] dwrr_pointer_q;
  logic        [ NumSlots-1:0] urgent_open;
  logic        [ NumSlots-1:0] min_open;
  logic        [ NumSlots-1:0] dwrr_open;
  logic        [SlotAddrW-1:0] urgent_pick;
  logic        [SlotAddrW-1:0] min_pick;
  logic        [SlotAddrW-1:0] dwrr_pick;
  logic                        decide;
  logic                        grant_now;
  logic        [SlotAddrW-1:0] grant_slot_d;
  class_e                      grant_class_d;
  logic        [  BudgetW-1:0] grant_budget_d;
  logic        [ NumSlots-1:0] visit_add;

  // a ring is pending from its grant to its served report
  logic        [ NumSlots-1:0] pending_q;
  class_e                      pending_class_q   [NumSlots];
  logic        [  BudgetW-1:0] pending_budget_q  [NumSlots];
  logic                        offer_q;
  // a visit without a grant changes a deficit that the eligibility of the next cycle misses
  logic        [ NumSlots-1:0] visited_q;
  logic        [SlotAddrW-1:0] grant_slot_q;
  class_e                      grant_class_q;
  logic        [SlotAddrW-1:0] served_slot;
  logic        [ NumSlots-1:0] served_here;

  // first requesting slot after the pointer, wrapping around
  function automatic logic [SlotAddrW-1:0] pick_after(input logic [NumSlots-1:0] request,
                                                      input logic [SlotAddrW-1:0] pointer);
    logic [SlotAddrW-1:0] first;
    logic [SlotAddrW-1:0] after;
    logic                 found_first;
    logic                 found_after;
    first = pointer;
    after = pointer;
    found_first = 1'b0;
    found_after = 1'b0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (request[s] && !found_first) begin
        first = SlotAddrW'(s);
        found_first = 1'b1;
      end
      if (request[s] && SlotAddrW'(s) > pointer && !found_after) begin
        after = SlotAddrW'(s);
        found_after = 1'b1;
      end
    end
    return found_after ? after : first;
  endfunction

  function automatic logic [BudgetW-1:0] to_budget(input logic signed [DeficitW:0] value);
    if (value < 0) begin
      return '0;
    end else if (value > $signed({{(DeficitW + 1 - BudgetW) {1'b0}}, BudgetMax})) begin
      return BudgetMax;
    end
    return BudgetW'($unsigned(value));
  endfunction

  // slot view
  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      logic [BudgetW-1:0] head;
      logic               any;
      head = BudgetMax;
      any  = 1'b0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (queue_items_i[r][l] != '0) begin
          any = 1'b1;
          if (queue_head_bytes_i[r][l] < head) begin
            head = queue_head_bytes_i[r][l];
          end
        end
      end
      slot_data[r]   = any;
      slot_head[r]   = head;
      slot_urgent[r] = queue_urgent_i[r];
    end
    slot_data[Request]   = request_pending_i;
    slot_head[Request]   = RequestBudgetBytes;
    slot_urgent[Request] = request_pending_i;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_ready[s] = ring_cfg_i[s].enable && space_ok_i[s];
    end
  end

  // the request ring is slot NumRings here and ring RequestRing outside
  always_comb begin
    served_slot = served_ring_i[SlotAddrW-1:0];
    if (served_ring_i == RingW'(RequestRing)) begin
      served_slot = SlotAddrW'(Request);
    end
  end

  // next bucket and deficit values
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic signed [ BucketW+1:0] urgent_sum;
      logic signed [ BucketW+1:0] min_sum;
      logic signed [DeficitW+1:0] deficit_sum;
      logic                       charge_deficit;
      logic                       held;

      served_here[s] = served_valid_i && (served_slot == SlotAddrW'(s));
      held = pending_q[s] && !served_here[s];

      urgent_sum = (BucketW + 2)'(urgent_bucket_q[s]);
      if (tick_i) begin
        urgent_sum = urgent_sum + $signed((BucketW + 2)'(urgent_rate_i));
      end
      if (served_here[s] && pending_class_q[s] == CLASS_URGENT) begin
        urgent_sum = urgent_sum - $signed((BucketW + 2)'(served_bytes_i));
      end
      if (urgent_sum > (BucketW + 2)'(UrgentCap)) begin
        urgent_bucket_d[s] = UrgentCap;
      end else if (urgent_sum < (BucketW + 2)'(BucketFloor)) begin
        urgent_bucket_d[s] = BucketFloor;
      end else begin
        urgent_bucket_d[s] = BucketW'(urgent_sum);
      end

      min_sum = (BucketW + 2)'(min_bucket_q[s]);
      if (tick_i) begin
        min_sum = min_sum + $signed((BucketW + 2)'(ring_cfg_i[s].min_rate));
      end
      if (served_here[s]) begin
        min_sum = min_sum - $signed((BucketW + 2)'(served_bytes_i));
      end
      if (min_sum > $signed((BucketW + 2)'(min_cap_q[s]))) begin
        min_bucket_d[s] = $signed(BucketW'(min_cap_q[s]));
      end else if (min_sum < (BucketW + 2)'(BucketFloor)) begin
        min_bucket_d[s] = BucketFloor;
      end else begin
        min_bucket_d[s] = BucketW'(min_sum);
      end

      // guaranteed minimum service is not charged to the deficit
      charge_deficit = served_here[s] && pending_class_q[s] != CLASS_MIN;
      deficit_sum = (DeficitW + 2)'(deficit_q[s]);
      if (charge_deficit) begin
        deficit_sum = deficit_sum - $signed((DeficitW + 2)'(served_bytes_i));
      end
      if (!slot_data[s] && !held) begin
        deficit_base[s] = '0;
      end else if (deficit_sum < (DeficitW + 2)'(DeficitFloor)) begin
        deficit_base[s] = DeficitFloor;
      end else begin
        deficit_base[s] = DeficitW'(deficit_sum);
      end

      head_wide[s] = $signed((DeficitW + 1)'(slot_head[s]));
      visit_sum[s] = (DeficitW + 1)'(deficit_base[s]) + $signed((DeficitW + 1)'(quantum_q[s]));

      deficit_d[s] = deficit_base[s];
      if (visit_add[s] && deficit_base[s] < DeficitMax - $signed(DeficitW'(quantum_q[s]))) begin
        deficit_d[s] = deficit_base[s] + $signed(DeficitW'(quantum_q[s]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        urgent_bucket_q[s] <= '0;
        min_bucket_q[s]    <= '0;
        deficit_q[s]       <= '0;
        quantum_q[s]       <= '0;
        min_cap_q[s]       <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        urgent_bucket_q[s] <= urgent_bucket_d[s];
        min_bucket_q[s] <= min_bucket_d[s];
        deficit_q[s] <= deficit_d[s];
        quantum_q[s] <= QuantumW'(ring_cfg_i[s].weight) * QuantumW'(quantum_i);
        min_cap_q[s]       <= (ring_cfg_i[s].min_rate >= 16'd4096) ? BudgetW'(65536)
            : BudgetW'({ring_cfg_i[s].min_rate, 4'd0});
      end
    end
  end

  // eligibility, one cycle ahead of the selection
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_urgent_q <= '0;
      eligible_min_q    <= '0;
      eligible_dwrr_q   <= '0;
      fits_visit_q      <= '0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        urgent_budget_q[s] <= '0;
        min_budget_q[s]    <= '0;
        visit_budget_q[s]  <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        eligible_urgent_q[s] <= slot_ready[s] && slot_urgent[s] && slot_data[s]
            && urgent_bucket_d[s] > 0;
        eligible_min_q[s] <= slot_ready[s] && slot_data[s] && min_bucket_d[s] > 0;
        eligible_dwrr_q[s] <= slot_ready[s] && slot_data[s] && s != Request;
        fits_visit_q[s] <= head_wide[s] <= visit_sum[s];
        urgent_budget_q[s] <= (urgent_bucket_d[s] > $signed(
            BucketW'(slot_head[s])
        )) ? to_budget(
            (DeficitW + 1)'(urgent_bucket_d[s])
        ) : slot_head[s];
        min_budget_q[s] <= (min_bucket_d[s] > $signed(
            BucketW'(slot_head[s])
        )) ? to_budget(
            (DeficitW + 1)'(min_bucket_d[s])
        ) : slot_head[s];
        visit_budget_q[s] <= to_budget(visit_sum[s]);
      end
    end
  end

  // selection, one grant per cycle while earlier grants are being served
  assign urgent_open = eligible_urgent_q & ~pending_q;
  assign min_open = eligible_min_q & ~pending_q;
  assign dwrr_open = eligible_dwrr_q & ~pending_q & ~visited_q;
  assign urgent_pick = pick_after(urgent_open, urgent_pointer_q);
  assign min_pick = pick_after(min_open, min_pointer_q);
  assign dwrr_pick = pick_after(dwrr_open, dwrr_pointer_q);
  assign decide = !offer_q || grant_ready_i;

  always_comb begin
    grant_now      = 1'b0;
    grant_slot_d   = dwrr_pick;
    grant_class_d  = CLASS_DWRR;
    grant_budget_d = visit_budget_q[dwrr_pick];
    visit_add      = '0;
    if (decide) begin
      if (urgent_open != '0) begin
        grant_now      = 1'b1;
        grant_slot_d   = urgent_pick;
        grant_class_d  = CLASS_URGENT;
        grant_budget_d = urgent_budget_q[urgent_pick];
      end else if (min_open != '0) begin
        grant_now      = 1'b1;
        grant_slot_d   = min_pick;
        grant_class_d  = CLASS_MIN;
        grant_budget_d = min_budget_q[min_pick];
      end else if (dwrr_open != '0) begin
        // every visit adds the quantum, and the grant spends the whole deficit
        visit_add[dwrr_pick] = 1'b1;
        grant_now = fits_visit_q[dwrr_pick];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q          <= 1'b0;
      pending_q        <= '0;
      visited_q        <= '0;
      urgent_pointer_q <= SlotAddrW'(NumSlots - 1);
      min_pointer_q    <= SlotAddrW'(NumSlots - 1);
      dwrr_pointer_q   <= SlotAddrW'(NumSlots - 1);
      grant_slot_q     <= '0;
      grant_class_q    <= CLASS_DWRR;
      grant_budget_o   <= '0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        pending_class_q[s]  <= CLASS_DWRR;
        pending_budget_q[s] <= '0;
      end
    end else begin
      if (grant_now) begin
        offer_q        <= 1'b1;
        grant_slot_q   <= grant_slot_d;
        grant_class_q  <= grant_class_d;
        grant_budget_o <= grant_budget_d;
      end else if (grant_ready_i) begin
        offer_q <= 1'b0;
      end

      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (grant_now && grant_slot_d == SlotAddrW'(s)) begin
          pending_q[s]        <= 1'b1;
          pending_class_q[s]  <= grant_class_d;
          pending_budget_q[s] <= grant_budget_d;
        end else if (served_here[s]) begin
          pending_q[s] <= 1'b0;
        end
      end

      if (grant_now && grant_class_d == CLASS_URGENT) begin
        urgent_pointer_q <= grant_slot_d;
      end
      if (grant_now && grant_class_d == CLASS_MIN) begin
        min_pointer_q <= grant_slot_d;
      end
      if (visit_add != '0) begin
        dwrr_pointer_q <= dwrr_pick;
      end
      visited_q <= visit_add;
    end
  end

  assign grant_valid_o = offer_q;

  always_comb begin
    grant_ring_o = '0;
    grant_ring_o[SlotAddrW-1:0] = grant_slot_q;
    if (grant_slot_q == SlotAddrW'(Request)) begin
      grant_ring_o = RingW'(RequestRing);
    end
  end
  assign grant_urgent_o = grant_class_q == CLASS_URGENT;

`ifndef SYNTHESIS
  grant_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o && !grant_ready_i |=> grant_valid_o && $stable(
      grant_ring_o
  ) && $stable(
      grant_urgent_o
  ) && $stable(
      grant_budget_o
  ));

  one_grant_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_now |-> !offer_q || grant_ready_i);

  one_grant_per_ring_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_now |-> !pending_q[grant_slot_d]);

  served_ring_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      served_valid_i |-> pending_q[served_slot]
      && served_urgent_i == (pending_class_q[served_slot] == CLASS_URGENT));

  served_not_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      served_valid_i && offer_q |-> served_slot != grant_slot_q || grant_ready_i);

  served_within_budget_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      served_valid_i |-> served_bytes_i <= pending_budget_q[served_slot]);

  served_ring_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      served_valid_i |-> 32'(served_ring_i) < NumRings || 32'(served_ring_i) == RequestRing);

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
  end
`endif

endmodule
