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
  localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned SumW = CellW + 3;
  localparam logic [SumW-1:0] Total = SumW'(CFG.num_cells);

  typedef struct packed {
    logic [CountW-1:0] used;
    logic [CountW-1:0] reserve;
    logic [CountW-1:0] cap;
  } account_t;

  // used cells, effective reserve and cap, and the targets of the last commit
  logic     [CountW-1:0] used_q          [NumChannels];
  logic     [CountW-1:0] reserve_q       [NumChannels];
  logic     [CountW-1:0] cap_q           [NumChannels];
  logic     [CountW-1:0] reserve_target_q[NumChannels];
  logic     [CountW-1:0] cap_target_q    [NumChannels];
  logic     [  SumW-1:0] committed_q;

  // per lane: the requested channel, and a free of another channel
  logic                  request_valid   [   NumLanes];
  logic                  hold            [   NumLanes];
  logic                  commit          [   NumLanes];
  logic     [  SumW-1:0] base            [   NumLanes];
  logic                  grant           [   NumLanes];
  logic                  other_valid     [   NumLanes];
  account_t              request_next    [   NumLanes];
  account_t              other_next      [   NumLanes];
  logic     [  SumW-1:0] request_delta   [   NumLanes];
  logic     [  SumW-1:0] other_delta     [   NumLanes];
  logic     [  SumW-1:0] committed_d;

  function automatic logic [SumW-1:0] larger(input logic [CountW-1:0] a,
                                             input logic [CountW-1:0] b);
    return SumW'((a > b) ? a : b);
  endfunction

  function automatic logic [CountW-1:0] smaller(input logic [CountW-1:0] a,
                                                input logic [CountW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // A lowered reserve or cap follows the use down to its target, so it never cuts below the use.
  // A raised reserve is limited to the committed room left in the pool.
  function automatic account_t account_next(
      input account_t now, input logic [CountW-1:0] add, input logic sub, input logic load,
      input logic [CountW-1:0] reserve_target, input logic [CountW-1:0] cap_target,
      input logic [SumW-1:0] room);
    account_t next;
    logic [SumW-1:0] raised;
    logic [CountW-1:0] above;
    next.used = now.used + add - CountW'(sub);
    if (reserve_target > now.reserve) begin
      raised = larger(now.used, now.reserve) + room;
      if (!load) begin
        next.reserve = now.reserve;
      end else if (raised < SumW'(reserve_target)) begin
        next.reserve = CountW'(raised);
      end else begin
        next.reserve = reserve_target;
      end
    end else begin
      next.reserve = CountW'(larger(reserve_target, smaller(now.reserve, next.used)));
    end
    above = (next.used > next.reserve) ? next.used - next.reserve : '0;
    if (cap_target > now.cap) begin
      next.cap = load ? cap_target : now.cap;
    end else begin
      next.cap = CountW'(larger(cap_target, smaller(now.cap, above)));
    end
    return next;
  endfunction

  // requests, lane 0 first, and lane 1 sees lane 0's effect on the committed count
  always_comb begin
    logic [SumW-1:0] running;
    running = committed_q;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      account_t now;
      logic [ChannelAddrW-1:0] channel;
      logic [CountW-1:0] cells;
      logic [SumW-1:0] wanted;
      logic [SumW-1:0] grow;
      logic [CountW-1:0] reserve_target;
      logic [CountW-1:0] cap_target;
      logic same_free;

      channel = quota_i[l].channel[ChannelAddrW-1:0];
      cells = quota_i[l].cells;
      now = '{used: used_q[channel], reserve: reserve_q[channel], cap: cap_q[channel]};
      request_valid[l] = quota_valid_i[l];
      hold[l] = quota_valid_i[l] && quota_i[l].op == QUOTA_HOLD;
      commit[l] = quota_valid_i[l] && quota_i[l].op == QUOTA_COMMIT;
      base[l] = running;

      wanted = SumW'(now.used) + SumW'(cells);
      grow = ((wanted > SumW'(now.reserve)) ? wanted : SumW'(now.reserve)) -
          larger(now.used, now.reserve);
      grant[l] = hold[l] && (wanted <= SumW'(now.reserve) ||
          (wanted <= SumW'(now.reserve) + SumW'(now.cap) && base[l] + grow <= Total));

      reserve_target = commit[l] ? channel_cfg_i[channel].reserve_cells : reserve_target_q[channel];
      cap_target = commit[l] ? channel_cfg_i[channel].cap_cells : cap_target_q[channel];
      same_free = free_valid_i[l] && free_channel_i[l] == quota_i[l].channel;
      request_next[l] = account_next(
        now,
        grant[l] ? cells : '0,
        same_free,
        commit[l],
        reserve_target,
        cap_target,
        Total - base[l]
      );
      request_delta[l] = larger(request_next[l].used, request_next[l].reserve) -
          larger(now.used, now.reserve);
      if (!request_valid[l]) begin
        request_delta[l] = '0;
      end
      running = running + request_delta[l];
    end
  end

  // frees of a channel that the same lane did not ask for
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      account_t now;
      logic [ChannelAddrW-1:0] channel;
      channel = free_channel_i[l][ChannelAddrW-1:0];
      now = '{used: used_q[channel], reserve: reserve_q[channel], cap: cap_q[channel]};
      other_valid[l] = free_valid_i[l] &&
          !(request_valid[l] && quota_i[l].channel == free_channel_i[l]);
      other_next[l] =
          account_next(now, '0, 1'b1, 1'b0, reserve_target_q[channel], cap_target_q[channel], '0);
      other_delta[l] = other_valid[l] ?
          larger(other_next[l].used, other_next[l].reserve) - larger(now.used, now.reserve) : '0;
    end
  end

  always_comb begin
    committed_d = committed_q;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      committed_d = committed_d + request_delta[l] + other_delta[l];
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : gen_channel
    account_t next;
    logic load;

    always_comb begin
      next = '{used: used_q[c], reserve: reserve_q[c], cap: cap_q[c]};
      load = 1'b0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (request_valid[l] && quota_i[l].channel == ChannelW'(c)) begin
          next = request_next[l];
          load = commit[l];
        end
        if (other_valid[l] && free_channel_i[l] == ChannelW'(c)) begin
          next = other_next[l];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        used_q[c]           <= '0;
        reserve_q[c]        <= '0;
        cap_q[c]            <= '0;
        reserve_target_q[c] <= '0;
        cap_target_q[c]     <= '0;
      end else begin
        used_q[c]    <= next.used;
        reserve_q[c] <= next.reserve;
        cap_q[c]     <= next.cap;
        if (load) begin
          reserve_target_q[c] <= channel_cfg_i[c].reserve_cells;
          cap_target_q[c]     <= channel_cfg_i[c].cap_cells;
        end
      end
    end

    assign channel_cells_o[c] = used_q[c];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else begin
      committed_q <= committed_d;
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_grant
    assign quota_grant_o[l] = grant[l] || commit[l];
  end

  assign committed_cells_o = CountW'(committed_q);

`ifndef SYNTHESIS
  logic [SumW-1:0] committed_sum;
  logic            over_limit;

  always_comb begin
    committed_sum = '0;
    over_limit = 1'b0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      committed_sum = committed_sum + larger(used_q[c], reserve_q[c]);
      if (SumW'(used_q[c]) > SumW'(reserve_q[c]) + SumW'(cap_q[c])) begin
        over_limit = 1'b1;
      end
    end
  end

  committed_count_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_q == committed_sum);

  committed_within_total_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_q <= Total);

  no_channel_above_reserve_and_cap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !over_limit);

  lanes_name_distinct_channels_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      NumLanes < 2 || !(quota_valid_i[0] && quota_valid_i[NumLanes-1] &&
                        quota_i[0].channel == quota_i[NumLanes-1].channel));

  for (genvar l = 0; l < NumLanes; l++) begin : gen_free_check
    free_within_use_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        free_valid_i[l] |-> used_q[free_channel_i[l][ChannelAddrW-1:0]] != '0);
  end
`endif

endmodule
