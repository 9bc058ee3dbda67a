module hfh_gap_drain #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned NumChannels = CFG.num_channels,
    localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1,
    localparam int unsigned JobDepth = 16,
    localparam int unsigned JobCountW = $clog2(JobDepth + 1)
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // drain lists, appended by placements and commands
    input  logic                          append_valid_i,
    input  logic [      ChannelAddrW-1:0] append_channel_i,
    input  logic                          append_bank_i,
    input  logic [    hfh_pkg::CellW-1:0] append_head_i,
    input  logic [    hfh_pkg::CellW-1:0] append_tail_i,
    input  logic [hfh_pkg::PositionW-1:0] append_position_i,
    input  logic [    hfh_pkg::CellW-1:0] append_skip_i,
    input  logic [   hfh_pkg::EpochW-1:0] append_epoch_i,
    input  logic [                   7:0] append_cells_i,
    output logic [                   1:0] list_valid_o     [NumChannels],
    output logic [    hfh_pkg::CellW-1:0] list_head_o      [NumChannels][2],
    output logic [    hfh_pkg::CellW-1:0] list_tail_o      [NumChannels][2],
    input  logic                          swap_valid_i,
    input  logic [      ChannelAddrW-1:0] swap_channel_i,
    input  logic [hfh_pkg::PositionW-1:0] swap_position_i,
    input  logic [   hfh_pkg::EpochW-1:0] swap_epoch_i,
    input  logic                          flush_valid_i,
    input  logic [      ChannelAddrW-1:0] flush_channel_i,
    input  logic [                   1:0] flush_banks_i,
    input  logic                          stop_valid_i,
    input  logic [      ChannelAddrW-1:0] stop_channel_i,
    output logic                          busy_o,
    output logic [      ChannelAddrW-1:0] busy_channel_o,

    // chains to free
    input  logic                      discard_valid_i,
    input  logic [hfh_pkg::CellW-1:0] discard_head_i,
    input  logic [hfh_pkg::CellW-1:0] discard_tail_i,
    input  logic [  ChannelAddrW-1:0] discard_channel_i,
    output logic [     JobCountW-1:0] discard_room_o,
    input  logic                      link_busy_i,

    // settings
    input hfh_pkg::hfh_profile_t                              profile_i        [CFG.num_profiles],
    input logic                       [hfh_pkg::ProfileW-1:0] channel_profile_i[     NumChannels],
    input hfh_pkg::hfh_subscription_t                         subscription_i   [     NumChannels],
    input logic                                               ring_backlog_i   [   CFG.num_rings],
    input logic                                               space_ok_i       [   CFG.num_rings],
    input logic                                               ring_record_i    [   CFG.num_rings],

    // lane output
    output logic               drain_valid_o,
    output hfh_pkg::hfh_flit_t drain_flit_o,
    input  logic               drain_ready_i,

    // hfh_buf reads and frees
    output logic                                         cell_read_valid_o,
    output logic                    [hfh_pkg::CellW-1:0] cell_read_cell_o,
    input  logic                                         cell_read_ready_i,
    input  logic                    [hfh_pkg::CellW-1:0] cell_link_i,
    input  logic                                         cell_data_valid_i,
    input  hfh_pkg::hfh_cell_t                           cell_data_i,
    output logic                                         cell_free_valid_o,
    output hfh_pkg::hfh_cell_free_t                      cell_free_o,

    // drain reports
    output logic                    report_valid_o,
    output hfh_pkg::hfh_gap_event_t report_o,
    input  logic                    report_ready_i
);

  import hfh_pkg::*;

  function automatic logic [ChannelW-1:0] channel_field(input logic [ChannelAddrW-1:0] channel);
    logic [ChannelW-1:0] field;
    field = '0;
    field[ChannelAddrW-1:0] = channel;
    return field;
  endfunction

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned Budget = 32;
  localparam int unsigned BudgetW = $clog2(Budget + 1);
  localparam int unsigned CellsW = 8;
  localparam logic [PositionW-1:0] One = 1;

  function automatic logic [PositionW-1:0] position_mask(input logic [3:0] bytes);
    logic [PositionW-1:0] mask;
    mask = '1;
    if (bytes != 4'd0 && bytes < 4'd8) begin
      mask = ~({PositionW{1'b1}} << {bytes, 3'b000});
    end
    return mask;
  endfunction

  // cells of an item, max(1, ceil(length / 64)), saturated at the field width
  function automatic logic [CellsW-1:0] item_cells(input logic [LengthW-1:0] length);
    logic [LengthW-1:0] cells;
    cells = (length + LengthW'(BeatBytes - 1)) / LengthW'(BeatBytes);
    if (cells == '0) begin
      return CellsW'(1);
    end
    return (cells > LengthW'({CellsW{1'b1}})) ? {CellsW{1'b1}} : CellsW'(cells);
  endfunction

  typedef struct packed {
    logic                    walker;
    logic [ChannelAddrW-1:0] channel;
    logic [CellW-1:0]        address;
    logic                    list_end;
  } tag_t;

  typedef struct packed {
    hfh_flit_t               flit;
    logic [ChannelAddrW-1:0] channel;
    logic                    list_end;
  } out_entry_t;

  typedef struct packed {
    logic [CellW-1:0]        head;
    logic [CellW-1:0]        tail;
    logic [ChannelAddrW-1:0] channel;
  } job_t;

  // drain lists
  logic           [             1:0] list_valid_q   [NumChannels];
  logic           [       CellW-1:0] list_head_q    [NumChannels] [2];
  logic           [       CellW-1:0] list_tail_q    [NumChannels] [2];
  logic                              bank_q         [NumChannels];
  logic           [   PositionW-1:0] position_q     [NumChannels];
  logic           [      EpochW-1:0] epoch_q        [NumChannels];
  logic           [       CellW-1:0] skip_q         [NumChannels];
  logic                              report_q       [NumChannels];
  logic           [      IndexW-1:0] report_index_q [NumChannels];
  logic                              report_step_q  [NumChannels];
  logic                              report_last_q  [NumChannels];

  // engine
  logic                              active_q;
  logic           [ChannelAddrW-1:0] channel_q;
  logic                              follow_q;
  logic                              stopping_q;
  logic           [     BudgetW-1:0] budget_q;
  logic           [      CellsW-1:0] left_q;
  hfh_item_t                         item_q;
  logic                              engine_want;
  logic                              read_follow;
  logic           [       CellW-1:0] read_stored;
  logic           [       CellW-1:0] engine_address;
  logic                              engine_take;
  logic                              take_tail;
  logic                              leave;

  // walker
  logic                              job_active_q;
  job_t                              job_q;
  logic                              walk_follow_q;
  logic                              walker_want;
  logic           [       CellW-1:0] walker_address;
  logic                              walker_take;
  job_t                              jobs_q         [   JobDepth];
  logic           [   JobCountW-1:0] job_count_q;

  // reads in flight, the data returns two cycles after the read
  logic                              tag_valid_q    [          2];
  tag_t                              tag_q          [          2];
  logic           [             1:0] inflight;

  // output queue
  out_entry_t                        out_q          [   OutDepth];
  logic           [   OutCountW-1:0] out_count_q;
  logic                              out_push;
  out_entry_t                        out_new;
  logic                              out_pop;

  // pause
  logic                              paused         [NumChannels];
  logic                              waiting        [NumChannels];

  logic                              ready_channel  [NumChannels];
  logic                              pick_found;
  logic           [ChannelAddrW-1:0] pick_channel;
  logic           [ChannelAddrW-1:0] pick_start_q;
  logic                              any_other;

  logic                              returned;
  tag_t                              returned_tag;
  logic                              return_first;
  logic           [      CellsW-1:0] return_left;
  logic           [   PositionW-1:0] return_mask;
  logic                              return_packet;
  logic                              return_engine;
  logic                              return_end;
  logic                              return_drop;

  logic                              report_valid_q;
  hfh_gap_event_t                    report_event_q;
  logic                              report_found;
  logic           [ChannelAddrW-1:0] report_channel;

  assign inflight = 2'(tag_valid_q[0]) + 2'(tag_valid_q[1]);

  // drain pause, by ring backlog with credits and turns
  hfh_gap_pause #(
      .CFG(CFG)
  ) u_pause (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .subscription_i  (subscription_i),
      .ring_backlog_i  (ring_backlog_i),
      .space_ok_i      (space_ok_i),
      .ring_record_i   (ring_record_i),
      .take_i          (engine_take),
      .take_channel_i  (channel_q),
      .append_i        (append_valid_i && append_bank_i == bank_q[append_channel_i]),
      .append_channel_i(append_channel_i),
      .append_cells_i  (append_cells_i),
      .waiting_i       (waiting),
      .paused_o        (paused)
  );

  for (genvar c = 0; c < NumChannels; c++) begin : gen_ready
    assign waiting[c] = list_valid_q[c][bank_q[c]];

    always_comb begin
      ready_channel[c] = list_valid_q[c][bank_q[c]] && !paused[c] &&
          !(stop_valid_i && stop_channel_i == ChannelAddrW'(c));
    end
  end

  // round robin over channels ready to drain
  always_comb begin
    pick_found   = 1'b0;
    pick_channel = pick_start_q;
    any_other    = 1'b0;
    for (int unsigned step = 0; step < NumChannels; step++) begin
      logic [ChannelAddrW-1:0] c;
      c = pick_start_q + ChannelAddrW'(step);
      if (ready_channel[c] && !pick_found) begin
        pick_found   = 1'b1;
        pick_channel = c;
      end
    end
    for (int unsigned c = 0; c < NumChannels; c++) begin
      if (ready_channel[c] && ChannelAddrW'(c) != channel_q) begin
        any_other = 1'b1;
      end
    end
  end

  // engine reads
  always_comb begin
    logic bank;
    logic room;
    bank = bank_q[channel_q];
    room = 32'(out_count_q) + 32'(inflight) < OutDepth;
    engine_address = follow_q ? cell_link_i : list_head_q[channel_q][bank];
    engine_want = 1'b0;
    if (active_q && room && !link_busy_i && list_valid_q[channel_q][bank]) begin
      if (!stopping_q) begin
        engine_want = 1'b1;
      end else if (inflight == '0 && left_q != '0) begin
        // the item in progress is finished before the engine leaves
        engine_want = 1'b1;
      end
    end
    walker_address = walk_follow_q ? cell_link_i : job_q.head;
    walker_want = job_active_q && !engine_want && !link_busy_i;
    cell_read_valid_o = engine_want || walker_want;
    // the returned link is selected last, because it arrives late from hfh_buf
    read_follow = engine_want ? follow_q : walk_follow_q;
    read_stored = engine_want ? list_head_q[channel_q][bank] : job_q.head;
    cell_read_cell_o = read_follow ? cell_link_i : read_stored;
  end

  // taken reads, kept apart from the request so that the ready path does not loop back
  assign engine_take = engine_want && cell_read_ready_i;
  assign walker_take = walker_want && cell_read_ready_i;
  assign take_tail = engine_take && engine_address == list_tail_q[channel_q][bank_q[channel_q]];
  assign leave = paused[channel_q] || (stop_valid_i && stop_channel_i == channel_q) ||
      (budget_q == '0 && any_other) || take_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      channel_q    <= '0;
      follow_q     <= 1'b0;
      stopping_q   <= 1'b0;
      budget_q     <= '0;
      pick_start_q <= '0;
    end else begin
      follow_q <= engine_take && !take_tail;
      if (!active_q) begin
        if (pick_found) begin
          active_q     <= 1'b1;
          channel_q    <= pick_channel;
          stopping_q   <= 1'b0;
          budget_q     <= BudgetW'(Budget);
          pick_start_q <= pick_channel + 1'b1;
        end
      end else begin
        if (engine_take && budget_q != '0) begin
          budget_q <= budget_q - 1'b1;
        end
        if (leave || !list_valid_q[channel_q][bank_q[channel_q]]) begin
          stopping_q <= 1'b1;
        end
        if ((stopping_q || !list_valid_q[channel_q][bank_q[channel_q]]) && inflight == '0 &&
            !engine_take && left_q == '0) begin
          active_q   <= 1'b0;
          stopping_q <= 1'b0;
        end
      end
    end
  end

  // walker over discarded chains
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q  <= 1'b0;
      job_q         <= '0;
      walk_follow_q <= 1'b0;
      job_count_q   <= '0;
    end else begin
      logic [JobCountW-1:0] count;
      logic take_job;
      count = job_count_q;
      take_job = 1'b0;
      walk_follow_q <= 1'b0;
      if (walk_follow_q && !walker_take) begin
        job_q.head <= cell_link_i;
      end
      if (walker_take) begin
        if (walker_address == job_q.tail) begin
          job_active_q <= 1'b0;
        end else begin
          walk_follow_q <= 1'b1;
        end
      end
      if ((!job_active_q || (walker_take && walker_address == job_q.tail)) && count != '0) begin
        take_job = 1'b1;
        job_active_q  <= 1'b1;
        job_q         <= jobs_q[0];
        walk_follow_q <= 1'b0;
      end
      if (take_job) begin
        for (int unsigned i = 0; i + 1 < JobDepth; i++) begin
          jobs_q[i] <= jobs_q[i+1];
        end
        count = count - 1'b1;
      end
      if (discard_valid_i) begin
        jobs_q[count[$clog2(
            JobDepth
        )-1:0]] <=
        '{head: discard_head_i, tail: discard_tail_i, channel: discard_channel_i};
        count = count + 1'b1;
      end
      job_count_q <= count;
    end
  end

  assign discard_room_o = JobCountW'(JobDepth) - job_count_q;

  // tags of reads in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q[0] <= 1'b0;
      tag_valid_q[1] <= 1'b0;
      tag_q[0]       <= '0;
      tag_q[1]       <= '0;
    end else begin
      tag_valid_q[0] <= engine_take || walker_take;
      tag_q[0] <= '{
          walker: !engine_take,
          channel: engine_take ? channel_q : job_q.channel,
          address: cell_read_cell_o,
          list_end: take_tail
      };
      tag_valid_q[1] <= tag_valid_q[0];
      tag_q[1] <= tag_q[0];
    end
  end

  // returned cells become flits and are freed
  always_comb begin
    logic [ProfileW-1:0] profile;
    returned = tag_valid_q[1];
    returned_tag = tag_q[1];
    profile = channel_profile_i[returned_tag.channel];
    return_mask = position_mask(profile_i[profile].sequence_bytes);
    return_packet = profile_i[profile].packet_sequencing;
    return_first = left_q == '0;
    return_left = return_first ? item_cells(cell_data_i.desc.length) - 1'b1 : left_q - 1'b1;
    return_engine = returned && !returned_tag.walker;
    return_end          = return_left == '0 && (!return_packet ||
        (return_first ? cell_data_i.desc.last_in_packet : item_q.last_in_packet));
    return_drop = skip_q[returned_tag.channel] != '0;

    out_new = '0;
    out_new.channel = returned_tag.channel;
    out_new.list_end = returned_tag.list_end;
    out_new.flit.sop = return_first;
    out_new.flit.eop = return_left == '0;
    out_new.flit.urgent = 1'b0;
    out_new.flit.data = cell_data_i.data;
    if (return_first) begin
      out_new.flit.item.kind            = KIND_MESSAGE;
      out_new.flit.item.channel         = channel_field(returned_tag.channel);
      out_new.flit.item.line            = cell_data_i.desc.line;
      out_new.flit.item.position        = position_q[returned_tag.channel];
      out_new.flit.item.position_last   = position_q[returned_tag.channel];
      out_new.flit.item.index           = cell_data_i.desc.index;
      out_new.flit.item.timestamp       = cell_data_i.desc.timestamp;
      out_new.flit.item.length          = cell_data_i.desc.length;
      out_new.flit.item.epoch           = epoch_q[returned_tag.channel];
      out_new.flit.item.packet_mode     = return_packet;
      out_new.flit.item.first_in_packet = cell_data_i.desc.first_in_packet;
      out_new.flit.item.last_in_packet  = cell_data_i.desc.last_in_packet;
      out_new.flit.item.delivery_drop   = 1'b0;
      out_new.flit.item.packet_flits    = cell_data_i.desc.packet_flits;
    end else begin
      out_new.flit.item = item_q;
    end
    out_push = return_engine && !return_drop;

    cell_free_valid_o = returned;
    cell_free_o.address = returned_tag.address;
    cell_free_o.channel = channel_field(returned_tag.channel);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      item_q <= '0;
    end else if (return_engine) begin
      left_q <= return_left;
      item_q <= out_new.flit.item;
    end
  end

  // output queue
  assign out_pop = drain_valid_o && drain_ready_i;
  assign drain_valid_o = out_count_q != '0;
  assign drain_flit_o = out_q[0].flit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + OutCountW'(out_push) - OutCountW'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    logic [OutCountW-1:0] fill;
    fill = out_count_q;
    if (out_pop) begin
      for (int unsigned i = 0; i + 1 < OutDepth; i++) begin
        out_q[i] <= out_q[i+1];
      end
      fill = fill - 1'b1;
    end
    if (out_push) begin
      out_q[fill[$clog2(OutDepth)-1:0]] <= out_new;
    end
  end

  // a list that ran empty is reported when its last item has left, unless more of the channel
  // is still on its way
  logic report_set;
  logic [ChannelAddrW-1:0] report_set_channel;

  always_comb begin
    logic later;
    report_set_channel = out_q[0].channel;
    later = 1'b0;
    for (int unsigned i = 1; i < OutDepth; i++) begin
      if (i < int'(out_count_q) && out_q[i].channel == report_set_channel) begin
        later = 1'b1;
      end
    end
    for (int unsigned i = 0; i < 2; i++) begin
      if (tag_valid_q[i] && !tag_q[i].walker && tag_q[i].channel == report_set_channel) begin
        later = 1'b1;
      end
    end
    if (engine_take && channel_q == report_set_channel) begin
      later = 1'b1;
    end
    report_set = out_pop && out_q[0].flit.eop && out_q[0].list_end && !later &&
        !list_valid_q[report_set_channel][bank_q[report_set_channel]];
  end

  always_comb begin
    report_found   = 1'b0;
    report_channel = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (report_q[c]) begin
        report_found   = 1'b1;
        report_channel = ChannelAddrW'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
      report_event_q <= '0;
    end else begin
      if (report_valid_q && report_ready_i) begin
        report_valid_q <= 1'b0;
      end
      if ((!report_valid_q || report_ready_i) && report_found) begin
        logic [ProfileW-1:0] profile;
        profile = channel_profile_i[report_channel];
        report_valid_q <= 1'b1;
        report_event_q.kind <= GAP_EVENT_DRAINED;
        report_event_q.channel <= channel_field(report_channel);
        report_event_q.slot <= '0;
        // the report names the last item placed, which inside a packet leaves the position
        report_event_q.position <= (position_q[report_channel] -
            PositionW'(report_step_q[report_channel])) & position_mask(
            profile_i[profile].sequence_bytes
        );
        report_event_q.index <= report_index_q[report_channel];
        report_event_q.last_in_packet <= report_last_q[report_channel];
      end
    end
  end

  assign report_valid_o = report_valid_q;
  assign report_o = report_event_q;

  // list state, per channel
  for (genvar c = 0; c < NumChannels; c++) begin : gen_list
    logic appended;
    logic appended_current;
    logic taken;
    logic swapped;
    logic flushed;
    logic emitted;

    assign appended = append_valid_i && append_channel_i == ChannelAddrW'(c);
    assign appended_current = appended && append_bank_i == bank_q[c];
    assign taken = engine_take && channel_q == ChannelAddrW'(c);
    assign swapped = swap_valid_i && swap_channel_i == ChannelAddrW'(c);
    assign flushed = flush_valid_i && flush_channel_i == ChannelAddrW'(c);
    assign emitted = (!report_valid_q || report_ready_i) && report_found &&
        report_channel == ChannelAddrW'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        list_valid_q[c]   <= '0;
        bank_q[c]         <= 1'b0;
        position_q[c]     <= '0;
        epoch_q[c]        <= '0;
        skip_q[c]         <= '0;
        report_q[c]       <= 1'b0;
        report_index_q[c] <= '0;
        report_step_q[c]  <= 1'b0;
        report_last_q[c]  <= 1'b0;
      end else begin
        logic bank;
        logic [1:0] valid;
        bank  = bank_q[c];
        valid = list_valid_q[c];

        // the engine moves the head along the links, and taking the tail empties the list
        if (taken) begin
          if (take_tail) begin
            valid[bank] = 1'b0;
          end
        end
        if (follow_q && channel_q == ChannelAddrW'(c)) begin
          list_head_q[c][bank] <= cell_link_i;
        end

        // an append to a list that the engine emptied in the same cycle starts it afresh
        if (appended) begin
          if (!list_valid_q[c][append_bank_i] || !valid[append_bank_i]) begin
            list_head_q[c][append_bank_i] <= append_head_i;
          end
          list_tail_q[c][append_bank_i] <= append_tail_i;
          if (!list_valid_q[c][append_bank_i] && append_bank_i == bank &&
              !(active_q && channel_q == ChannelAddrW'(c))) begin
            position_q[c] <= append_position_i;
            epoch_q[c]    <= append_epoch_i;
            skip_q[c]     <= append_skip_i;
          end
          valid[append_bank_i] = 1'b1;
        end

        // a report is about the current list, so an append to the pending bank leaves it
        if (appended_current) begin
          report_q[c] <= 1'b0;
        end

        // positions below a cut are walked and freed but not sent
        if (return_engine && returned_tag.channel == ChannelAddrW'(c) && return_end) begin
          position_q[c] <= (position_q[c] + One) & return_mask;
          if (skip_q[c] != '0) begin
            skip_q[c] <= skip_q[c] - 1'b1;
          end
        end

        if (flushed) begin
          valid = valid & ~flush_banks_i;
          report_q[c] <= 1'b0;
          skip_q[c]   <= '0;
        end

        if (swapped) begin
          bank_q[c]     <= !bank;
          position_q[c] <= swap_position_i;
          epoch_q[c]    <= swap_epoch_i;
          skip_q[c]     <= '0;
          report_q[c]   <= 1'b0;
        end

        if (report_set && report_set_channel == ChannelAddrW'(c) && !appended_current) begin
          report_q[c]       <= 1'b1;
          report_index_q[c] <= out_q[0].flit.item.index;
          report_step_q[c]  <= !out_q[0].flit.item.packet_mode || out_q[0].flit.item.last_in_packet;
          report_last_q[c]  <= out_q[0].flit.item.packet_mode && out_q[0].flit.item.last_in_packet;
        end else if (emitted) begin
          report_q[c] <= 1'b0;
        end
        list_valid_q[c] <= valid;
      end
    end

    assign list_valid_o[c] = list_valid_q[c];
    assign list_head_o[c]  = list_head_q[c];
    assign list_tail_o[c]  = list_tail_q[c];
  end

  assign busy_o = active_q;
  assign busy_channel_o = channel_q;

`ifndef SYNTHESIS
  read_data_returns_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_valid_q[1] |-> cell_data_valid_i);

  output_queue_never_overflows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_push && !out_pop |-> out_count_q < OutCountW'(OutDepth));

  job_queue_never_overflows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      discard_valid_i |-> job_count_q < JobCountW'(JobDepth) || (job_count_q != '0 &&
          (!job_active_q || (walker_take && walker_address == job_q.tail))));

  flit_holds_until_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_valid_o && !drain_ready_i |=> drain_valid_o && $stable(
      drain_flit_o
  ));

  report_holds_until_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_valid_o && !report_ready_i |=> report_valid_o && $stable(
      report_o
  ));

  // the old session's list must be drained out before its bank is left
  swap_after_current_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      swap_valid_i |-> !list_valid_q[swap_channel_i][bank_q[swap_channel_i]] &&
          !(active_q && channel_q == swap_channel_i));

  // the run of a cut keeps at least one position, so its last item is always sent and reported
  cut_keeps_list_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_engine && return_drop |-> !returned_tag.list_end);

  // a cut starts a list afresh, so its positions count from the run's first one
  cut_starts_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      append_valid_i && append_skip_i != '0 |-> !list_valid_q[append_channel_i][append_bank_i] &&
          append_bank_i == bank_q[append_channel_i] &&
          !(active_q && channel_q == append_channel_i));

  no_read_while_links_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) engine_want |-> !link_busy_i);
`endif

endmodule
