module hfh_recov_alloc
  import hfh_pkg::*;
  import hfh_recov_pkg::*;
#(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned ContextIndexW = $clog2(CFG.num_contexts),
    localparam int unsigned SlotIndexW = $clog2(CFG.num_channels * 4)
) (
    input  logic                                  clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                  seq_event_valid_i[   CFG.num_lanes],
    input  hfh_recov_event_t                      seq_event_i      [   CFG.num_lanes],
    input  hfh_channel_cfg_t                      channel_cfg_i    [CFG.num_channels],
    input  ctx_state_e                            state_i          [CFG.num_contexts],
    input  logic              [     ReserveW-1:0] units_i          [CFG.num_contexts],
    input  logic                                  release_i        [CFG.num_contexts],
    output logic                                  alloc_go_o,
    output logic              [ContextIndexW-1:0] alloc_index_o,
    output logic              [   SlotIndexW-1:0] alloc_slot_o,
    output logic                                  alloc_snapshot_o,
    output channel_settings_t                     settings_o       [CFG.num_channels]
);

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumContexts = CFG.num_contexts;
  localparam int unsigned NumChannels = CFG.num_channels;
  localparam int unsigned ChannelIndexW = $clog2(NumChannels);
  localparam int unsigned NumSlots = NumChannels * 4;
  localparam int unsigned GroupSize = 16;
  localparam int unsigned NumGroups = NumSlots / GroupSize;
  localparam int unsigned GroupW = NumGroups > 1 ? $clog2(NumGroups) : 1;

  function automatic logic [SlotIndexW-1:0] slot_index(input logic [ChannelIndexW-1:0] channel,
                                                       input logic [GapW-1:0] slot);
    return {channel, slot};
  endfunction

  // slot events from the lanes
  logic [NumSlots-1:0] pending_set;
  logic [NumSlots-1:0] pending_clear;
  logic [NumSlots-1:0] pending_set_snapshot;

  always_comb begin
    pending_set          = '0;
    pending_clear        = '0;
    pending_set_snapshot = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      logic [SlotIndexW-1:0] at;
      at = slot_index(seq_event_i[l].channel[ChannelIndexW-1:0], seq_event_i[l].slot);
      if (seq_event_valid_i[l]) begin
        case (seq_event_i[l].kind)
          RECOV_PENDING: begin
            pending_set[at]          = 1'b1;
            pending_set_snapshot[at] = seq_event_i[l].snapshot;
          end
          RECOV_CLOSED: begin
            pending_clear[at] = 1'b1;
          end
          RECOV_CANCEL: begin
            for (int unsigned s = 0; s < 4; s++) begin
              pending_clear[slot_index(seq_event_i[l].channel[ChannelIndexW-1:0], GapW'(s))] = 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // pending slots and channel settings
  logic              [NumSlots-1:0] pending_q;
  logic              [NumSlots-1:0] pending_snapshot_q;
  channel_settings_t                settings_q         [NumChannels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q          <= '0;
      pending_snapshot_q <= '0;
      for (int unsigned ch = 0; ch < NumChannels; ch++) begin
        settings_q[ch] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (pending_set[s]) begin
          pending_q[s]          <= 1'b1;
          pending_snapshot_q[s] <= pending_set_snapshot[s];
        end else if (pending_clear[s] || (alloc_go_o && alloc_slot_o == SlotIndexW'(s))) begin
          pending_q[s] <= 1'b0;
        end
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (seq_event_valid_i[l] && seq_event_i[l].kind == RECOV_COMMIT) begin
          settings_q[seq_event_i[l].channel[ChannelIndexW-1:0]] <= '{
              recovery: channel_cfg_i[seq_event_i[l].channel[ChannelIndexW-1:0]].recovery,
              request_timeout:
              channel_cfg_i[
              seq_event_i[l].channel[ChannelIndexW-1:0]
              ].request_timeout,
              retries: channel_cfg_i[seq_event_i[l].channel[ChannelIndexW-1:0]].retries
          };
        end
      end
    end
  end

  assign settings_o = settings_q;

  // round robin group pick, registered ahead of the pick within the group
  logic [NumGroups-1:0] group_any;
  logic [   GroupW-1:0] group_pointer_q;
  logic                 group_valid_q;
  logic [   GroupW-1:0] group_q;
  logic                 group_found;
  logic [   GroupW-1:0] group_pick;

  always_comb begin
    logic found_after;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_any[g] = |pending_q[g*GroupSize+:GroupSize];
    end
    group_found = 1'b0;
    found_after = 1'b0;
    group_pick  = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (group_any[g] && !group_found) begin
        group_found = 1'b1;
        group_pick  = GroupW'(g);
      end
    end
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (group_any[g] && !found_after && GroupW'(g) >= group_pointer_q) begin
        found_after = 1'b1;
        group_pick  = GroupW'(g);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_pointer_q <= '0;
      group_valid_q   <= 1'b0;
      group_q         <= '0;
    end else begin
      group_valid_q <= group_found;
      group_q       <= group_pick;
      if (group_found) begin
        group_pointer_q <= group_pick + GroupW'(1);
      end
    end
  end

  // slot within the group and a free context
  always_comb begin
    logic [GroupSize-1:0] live;
    logic                 slot_found;
    logic                 free_found;
    live = pending_q[group_q*GroupSize+:GroupSize] & ~pending_clear[group_q*GroupSize+:GroupSize];
    slot_found = 1'b0;
    alloc_slot_o = '0;
    for (int unsigned s = 0; s < GroupSize; s++) begin
      if (live[s] && !slot_found) begin
        slot_found   = 1'b1;
        alloc_slot_o = SlotIndexW'(group_q * GroupSize + s);
      end
    end
    free_found    = 1'b0;
    alloc_index_o = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      if (!free_found && state_i[c] == CTX_FREE && units_i[c] == '0 && !release_i[c]) begin
        free_found    = 1'b1;
        alloc_index_o = ContextIndexW'(c);
      end
    end
    alloc_go_o = group_valid_q && slot_found && free_found;
  end

  assign alloc_snapshot_o = pending_snapshot_q[alloc_slot_o];

`ifndef SYNTHESIS
  alloc_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_go_o |-> pending_q[alloc_slot_o]);

  alloc_free_context_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_go_o |-> state_i[alloc_index_o] == CTX_FREE);
`endif

endmodule
