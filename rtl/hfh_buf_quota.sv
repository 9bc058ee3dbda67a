module hfh_buf_quota #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic quota_valid_i[CFG.num_lanes],
    input hfh_pkg::hfh_quota_req_t quota_i[CFG.num_lanes],
    output logic quota_grant_o[CFG.num_lanes],
    input logic free_valid_i[CFG.num_lanes],
    input logic [hfh_pkg::ChannelW-1:0] free_channel_i[CFG.num_lanes],
    input hfh_pkg::hfh_channel_cfg_t channel_cfg_i[CFG.num_channels],
    output logic [hfh_pkg::CellW:0] committed_cells_o,
    output logic [hfh_pkg::CellW:0] channel_cells_o[CFG.num_channels]
);

  import hfh_pkg::*;

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumChannels = CFG.num_channels;
  localparam int unsigned CountW = CellW + 1;
  localparam int unsigned RoomW = CellW + 2;
  localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned SumW = CellW + 3;
  localparam int unsigned NumSlots = 2 * NumLanes + 1;
  localparam int unsigned SettleSlot = 2 * NumLanes;
  localparam logic [SumW-1:0] Total = SumW'(CFG.num_cells);

  typedef struct packed {
    logic [CountW-1:0] used;
    logic [CountW-1:0] reserve;
    logic [CountW-1:0] cap;
    logic [CountW-1:0] reserve_target;
    logic [CountW-1:0] cap_target;
  } account_t;

  typedef struct packed {
    logic [CountW-1:0] reserve_room;
    logic [RoomW-1:0]  cap_room;
    logic [CountW-1:0] share;
  } view_t;

  typedef struct packed {
    logic                    grant;
    logic                    commit;
    logic [ChannelAddrW-1:0] channel;
    logic [CountW-1:0]       cells;
    logic [SumW-1:0]         charge;
    logic [CountW-1:0]       reserve_room;
    logic [RoomW-1:0]        cap_room;
    logic [CountW-1:0]       reserve_target;
    logic [CountW-1:0]       cap_target;
    logic                    free;
    logic [ChannelAddrW-1:0] free_channel;
  } pending_t;

  function automatic logic [CountW-1:0] larger(input logic [CountW-1:0] a,
                                               input logic [CountW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [CountW-1:0] smaller(input logic [CountW-1:0] a,
                                                input logic [CountW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // the targets do not enter the view
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic view_t view_of(input account_t account);
    view_t view;
    view.reserve_room = (account.reserve > account.used) ? account.reserve - account.used : '0;
    view.cap_room = RoomW'(account.reserve) + RoomW'(account.cap) - RoomW'(account.used);
    view.share = larger(account.used, account.reserve);
    return view;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // state per channel, views kept beside it so that the answer reads flops only
  account_t                    account_q   [NumChannels];
  view_t                       view_q      [NumChannels];
  logic     [        SumW-1:0] committed_q;
  logic     [        SumW-1:0] free_q;
  pending_t                    pending_q   [   NumLanes];
  pending_t                    pending_d   [   NumLanes];
  logic     [ChannelAddrW-1:0] settle_q;

  // answer
  logic     [        SumW-1:0] charges;
  logic                        hold        [   NumLanes];
  logic                        commit      [   NumLanes];
  logic     [ChannelAddrW-1:0] channel     [   NumLanes];
  logic     [      CountW-1:0] cells       [   NumLanes];
  logic                        grant       [   NumLanes];

  always_comb begin
    charges = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      charges = charges + pending_q[l].charge;
    end
  end

  // A hold is charged in full for its lane and every lane after it, so lane 1 does not wait for
  // lane 0's answer. The holds of the previous cycle are charged from the pending registers.
  always_comb begin
    logic [SumW-1:0] ahead;
    ahead = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic              own;
      logic [CountW-1:0] reserve_room;
      logic [ RoomW-1:0] cap_room;
      logic [CountW-1:0] target;
      logic [CountW-1:0] reserve_now;
      logic              within_reserve;
      logic              within_cap;
      logic              pool_ok;

      channel[l] = quota_i[l].channel[ChannelAddrW-1:0];
      cells[l] = quota_i[l].cells;
      hold[l] = quota_valid_i[l] && quota_i[l].op == QUOTA_HOLD;
      commit[l] = quota_valid_i[l] && quota_i[l].op == QUOTA_COMMIT;

      own = pending_q[l].grant && pending_q[l].channel == channel[l];
      reserve_room = own ? pending_q[l].reserve_room : view_q[channel[l]].reserve_room;
      cap_room = own ? pending_q[l].cap_room : view_q[channel[l]].cap_room;

      within_reserve = cells[l] <= reserve_room;
      within_cap = RoomW'(cells[l]) <= cap_room;
      pool_ok = SumW'(cells[l]) + charges + ahead <= SumW'(reserve_room) + free_q;
      grant[l] = hold[l] && within_cap && (within_reserve || pool_ok);

      // what the next cycle needs to know about this one
      target = channel_cfg_i[channel[l]].reserve_cells;
      reserve_now = account_q[channel[l]].reserve;
      pending_d[l].grant = grant[l];
      pending_d[l].commit = commit[l];
      pending_d[l].channel = channel[l];
      pending_d[l].cells = cells[l];
      pending_d[l].charge = '0;
      if (grant[l] && !within_reserve) begin
        pending_d[l].charge = SumW'(cells[l] - reserve_room);
      end else if (commit[l] && target > reserve_now) begin
        pending_d[l].charge = SumW'(target - reserve_now);
      end
      pending_d[l].reserve_room = within_reserve ? reserve_room - cells[l] : '0;
      pending_d[l].cap_room = cap_room - RoomW'(cells[l]);
      pending_d[l].reserve_target = target;
      pending_d[l].cap_target = channel_cfg_i[channel[l]].cap_cells;
      pending_d[l].free = free_valid_i[l];
      pending_d[l].free_channel = free_channel_i[l][ChannelAddrW-1:0];

      if (hold[l]) begin
        ahead = ahead + SumW'(cells[l]);
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_grant
    assign quota_grant_o[l] = grant[l] || commit[l];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        pending_q[l] <= '0;
      end
    end else begin
      pending_q <= pending_d;
    end
  end

  // update from the pending events, one slot per request, per free and for the settle scan
  logic                        slot_valid    [NumSlots];
  logic     [ChannelAddrW-1:0] slot_channel  [NumSlots];
  account_t                    slot_next     [NumSlots];
  view_t                       slot_view     [NumSlots];
  logic     [        SumW-1:0] slot_delta    [NumSlots];
  logic                        settle_block;
  logic     [        SumW-1:0] grant_charges;
  logic                        use_underflow;

  always_comb begin
    grant_charges = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (pending_q[l].grant) begin
        grant_charges = grant_charges + pending_q[l].charge;
      end
    end
  end

  // frees join the request slot of their channel, and a second free of one channel joins the first
  always_comb begin
    logic [     1:0] subtract  [NumSlots];
    logic            free_taken[NumLanes];
    logic [SumW-1:0] room;

    for (int unsigned s = 0; s < NumSlots; s++) begin
      subtract[s] = '0;
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      free_taken[l] = 1'b0;
    end

    for (int unsigned l = 0; l < NumLanes; l++) begin
      slot_valid[l]   = pending_q[l].grant || pending_q[l].commit;
      slot_channel[l] = pending_q[l].channel;
    end
    for (int unsigned f = 0; f < NumLanes; f++) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (pending_q[f].free && !free_taken[f] && slot_valid[l] &&
            pending_q[f].free_channel == slot_channel[l]) begin
          subtract[l]   = subtract[l] + 1'b1;
          free_taken[f] = 1'b1;
        end
      end
    end
    for (int unsigned f = 0; f < NumLanes; f++) begin
      slot_valid[NumLanes+f]   = pending_q[f].free && !free_taken[f];
      slot_channel[NumLanes+f] = pending_q[f].free_channel;
      if (slot_valid[NumLanes+f]) begin
        subtract[NumLanes+f] = subtract[NumLanes+f] + 1'b1;
        for (int unsigned g = f + 1; g < NumLanes; g++) begin
          if (pending_q[g].free && !free_taken[g] &&
              pending_q[g].free_channel == pending_q[f].free_channel) begin
            subtract[NumLanes+f] = subtract[NumLanes+f] + 1'b1;
            free_taken[g] = 1'b1;
          end
        end
      end
    end

    // A lowered reserve or cap is applied only by the settle scan, and only to a channel with no
    // request in this cycle and no pending event. A hold answered now is then applied to the
    // settings it was judged against.
    settle_block = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if ((quota_valid_i[l] && channel[l] == settle_q) ||
          ((pending_q[l].grant || pending_q[l].commit) && pending_q[l].channel == settle_q) ||
          (pending_q[l].free && pending_q[l].free_channel == settle_q)) begin
        settle_block = 1'b1;
      end
    end
    slot_valid[SettleSlot] = !settle_block;
    slot_channel[SettleSlot] = settle_q;

    // requests
    room = (free_q > grant_charges) ? free_q - grant_charges : '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      account_t now;
      account_t next;
      logic [CountW-1:0] share;
      logic [SumW-1:0] limit;
      now   = account_q[slot_channel[l]];
      share = view_q[slot_channel[l]].share;
      next  = now;
      limit = SumW'(share) + room;
      if (pending_q[l].grant) begin
        next.used = now.used + pending_q[l].cells;
      end
      next.used = next.used - CountW'(subtract[l]);
      if (pending_q[l].commit) begin
        next.reserve_target = pending_q[l].reserve_target;
        next.cap_target = pending_q[l].cap_target;
        if (pending_q[l].reserve_target > now.reserve) begin
          next.reserve = (limit < SumW'(pending_q[l].reserve_target)) ?
              CountW'(limit) : pending_q[l].reserve_target;
        end
        if (pending_q[l].cap_target > now.cap) begin
          next.cap = pending_q[l].cap_target;
        end
        room = (room > pending_q[l].charge) ? room - pending_q[l].charge : '0;
      end
      slot_next[l] = next;
    end

    // frees
    for (int unsigned f = 0; f < NumLanes; f++) begin
      account_t next;
      next = account_q[slot_channel[NumLanes+f]];
      next.used = next.used - CountW'(subtract[NumLanes+f]);
      slot_next[NumLanes+f] = next;
    end

    // settle scan
    begin
      account_t now;
      account_t next;
      logic [CountW-1:0] above;
      now  = account_q[settle_q];
      next = now;
      if (now.reserve > now.reserve_target) begin
        next.reserve = larger(now.reserve_target, smaller(now.reserve, now.used));
      end
      above = (now.used > next.reserve) ? now.used - next.reserve : '0;
      if (now.cap > now.cap_target) begin
        next.cap = larger(now.cap_target, smaller(now.cap, above));
      end
      slot_next[SettleSlot] = next;
    end

    use_underflow = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (slot_valid[l] && 32'(account_q[slot_channel[l]].used) +
          (pending_q[l].grant ? 32'(pending_q[l].cells) : 0) < 32'(subtract[l])) begin
        use_underflow = 1'b1;
      end
    end
    for (int unsigned f = NumLanes; f < 2 * NumLanes; f++) begin
      if (slot_valid[f] && 32'(account_q[slot_channel[f]].used) < 32'(subtract[f])) begin
        use_underflow = 1'b1;
      end
    end

    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_view[s] = view_of(slot_next[s]);
      slot_delta[s] = slot_valid[s] ?
          SumW'(slot_view[s].share) - SumW'(view_q[slot_channel[s]].share) : '0;
    end
  end

  // committed count and free pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
      free_q      <= Total;
      settle_q    <= '0;
    end else begin
      logic [SumW-1:0] delta;
      delta = '0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        delta = delta + slot_delta[s];
      end
      committed_q <= committed_q + delta;
      free_q      <= free_q - delta;
      settle_q    <= (32'(settle_q) == NumChannels - 1) ? '0 : settle_q + 1'b1;
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : gen_channel
    logic     write;
    account_t next;
    view_t    view;

    always_comb begin
      write = 1'b0;
      next  = slot_next[0];
      view  = slot_view[0];
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (slot_valid[s] && slot_channel[s] == ChannelAddrW'(c)) begin
          write = 1'b1;
          next  = slot_next[s];
          view  = slot_view[s];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        account_q[c] <= '0;
        view_q[c]    <= '0;
      end else if (write) begin
        account_q[c] <= next;
        view_q[c]    <= view;
      end
    end

    assign channel_cells_o[c] = account_q[c].used;
  end

  assign committed_cells_o = CountW'(committed_q);

`ifndef SYNTHESIS
  logic [SumW-1:0] committed_sum;
  logic            over_limit;
  logic            view_mismatch;
  logic [SumW-1:0] committed_before;
  logic [SumW-1:0] charges_before;

  always_comb begin
    committed_sum = '0;
    over_limit = 1'b0;
    view_mismatch = 1'b0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      committed_sum = committed_sum + SumW'(larger(account_q[c].used, account_q[c].reserve));
      if (SumW'(account_q[c].used) > SumW'(account_q[c].reserve) + SumW'(account_q[c].cap)) begin
        over_limit = 1'b1;
      end
      if (view_q[c] != view_of(account_q[c])) begin
        view_mismatch = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_before <= '0;
      charges_before   <= '0;
    end else begin
      committed_before <= committed_q;
      charges_before   <= charges;
    end
  end

  committed_count_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_q == committed_sum);

  committed_within_total_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      committed_q <= Total && free_q == Total - committed_q);

  no_channel_above_reserve_and_cap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !over_limit);

  views_follow_accounts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !view_mismatch);

  // the pending charges cover what the pending events add to the committed count
  charges_cover_growth_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> committed_q <= committed_before + charges_before);

  free_within_use_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !use_underflow);

  lanes_name_distinct_channels_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      NumLanes < 2 || !(quota_valid_i[0] && quota_valid_i[NumLanes-1] &&
                        quota_i[0].channel == quota_i[NumLanes-1].channel));

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane_check
    for (genvar k = 0; k < NumLanes; k++) begin : gen_other
      if (k != l) begin : gen_cross
        channel_stays_on_its_lane_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            quota_valid_i[l] && (pending_q[k].grant || pending_q[k].commit) |->
                pending_q[k].channel != channel[l]);
      end
    end
  end
`endif

endmodule
