module hfh_regs_port
  import hfh_pkg::*;
  import hfh_regs_pkg::*;
#(
    parameter hfh_cfg_t CFG = HFH_CFG
) (
    input  logic                             clk_i,
    // the assertions sample the reset to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // each unit reads only the access fields it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_regs_access_t                 access_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             exec_i,
    output logic             [LiteDataW-1:0] read_data_o,
    output hfh_regs_cause_t                  cause_o,
    input  logic                             global_enable_i,
    output logic                             port_enable_o    [   CFG.num_ports],
    output logic                             group_cmd_valid_o[   CFG.num_ports],
    output hfh_group_cmd_t                   group_cmd_o      [   CFG.num_ports],
    input  logic                             group_cmd_ready_i[   CFG.num_ports],
    input  logic                             group_rsp_valid_i[   CFG.num_ports],
    input  hfh_group_rsp_t                   group_rsp_i      [   CFG.num_ports],
    output logic                             channel_lane_o   [CFG.num_channels]
);

  localparam int unsigned Ports = CFG.num_ports;
  localparam int unsigned Channels = CFG.num_channels;
  localparam int unsigned PortSelW = $clog2(Ports);
  localparam int unsigned ChannelSelW = $clog2(Channels);
  localparam int unsigned TableEntries = CFG.group_sets * CFG.group_ways + CFG.stash_entries;
  localparam int unsigned MapCountW = $clog2(2 * TableEntries + 1);

  typedef enum logic [2:0] {
    SeqIdle,
    SeqCheck,
    SeqIssue,
    SeqWait,
    SeqDone
  } seq_state_e;

  // port registers
  logic                           enable_q        [   Ports];
  hfh_group_key_t                 key_q           [   Ports];
  logic           [ ChannelW-1:0] target_channel_q[   Ports];
  logic                           target_line_q   [   Ports];
  hfh_group_cmd_t                 command_q       [   Ports];
  logic                           busy_q          [   Ports];
  logic           [          2:0] status_q        [   Ports];
  logic           [ ChannelW-1:0] status_channel_q[   Ports];
  logic                           status_line_q   [   Ports];

  // entries per channel, all on the pair of its lane by the pair rule
  logic           [MapCountW-1:0] map_count_q     [Channels];
  logic                           lane_q          [Channels];

  logic                           port_access;
  logic           [ PortSelW-1:0] port;

  assign port_access = access_i.block == BLOCK_PORT && 32'(access_i.index) < Ports;
  assign port = PortSelW'(access_i.index);

  // sequencer state
  seq_state_e                       state_q;
  logic           [   PortSelW-1:0] sel_q;
  logic           [   PortSelW-1:0] next_q;
  hfh_group_cmd_t                   issue_q;
  logic                             lookup_first_q;
  logic           [ChannelSelW-1:0] found_channel_q;
  logic           [            2:0] done_status_q;
  logic           [   ChannelW-1:0] done_channel_q;
  logic                             done_line_q;
  logic                             pair_q;

  logic                             pick_valid;
  logic           [   PortSelW-1:0] pick;

  // round robin over ports with a command waiting
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int unsigned k = 0; k < Ports; k++) begin
      logic [PortSelW-1:0] candidate;
      candidate = PortSelW'((32'(next_q) + k) % Ports);
      if (!pick_valid && busy_q[candidate]) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
  end

  logic [ChannelSelW-1:0] issue_channel;
  assign issue_channel = ChannelSelW'(32'(issue_q.channel));

  logic rsp_valid;
  hfh_group_rsp_t rsp;
  logic cmd_ready;

  assign rsp_valid = group_rsp_valid_i[sel_q];
  assign rsp = group_rsp_i[sel_q];
  assign cmd_ready = group_cmd_ready_i[sel_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SeqIdle;
      sel_q           <= '0;
      next_q          <= '0;
      issue_q         <= '0;
      lookup_first_q  <= 1'b0;
      found_channel_q <= '0;
      done_status_q   <= '0;
      done_channel_q  <= '0;
      done_line_q     <= 1'b0;
      pair_q          <= 1'b0;
    end else begin
      case (state_q)
        SeqIdle: begin
          if (pick_valid) begin
            state_q <= SeqCheck;
            sel_q   <= pick;
            next_q  <= PortSelW'((32'(pick) + 1) % Ports);
            issue_q <= command_q[pick];
            pair_q  <= pick[PortSelW-1];
          end
        end
        SeqCheck: begin
          state_q <= SeqIssue;
          lookup_first_q <= issue_q.op == GROUP_DELETE;
          if (issue_q.op == GROUP_DELETE) begin
            issue_q.op <= GROUP_LOOKUP;
          end
          if (issue_q.op == GROUP_INSERT && map_count_q[issue_channel] != '0 &&
              lane_q[issue_channel] != pair_q) begin
            state_q        <= SeqDone;
            done_status_q  <= GroupPair;
            done_channel_q <= '0;
            done_line_q    <= 1'b0;
          end
        end
        SeqIssue: begin
          if (cmd_ready) begin
            state_q <= SeqWait;
          end
        end
        SeqWait: begin
          if (rsp_valid) begin
            if (lookup_first_q && rsp.status == GROUP_OK) begin
              // a delete looks up the channel first, so the entry count can follow it
              state_q         <= SeqIssue;
              lookup_first_q  <= 1'b0;
              issue_q.op      <= GROUP_DELETE;
              found_channel_q <= ChannelSelW'(32'(rsp.channel));
            end else begin
              state_q        <= SeqDone;
              done_status_q  <= {1'b0, rsp.status};
              done_channel_q <= rsp.channel;
              done_line_q    <= rsp.line;
            end
          end
        end
        SeqDone: state_q <= SeqIdle;
        default: state_q <= SeqIdle;
      endcase
    end
  end

  // entry counts and lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        map_count_q[c] <= '0;
        lane_q[c]      <= 1'b0;
      end
    end else if (state_q == SeqWait && rsp_valid && rsp.status == GROUP_OK) begin
      if (issue_q.op == GROUP_INSERT) begin
        map_count_q[issue_channel] <= map_count_q[issue_channel] + 1'b1;
        lane_q[issue_channel]      <= pair_q;
      end else if (issue_q.op == GROUP_DELETE) begin
        map_count_q[found_channel_q] <= map_count_q[found_channel_q] - 1'b1;
      end
    end
  end

  // port registers
  logic write_port;
  assign write_port = exec_i && access_i.write && port_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        enable_q[p]         <= 1'b0;
        key_q[p]            <= '0;
        target_channel_q[p] <= '0;
        target_line_q[p]    <= 1'b0;
        command_q[p]        <= '0;
        busy_q[p]           <= 1'b0;
        status_q[p]         <= '0;
        status_channel_q[p] <= '0;
        status_line_q[p]    <= 1'b0;
      end
    end else begin
      for (int unsigned p = 0; p < Ports; p++) begin
        if (write_port && port == PortSelW'(p)) begin
          case (access_i.offset)
            PortControl:      enable_q[p] <= access_i.data[0];
            PortGroupAddress: key_q[p].address <= access_i.data;
            PortGroupUdpPort: key_q[p].udp_port <= access_i.data[15:0];
            PortGroupTarget: begin
              target_channel_q[p] <= access_i.data[ChannelW-1:0];
              target_line_q[p]    <= access_i.data[8];
            end
            PortGroupCommand: begin
              if (hfh_group_op_e'(access_i.data[1:0]) != GROUP_NOP) begin
                busy_q[p]            <= 1'b1;
                command_q[p].op      <= hfh_group_op_e'(access_i.data[1:0]);
                command_q[p].key     <= key_q[p];
                command_q[p].channel <= target_channel_q[p];
                command_q[p].line    <= target_line_q[p];
              end
            end
            default:          ;
          endcase
        end
        if (state_q == SeqDone && sel_q == PortSelW'(p)) begin
          busy_q[p]           <= 1'b0;
          status_q[p]         <= done_status_q;
          status_channel_q[p] <= done_channel_q;
          status_line_q[p]    <= done_line_q;
        end
      end
    end
  end

  // checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_o <= '0;
    end else begin
      cause_o <= '0;
      if (access_i.write && port_access) begin
        case (access_i.offset)
          PortGroupTarget:
          cause_o[ErrValue] <= 32'(access_i.data[ChannelW-1:0]) >= Channels ||
                                               access_i.data[7:ChannelW] != '0;
          PortGroupCommand: cause_o[ErrBusy] <= busy_q[port];
          default: ;
        endcase
      end
    end
  end

  // read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_o <= '0;
    end else begin
      read_data_o <= '0;
      if (port_access) begin
        case (access_i.offset)
          PortControl:      read_data_o[0] <= enable_q[port];
          PortGroupAddress: read_data_o <= key_q[port].address;
          PortGroupUdpPort: read_data_o[15:0] <= key_q[port].udp_port;
          PortGroupTarget: begin
            read_data_o[ChannelW-1:0] <= target_channel_q[port];
            read_data_o[8]            <= target_line_q[port];
          end
          PortGroupStatus: begin
            read_data_o[2:0]         <= status_q[port];
            read_data_o[8+:ChannelW] <= status_channel_q[port];
            read_data_o[16]          <= status_line_q[port];
            read_data_o[31]          <= busy_q[port];
          end
          default:          ;
        endcase
      end
    end
  end

  // outputs
  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      port_enable_o[p]     = global_enable_i && enable_q[p];
      group_cmd_valid_o[p] = state_q == SeqIssue && sel_q == PortSelW'(p);
      group_cmd_o[p]       = issue_q;
    end
    for (int unsigned c = 0; c < Channels; c++) begin
      channel_lane_o[c] = lane_q[c];
    end
  end

  // assertions
`ifndef SYNTHESIS
  rsp_only_when_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   group_rsp_valid_i[sel_q] |-> state_q == SeqWait);

  command_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == SeqIssue && !cmd_ready |=> state_q == SeqIssue && $stable(
      issue_q
  ));

  no_count_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == SeqWait && rsp_valid && rsp.status == GROUP_OK &&
                   issue_q.op == GROUP_DELETE |->
                   map_count_q[found_channel_q] != '0 && lane_q[found_channel_q] == pair_q);

  pair_rule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == SeqWait && rsp_valid && rsp.status == GROUP_OK &&
                   issue_q.op == GROUP_INSERT |->
                   map_count_q[issue_channel] == '0 || lane_q[issue_channel] == pair_q);
`endif

endmodule
