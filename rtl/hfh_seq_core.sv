module hfh_seq_core
  import hfh_pkg::*;
  import hfh_seq_pkg::*;
#(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned ChannelAddrW = (CFG.num_channels > 1) ? $clog2(CFG.num_channels) : 1
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [TimeW-1:0] time_i,
    input logic tick_i,
    input hfh_pkg::hfh_profile_t profile_i[CFG.num_profiles],
    input hfh_pkg::hfh_channel_cfg_t channel_cfg_i[CFG.num_channels],
    input logic line_up_i[CFG.num_channels][2],
    // stage A: the chosen event and its state read
    input logic event_valid_i,
    input hfh_seq_pkg::event_t event_i,
    // stage C
    output logic quota_valid_o,
    output hfh_pkg::hfh_quota_req_t quota_o,
    output logic quota_second_o,
    input logic quota_grant_i,
    output logic reinject_valid_o,
    output hfh_seq_pkg::event_t reinject_o,
    output logic release_o[NumSources],
    output logic enable_lines_o,
    output logic [ChannelAddrW-1:0] enable_lines_channel_o,
    // stage U
    output logic job_valid_o,
    output hfh_seq_pkg::job_t job_o,
    output logic resolve_valid_o,
    output logic [SourceW-1:0] resolve_source_o,
    output logic [VerdictW-1:0] resolve_index_o,
    output hfh_seq_pkg::verdict_e resolve_verdict_o,
    output logic [2:0] command_valid_o,
    output hfh_pkg::hfh_gap_cmd_t command_o[3],
    output logic recov_valid_o,
    output hfh_pkg::hfh_recov_event_t recov_o,
    output logic stat_valid_o,
    output hfh_pkg::hfh_seq_stat_t stat_o,
    output logic commit_done_o,
    output logic dup_valid_o,
    output logic dup_port_o,
    output logic [ChannelW-1:0] dup_channel_o,
    output hfh_pkg::hfh_line_e dup_line_o,
    output logic [RunCountW-1:0] dup_count_o,
    // stage W
    output logic copy_write_o,
    output logic [ChannelAddrW-1:0] copy_channel_o,
    output hfh_seq_pkg::copy_t copy_o,
    // room accounting and channel outputs
    output logic [2:0] inflight_o,
    output logic [1:0] jobs_ahead_o,
    output logic [2:0] commands_ahead_o,
    output logic enable_o[CFG.num_channels],
    output logic [TickW-1:0] line_timeout_o[CFG.num_channels],
    output hfh_pkg::hfh_channel_status_t status_o[CFG.num_channels]
);

  localparam int unsigned NumChannels = CFG.num_channels;
  localparam int unsigned StateW = $bits(chan_state_t);

  // pipeline registers
  logic                                valid_r_q;
  event_t                              event_r_q;
  logic                                known_r_q;
  logic                                valid_c_q;
  event_t                              event_c_q;
  logic                                known_c_q;
  chan_state_t                         ram_c_q;
  logic             [             3:0] bytes_c_q;
  logic             [   PositionW-1:0] mask_c_q;
  logic             [   PositionW-1:0] first_sequence_c_q;
  logic                                packet_mode_c_q;
  logic                                valid_u_q;
  logic             [    ChannelW-1:0] channel_u_q;
  chan_state_t                         state_u_q;
  logic             [             3:0] bytes_u_q;
  logic                                valid_w_q;
  logic             [    ChannelW-1:0] channel_w_q;
  chan_state_t                         state_w_q;
  logic             [             3:0] bytes_w_q;
  logic                                valid_b1_q;
  logic             [    ChannelW-1:0] channel_b1_q;
  chan_state_t                         state_b1_q;
  logic                                valid_b2_q;
  logic             [    ChannelW-1:0] channel_b2_q;
  chan_state_t                         state_b2_q;

  chan_state_t                         ram_read;
  chan_state_t                         state_c;
  // which later stage holds the channel of the event in stage C, decided a cycle ahead
  logic                                fwd_u_c_q;
  logic                                fwd_w_c_q;
  logic                                fwd_b1_c_q;
  logic                                fwd_b2_c_q;
  logic                                known_q            [NumChannels];
  settings_t                           settings_q         [NumChannels];
  // provisional runs of the two ports and, in packet sequencing, of the recovery input
  run_t                                run_q              [ NumSources];
  logic             [             1:0] run_c;
  logic             [             1:0] other_c;
  run_t                                run_c_read;
  logic                                pending_c;
  // rest of each port's packet in progress
  logic             [PacketFlitsW-1:0] rest_q             [          2];
  logic                                rest_unbounded_q   [          2];
  hfh_quota_req_t                      quota_request;
  rest_step_t                          rest_step_c_q;

  // classify outputs
  chan_state_t                         next_state;
  run_t                                next_run;
  logic                                run_write;
  logic                                job_valid;
  job_t                                job;
  verdict_e                            verdict;
  logic             [             2:0] command_valid;
  hfh_gap_cmd_t                        command            [          3];
  logic                                recov_valid;
  hfh_recov_event_t                    recov;
  logic                                stat_valid;
  hfh_seq_stat_t                       stat;
  logic                                release_c;
  logic                                settings_write;
  settings_t                           settings_next;
  logic                                commit_done;
  logic                                dup_valid;
  logic             [   RunCountW-1:0] dup_count;
  logic                                port_event;
  logic                                run_event;
  logic                                other_down;
  logic             [    ChannelW-1:0] channel_c;

  // ticks for the start of each gap window, so that an expiry of an earlier gap in the same slot
  // is told apart from the expiry of the current one
  logic             [       TickW-1:0] tick_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
    end else if (tick_i) begin
      tick_count_q <= tick_count_q + 1'b1;
    end
  end

  // stage A: state read
  hfh_ram_1r1w #(
      .DEPTH(NumChannels),
      .WIDTH(StateW)
  ) u_state (
      .clk_i       (clk_i),
      .write_i     (valid_w_q),
      .write_addr_i(channel_w_q[ChannelAddrW-1:0]),
      .write_data_i(state_w_q),
      .read_i      (event_valid_i),
      .read_addr_i (event_i.channel[ChannelAddrW-1:0]),
      .read_data_o (ram_read)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r_q  <= 1'b0;
      valid_c_q  <= 1'b0;
      valid_u_q  <= 1'b0;
      valid_w_q  <= 1'b0;
      valid_b1_q <= 1'b0;
      valid_b2_q <= 1'b0;
    end else begin
      valid_r_q  <= event_valid_i;
      valid_c_q  <= valid_r_q;
      valid_u_q  <= valid_c_q;
      valid_w_q  <= valid_u_q;
      valid_b1_q <= valid_w_q;
      valid_b2_q <= valid_b1_q;
    end
  end

  // stage R: read data, profile of the channel
  always_ff @(posedge clk_i) begin
    logic [ProfileW-1:0] profile;
    event_r_q <= event_i;
    known_r_q <= known_q[event_i.channel[ChannelAddrW-1:0]];
    event_c_q <= event_r_q;
    known_c_q <= known_r_q;
    ram_c_q   <= ram_read;
    profile = channel_cfg_i[event_r_q.channel[ChannelAddrW-1:0]].profile;
    bytes_c_q <= profile_i[profile].sequence_bytes;
    mask_c_q <= position_mask(profile_i[profile].sequence_bytes);
    first_sequence_c_q <= profile_i[profile].first_sequence;
    packet_mode_c_q    <= profile_i[profile].packet_sequencing;
  end

  // The channel compares of the forwarding are made in stage R against the stages that the
  // younger events will occupy one cycle later, so stage C only selects.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_u_c_q  <= 1'b0;
      fwd_w_c_q  <= 1'b0;
      fwd_b1_c_q <= 1'b0;
      fwd_b2_c_q <= 1'b0;
    end else begin
      fwd_u_c_q  <= valid_c_q && channel_c == event_r_q.channel;
      fwd_w_c_q  <= valid_u_q && channel_u_q == event_r_q.channel;
      fwd_b1_c_q <= valid_w_q && channel_w_q == event_r_q.channel;
      fwd_b2_c_q <= valid_b1_q && channel_b1_q == event_r_q.channel;
    end
  end

  // stage C: forwarding, youngest first
  assign channel_c = event_c_q.channel;

  always_comb begin
    state_c = known_c_q ? ram_c_q : '0;
    if (fwd_b2_c_q) begin
      state_c = state_b2_q;
    end
    if (fwd_b1_c_q) begin
      state_c = state_b1_q;
    end
    if (fwd_w_c_q) begin
      state_c = state_w_q;
    end
    if (fwd_u_c_q) begin
      state_c = state_u_q;
    end
  end

  // The id compares that send a close to the pending bank are made against every forwarding
  // source, so that they run beside the forwarding instead of after it. They read only the ids
  // and flags of the state and the run.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pending_id(input chan_state_t state, input run_t run);
    return state.synced && run.session != state.session
        && (!state.hold || run.session == state.pending);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign run_c_read = run_q[run_c];

  always_comb begin
    pending_c = known_c_q && pending_id(ram_c_q, run_c_read);
    if (fwd_b2_c_q) begin
      pending_c = pending_id(state_b2_q, run_c_read);
    end
    if (fwd_b1_c_q) begin
      pending_c = pending_id(state_b1_q, run_c_read);
    end
    if (fwd_w_c_q) begin
      pending_c = pending_id(state_w_q, run_c_read);
    end
    if (fwd_u_c_q) begin
      pending_c = pending_id(state_u_q, run_c_read);
    end
  end

  assign port_event = event_c_q.source != SourceRecovery && event_c_q.source != SourceLane;
  assign run_event = event_c_q.source != SourceLane;
  assign run_c = event_c_q.source == SourceRecovery ? 2'd2 : {1'b0, event_c_q.source[0]};
  assign other_c = {1'b0, !event_c_q.source[0]};
  assign other_down = !line_up_i[channel_c[ChannelAddrW-1:0]][!(event_c_q.kind == EV_CLOSE
      ? run_q[run_c].line == LINE_B : event_c_q.message.line == LINE_B)];

  hfh_seq_classify u_classify (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (valid_c_q),
      .event_i         (event_c_q),
      .state_i         (state_c),
      .settings_i      (settings_q[channel_c[ChannelAddrW-1:0]]),
      .mask_i          (mask_c_q),
      .first_sequence_i(first_sequence_c_q),
      .packet_mode_i   (packet_mode_c_q),
      .tick_count_i    (tick_count_q),
      .other_down_i    (other_down),
      .run_i           (run_c_read),
      .pending_id_i    (pending_c),
      .other_run_i     (run_q[other_c]),
      .time_i          (time_i),
      .channel_cfg_i   (channel_cfg_i[channel_c[ChannelAddrW-1:0]]),
      .quota_grant_i   (quota_grant_i),
      .quota_valid_o   (quota_valid_o),
      .quota_o         (quota_request),
      .quota_second_o  (quota_second_o),
      .state_o         (next_state),
      .run_o           (next_run),
      .run_write_o     (run_write),
      .job_valid_o     (job_valid),
      .job_o           (job),
      .verdict_o       (verdict),
      .command_valid_o (command_valid),
      .command_o       (command),
      .recov_valid_o   (recov_valid),
      .recov_o         (recov),
      .stat_valid_o    (stat_valid),
      .stat_o          (stat),
      .reinject_valid_o(reinject_valid_o),
      .reinject_o      (reinject_o),
      .release_o       (release_c),
      .settings_write_o(settings_write),
      .settings_o      (settings_next),
      .enable_lines_o  (enable_lines_o),
      .commit_done_o   (commit_done),
      .dup_valid_o     (dup_valid),
      .dup_count_o     (dup_count)
  );

  assign enable_lines_channel_o = channel_c[ChannelAddrW-1:0];

  // A second copy leaves room for what the other port's packet may still take, which the flit
  // bound of its first message less the cells of its messages so far limits. A saturated bound
  // gives no limit. The rest is kept in flops, so the request reads it without waiting, and its
  // step is prepared in stage R to keep the load on the stage C event register down.
  always_comb begin
    quota_o                = quota_request;
    quota_o.rest           = rest_q[other_c[0]];
    quota_o.rest_unbounded = rest_unbounded_q[other_c[0]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_step_c_q <= '0;
    end else begin
      rest_step_c_q.update <= valid_r_q && event_r_q.kind == EV_MESSAGE
          && event_r_q.source != SourceRecovery && event_r_q.source != SourceLane;
      rest_step_c_q.port <= event_r_q.source[0];
      rest_step_c_q.ends <= event_r_q.message.kind != KIND_MESSAGE || event_r_q.message.aborted
          || event_r_q.message.last_in_packet;
      rest_step_c_q.first <= event_r_q.message.first_in_packet;
      rest_step_c_q.bound <= event_r_q.message.packet_flits;
      rest_step_c_q.cells <= message_cells(event_r_q.message.length);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < 2; p++) begin
        rest_q[p]           <= '0;
        rest_unbounded_q[p] <= 1'b0;
      end
    end else if (valid_c_q && rest_step_c_q.update) begin
      logic [CellW:0] left;
      left = rest_step_c_q.first ? (CellW + 1)'(rest_step_c_q.bound)
                                 : (CellW + 1)'(rest_q[rest_step_c_q.port]);
      if (rest_step_c_q.ends) begin
        rest_q[rest_step_c_q.port]           <= '0;
        rest_unbounded_q[rest_step_c_q.port] <= 1'b0;
      end else begin
        rest_q[rest_step_c_q.port] <= (left > rest_step_c_q.cells)
            ? PacketFlitsW'(left - rest_step_c_q.cells) : '0;
        if (rest_step_c_q.first) begin
          rest_unbounded_q[rest_step_c_q.port] <= rest_step_c_q.bound == '1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumSources; p++) begin
      release_o[p] = release_c && event_c_q.source == SourceW'(p);
    end
  end

  // settings and provisional runs change in stage C
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        settings_q[c] <= '0;
      end
      for (int unsigned p = 0; p < NumSources; p++) begin
        run_q[p] <= '0;
      end
    end else begin
      if (valid_c_q && settings_write) begin
        settings_q[channel_c[ChannelAddrW-1:0]] <= settings_next;
        // a disabled channel loses the runs that have not started to close
        for (int unsigned p = 0; p < NumSources; p++) begin
          if (!settings_next.enable && run_q[p].channel == channel_c && !run_q[p].closing) begin
            run_q[p] <= '0;
          end
        end
      end
      if (valid_c_q && run_write && run_event) begin
        run_q[run_c] <= next_run;
      end
    end
  end

  // stage U
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_o     <= 1'b0;
      resolve_valid_o <= 1'b0;
      command_valid_o <= '0;
      dup_valid_o     <= 1'b0;
      recov_valid_o   <= 1'b0;
      stat_valid_o    <= 1'b0;
      commit_done_o   <= 1'b0;
    end else begin
      job_valid_o     <= valid_c_q && job_valid;
      resolve_valid_o <= valid_c_q && event_c_q.kind == EV_MESSAGE && event_c_q.has_beats;
      command_valid_o <= valid_c_q ? command_valid : '0;
      recov_valid_o   <= valid_c_q && recov_valid;
      stat_valid_o    <= valid_c_q && stat_valid;
      commit_done_o   <= valid_c_q && commit_done;
      dup_valid_o     <= valid_c_q && dup_valid && run_event;
    end
  end

  always_ff @(posedge clk_i) begin
    job_o             <= job;
    resolve_source_o  <= event_c_q.source;
    resolve_index_o   <= event_c_q.verdict;
    resolve_verdict_o <= verdict;
    command_o         <= command;
    dup_port_o        <= event_c_q.source[0];
    dup_channel_o     <= channel_c;
    dup_line_o        <= run_q[run_c].line;
    dup_count_o       <= dup_count;
    recov_o           <= recov;
    stat_o            <= stat;
    channel_u_q       <= channel_c;
    state_u_q         <= next_state;
    bytes_u_q         <= bytes_c_q;
    channel_w_q       <= channel_u_q;
    state_w_q         <= state_u_q;
    bytes_w_q         <= bytes_u_q;
    channel_b1_q      <= channel_w_q;
    state_b1_q        <= state_w_q;
    channel_b2_q      <= channel_b1_q;
    state_b2_q        <= state_b1_q;
  end

  // stage W: write-back, arbiter copies, status
  logic [2:0] gap_count_w;

  always_comb begin
    gap_count_w = '0;
    for (int unsigned i = 0; i < NumGaps; i++) begin
      gap_count_w = gap_count_w + 3'(state_w_q.gaps[i].valid);
    end
  end

  assign copy_write_o   = valid_w_q;
  assign copy_channel_o = channel_w_q[ChannelAddrW-1:0];

  always_comb begin
    copy_o = '0;
    copy_o.valid = settings_q[channel_w_q[ChannelAddrW-1:0]].enable && state_w_q.synced;
    copy_o.arbitration = settings_q[channel_w_q[ChannelAddrW-1:0]].arbitration;
    copy_o.sequence_bytes = bytes_w_q;
    copy_o.session = state_w_q.session;
    copy_o.expected = state_w_q.expected;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        known_q[c]  <= 1'b0;
        status_o[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        status_o[c].line_a_up <= line_up_i[c][0] && settings_q[c].enable;
        status_o[c].line_b_up <= line_up_i[c][1] && settings_q[c].enable;
      end
      if (valid_w_q) begin
        known_q[channel_w_q[ChannelAddrW-1:0]]           <= 1'b1;
        status_o[channel_w_q[ChannelAddrW-1:0]].synced   <= state_w_q.synced;
        status_o[channel_w_q[ChannelAddrW-1:0]].draining <= state_w_q.draining;
        status_o[channel_w_q[ChannelAddrW-1:0]].gaps     <= gap_count_w;
        status_o[channel_w_q[ChannelAddrW-1:0]].epoch    <= state_w_q.epoch;
      end
    end
  end

  // How much the events behind the arbiter may still push: the pushes of stage U, which reach
  // the queues at the next edge, and the most that each event in stages R and C may push. Stage
  // C is counted at its bound and not by its classification, so that the arbiter's choice does
  // not wait for the classify stage and the quota answer.
  assign inflight_o = 3'(valid_r_q) + 3'(valid_c_q);
  assign jobs_ahead_o = 2'(job_valid_o);
  assign commands_ahead_o = 3'(command_valid_o[0]) + 3'(command_valid_o[1])
      + 3'(command_valid_o[2]);

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      enable_o[c]       = settings_q[c].enable;
      line_timeout_o[c] = settings_q[c].line_timeout;
    end
  end

`ifndef SYNTHESIS
  forward_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_c_q |-> fwd_u_c_q == (valid_u_q && channel_u_q == channel_c)
      && fwd_w_c_q == (valid_w_q && channel_w_q == channel_c)
      && fwd_b1_c_q == (valid_b1_q && channel_b1_q == channel_c)
      && fwd_b2_c_q == (valid_b2_q && channel_b2_q == channel_c));

  pending_id_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_c_q |-> pending_c == pending_id(
      state_c, run_c_read
  ));

  close_from_run_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_c_q && event_c_q.kind == EV_CLOSE |-> run_event);

  run_one_channel_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_c_q && port_event && event_c_q.kind == EV_MESSAGE
      && run_q[run_c].open && !event_c_q.message.first_in_packet
      |-> run_q[run_c].channel == channel_c);

  // the recovery input keeps a run only in packet sequencing
  recovery_run_packet_mode_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_c_q && run_write && event_c_q.source == SourceRecovery && next_run.open
      |-> packet_mode_c_q);

  gaps_sorted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_u_q |-> !state_u_q.gaps[1].valid || state_u_q.gaps[0].valid);
`endif

endmodule
