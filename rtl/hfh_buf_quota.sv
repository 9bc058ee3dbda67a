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
    input logic quota_second_i[CFG.num_lanes],
    output logic quota_grant_o[CFG.num_lanes],
    input logic free_valid_i[CFG.num_lanes],
    input logic [hfh_pkg::ChannelW-1:0] free_channel_i[CFG.num_lanes],
    input logic write_valid_i[CFG.num_lanes],
    input logic [hfh_pkg::CellW:0] spread_i,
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

  // A lowered setting follows the use down, counting the cells of a hold asked in this cycle, so
  // that a hold answered against the old setting still fits under the new one.
  function automatic account_t lowered(input account_t account, input logic [CountW-1:0] asked);
    account_t              next;
    logic     [CountW-1:0] floor;
    logic     [CountW-1:0] above;
    next  = account;
    floor = account.used + asked;
    if (account.reserve > account.reserve_target) begin
      next.reserve = larger(account.reserve_target, smaller(account.reserve, floor));
    end
    above = (floor > next.reserve) ? floor - next.reserve : '0;
    if (account.cap > account.cap_target) begin
      next.cap = larger(account.cap_target, smaller(account.cap, above));
    end
    return next;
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
  account_t                    account_q       [NumChannels];
  view_t                       view_q          [NumChannels];
  logic     [        SumW-1:0] committed_q;
  logic     [        SumW-1:0] free_q;
  logic     [        SumW-1:0] delta_q;
  logic     [        SumW-1:0] committed_now;
  logic     [        SumW-1:0] free_now;
  pending_t                    pending_q       [   NumLanes];
  pending_t                    pending_d       [   NumLanes];
  logic     [ChannelAddrW-1:0] settle_q;
  // only the reserve of the visited channel is read, for the charge of a commit
  /* verilator lint_off UNUSEDSIGNAL */
  account_t                    settle_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  // answer
  logic     [        SumW-1:0] charges_q;
  logic     [        SumW-1:0] charges_d;
  logic     [        SumW-1:0] grant_charges_q;
  logic     [        SumW-1:0] grant_charges_d;
  logic                        hold            [   NumLanes];
  logic                        commit          [   NumLanes];
  logic     [ChannelAddrW-1:0] channel         [   NumLanes];
  logic     [      CountW-1:0] cells           [   NumLanes];
  logic                        grant           [   NumLanes];
  logic                        count_ok        [   NumLanes];
  logic                        supply_ok       [   NumLanes];
  logic                        lane_idle       [   NumLanes];
  logic     [        SumW-1:0] hold_charge     [   NumLanes];
  logic     [        SumW-1:0] commit_charge   [   NumLanes];
  logic                        within_reserve  [   NumLanes];
  logic     [      CountW-1:0] reserve_room    [   NumLanes];
  logic     [       RoomW-1:0] cap_room        [   NumLanes];

  // bank supply
  logic     [        SumW-1:0] outstanding_q   [   NumLanes];
  logic     [        SumW-1:0] grant_cells_q;
  logic     [        SumW-1:0] grant_cells_d;
  logic     [          SumW:0] supply_q;

  // Everything but the last gates depends on the channel and cell fields, which hfh_seq drives
  // from its stage registers, and the late valid only selects and gates. Lane 1 judges its pool
  // and supply checks both with and without lane 0's cells, so it does not wait for lane 0's answer.
  // A second copy is checked as a hold of its cells and the rest of the other port's packet, and
  // its late flag only picks between the two checks.
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic             own;
      logic             behind;
      logic             within_cap;
      logic [ SumW-1:0] pool;
      logic             pool_alone;
      logic             pool_behind;
      logic             supply_alone;
      logic             supply_behind;
      logic [RoomW-1:0] second_cells;
      logic             second_fits;
      logic             second_reserve;
      logic             second_alone;
      logic             second_behind;

      channel[l] = quota_i[l].channel[ChannelAddrW-1:0];
      cells[l] = quota_i[l].cells;
      hold[l] = quota_valid_i[l] && quota_i[l].op == QUOTA_HOLD;
      commit[l] = quota_valid_i[l] && quota_i[l].op == QUOTA_COMMIT;
      behind = l > 0 && hold[l-1];

      own = pending_q[l].grant && pending_q[l].channel == channel[l];
      reserve_room[l] = own ? pending_q[l].reserve_room : view_q[channel[l]].reserve_room;
      cap_room[l] = own ? pending_q[l].cap_room : view_q[channel[l]].cap_room;

      // first copy
      within_reserve[l] = cells[l] <= reserve_room[l];
      within_cap = RoomW'(cells[l]) <= cap_room[l];
      pool = SumW'(reserve_room[l]) + free_now;
      pool_alone = SumW'(cells[l]) + charges_q <= pool;
      supply_alone = {1'b0, SumW'(cells[l]) + grant_cells_q} <= supply_q && !supply_q[SumW];
      pool_behind = pool_alone;
      supply_behind = supply_alone;
      if (l > 0) begin
        pool_behind = SumW'(cells[l]) + SumW'(cells[l-1]) + charges_q <= pool;
        supply_behind = {1'b0, SumW'(cells[l]) + SumW'(cells[l-1]) + grant_cells_q} <= supply_q &&
            !supply_q[SumW];
      end

      // second copy
      second_cells = RoomW'(cells[l]) + RoomW'(quota_i[l].rest);
      second_fits = !quota_i[l].rest_unbounded && second_cells <= cap_room[l];
      second_reserve = second_cells <= RoomW'(reserve_room[l]);
      second_alone = SumW'(second_cells) + charges_q <= pool;
      second_behind = second_alone;
      if (l > 0) begin
        second_behind = SumW'(second_cells) + SumW'(cells[l-1]) + charges_q <= pool;
      end

      count_ok[l] = quota_second_i[l]
          ? second_fits && (second_reserve || (behind ? second_behind : second_alone))
          : within_cap && (within_reserve[l] || (behind ? pool_behind : pool_alone));
      supply_ok[l] = behind ? supply_behind : supply_alone;
      lane_idle[l] = outstanding_q[l] == '0 && !pending_q[l].grant;

      hold_charge[l] = within_reserve[l] ? '0 : SumW'(cells[l] - reserve_room[l]);
    end
  end

  // A commit for the visited channel is charged against the reserve that the visit leaves,
  // because a charge against the reserve before the visit falls short of the growth of C when
  // the visit lowers it. No hold asks for that channel in the cycle of its commit.
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic [CountW-1:0] target;
      logic [CountW-1:0] reserve_now;
      target = channel_cfg_i[channel[l]].reserve_cells;
      reserve_now = (channel[l] == settle_q) ? settle_idle.reserve : account_q[channel[l]].reserve;
      commit_charge[l] = (target > reserve_now) ? SumW'(target - reserve_now) : '0;
    end
  end

  // A hold that the bank supply does not cover is still granted while the other lane has no
  // cells to write, because a lane writing alone always finds a bank. Lane 0 looks at lane 1's
  // grant and lane 1 only at lane 0's request, so the two answers do not form a loop.
  always_comb begin
    grant[NumLanes-1] = hold[NumLanes-1] && count_ok[NumLanes-1] &&
        (supply_ok[NumLanes-1] || (lane_idle[0] && !hold[0]));
    grant[0] = hold[0] && count_ok[0] &&
        (supply_ok[0] || (lane_idle[NumLanes-1] && !grant[NumLanes-1]));
  end

  // room left by a hold of the channel that the settle scan lowers in this cycle
  logic     [CountW-1:0] settled_reserve_room[NumLanes];
  logic     [ RoomW-1:0] settled_cap_room    [NumLanes];
  // the targets of the lowered account are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  account_t              settle_next;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic [CountW-1:0] taken;
      logic [ RoomW-1:0] limit;
      taken = settle_next.used + cells[l];
      limit = RoomW'(settle_next.reserve) + RoomW'(settle_next.cap);
      settled_reserve_room[l] = (settle_next.reserve > taken) ? settle_next.reserve - taken : '0;
      settled_cap_room[l] = (limit > RoomW'(taken)) ? limit - RoomW'(taken) : '0;
    end
  end

  // what the next cycle needs to know about this one
  always_comb begin
    charges_d = '0;
    grant_charges_d = '0;
    grant_cells_d = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      pending_d[l].grant = grant[l];
      pending_d[l].commit = commit[l];
      pending_d[l].channel = channel[l];
      pending_d[l].cells = cells[l];
      pending_d[l].charge = grant[l] ? hold_charge[l] : (commit[l] ? commit_charge[l] : '0);
      pending_d[l].reserve_room = within_reserve[l] ? reserve_room[l] - cells[l] : '0;
      pending_d[l].cap_room = cap_room[l] - RoomW'(cells[l]);
      if (channel[l] == settle_q) begin
        pending_d[l].reserve_room = smaller(pending_d[l].reserve_room, settled_reserve_room[l]);
        if (settled_cap_room[l] < pending_d[l].cap_room) begin
          pending_d[l].cap_room = settled_cap_room[l];
        end
      end
      pending_d[l].reserve_target = channel_cfg_i[channel[l]].reserve_cells;
      pending_d[l].cap_target = channel_cfg_i[channel[l]].cap_cells;
      pending_d[l].free = free_valid_i[l];
      pending_d[l].free_channel = free_channel_i[l][ChannelAddrW-1:0];
      charges_d = charges_d + pending_d[l].charge;
      grant_charges_d = grant_charges_d + (grant[l] ? hold_charge[l] : '0);
      grant_cells_d = grant_cells_d + (grant[l] ? SumW'(cells[l]) : '0);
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
      charges_q <= '0;
      grant_charges_q <= '0;
      grant_cells_q <= '0;
    end else begin
      pending_q <= pending_d;
      charges_q <= charges_d;
      grant_charges_q <= grant_charges_d;
      grant_cells_q <= grant_cells_d;
    end
  end

  // The supply counts the free cells outside the bank with the most free cells, less every cell
  // granted and not yet written. It only falls by grants, so the register of the previous cycle
  // less the cells granted since is a safe bound.
  logic [SumW:0] supply_d;

  always_comb begin
    supply_d = (SumW + 1)'(spread_i) - {1'b0, grant_cells_q};
    for (int unsigned l = 0; l < NumLanes; l++) begin
      supply_d = supply_d - {1'b0, outstanding_q[l]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        outstanding_q[l] <= '0;
      end
      supply_q <= (SumW + 1)'(CFG.num_cells - CFG.num_cells / CFG.num_banks);
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        outstanding_q[l] <= outstanding_q[l] + (pending_q[l].grant ? SumW'(pending_q[l].cells) : '0) -
            SumW'(write_valid_i[l]);
      end
      supply_q <= supply_d;
    end
  end

  // update from the pending events, one slot per request, per free and for the settle scan
  logic                        slot_valid    [NumSlots];
  logic     [ChannelAddrW-1:0] slot_channel  [NumSlots];
  account_t                    slot_next     [NumSlots];
  view_t                       slot_view     [NumSlots];
  logic     [        SumW-1:0] slot_delta    [NumSlots];
  logic     [      CountW-1:0] settle_asked;
  logic                        use_underflow;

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

    slot_channel[SettleSlot] = settle_q;

    // requests
    room = (free_now > grant_charges_q) ? free_now - grant_charges_q : '0;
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

    // The settle scan lowers the channel it visits in the slot that already updates that
    // channel, or in a slot of its own, so a channel that asks at every visit is still lowered.
    settle_asked = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (hold[l] && channel[l] == settle_q) begin
        settle_asked = cells[l];
      end
    end

    // the visited channel as the scan leaves it without a hold
    settle_idle = account_q[settle_q];
    for (int unsigned s = 0; s < SettleSlot; s++) begin
      if (slot_valid[s] && slot_channel[s] == settle_q) begin
        settle_idle = slot_next[s];
      end
    end
    settle_idle = lowered(settle_idle, '0);
    slot_valid[SettleSlot] = 1'b1;
    slot_next[SettleSlot] = lowered(account_q[settle_q], settle_asked);
    for (int unsigned s = 0; s < SettleSlot; s++) begin
      if (slot_valid[s] && slot_channel[s] == settle_q) begin
        slot_next[s] = lowered(slot_next[s], settle_asked);
        slot_valid[SettleSlot] = 1'b0;
        slot_next[SettleSlot] = slot_next[s];
      end
    end
    settle_next   = slot_next[SettleSlot];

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

  // Committed count and free pool. The sum of a cycle's changes is registered on its own and
  // added in the next cycle, and the counts in use are the registers corrected by that sum.
  assign committed_now = committed_q + delta_q;
  assign free_now = free_q - delta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
      free_q      <= Total;
      delta_q     <= '0;
      settle_q    <= '0;
    end else begin
      logic [SumW-1:0] delta;
      delta = '0;
      for (int unsigned s = 0; s < SettleSlot; s++) begin
        delta = delta + slot_delta[s];
      end
      delta_q     <= delta + slot_delta[SettleSlot];
      committed_q <= committed_now;
      free_q      <= free_now;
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

  assign committed_cells_o = CountW'(committed_now);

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
      committed_before <= committed_now;
      charges_before   <= charges_q;
    end
  end

  committed_count_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_now == committed_sum);

  committed_within_total_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      committed_now <= Total && free_now == Total - committed_now);

  no_channel_above_reserve_and_cap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !over_limit);

  views_follow_accounts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !view_mismatch);

  // the pending charges cover what the pending events add to the committed count
  charges_cover_growth_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> committed_now <= committed_before + charges_before);

  // with this invariant two banks hold free cells whenever both lanes still have cells to write
  supply_covers_both_lanes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lane_idle[0] && !lane_idle[NumLanes-1] |-> !supply_d[SumW]);

  for (genvar l = 0; l < NumLanes; l++) begin : gen_write_check
    write_was_granted_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_valid_i[l] |-> outstanding_q[l] != '0 || pending_q[l].grant);
  end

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
