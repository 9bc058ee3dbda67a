// test-only model of hfh_gap, hfh_buf and hfh_recov at the boundary of one hfh_seq lane
module hfh_tb_seq_neighbour
  import hfh_pkg::*;
#(
    parameter hfh_cfg_t CFG = HFH_CFG_FULL
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             tick_i,
    input  logic             hold_valid_i,
    input  hfh_hold_t        hold_i,
    input  logic             gap_cmd_valid_i,
    input  hfh_gap_cmd_t     gap_cmd_i,
    output logic             gap_cmd_ready_o,
    output logic             gap_event_valid_o,
    output hfh_gap_event_t   gap_event_o,
    input  logic             gap_event_ready_i,
    output logic             drain_valid_o,
    output hfh_flit_t        drain_flit_o,
    input  logic             drain_ready_i,
    input  logic             quota_valid_i,
    input  hfh_quota_req_t   quota_i,
    input  logic             quota_second_i,
    output logic             quota_grant_o,
    input  hfh_channel_cfg_t channel_cfg_i      [CFG.num_channels],
    input  hfh_profile_t     profile_i          [CFG.num_profiles],
    input  logic             recov_event_valid_i,
    input  hfh_recov_event_t recov_event_i,
    output logic             recov_cmd_valid_o,
    output hfh_recov_cmd_t   recov_cmd_o,
    output logic             idle_o
);

  localparam int Channels = CFG.num_channels;
  localparam int TimerSlots = SessionTimerSlot + 1;
  localparam int TableDepth = ProvisionalDepth;

  typedef logic [95:0] key_t;

  class held_item;
    hfh_item_t item;
    int channel;
    int epoch;
    int cells;
    bit complete;
    logic [BeatW-1:0] beats[$];
  endclass

  // one packet's provisional messages of one source, numbered from 0
  class message_table;
    held_item entry[TableDepth];
    bit resolved[TableDepth];
    bit keep[TableDepth];
    bit applied[TableDepth];
    int epoch[TableDepth];
    int arrived;
    int named;
  endclass

  class drain_list;
    int epoch;
    bit bank;
    bit released;
    bit packet_mode;
    logic [PositionW-1:0] next_position;
    int next_index;
    bit placed_since_report;
    logic [PositionW-1:0] last_position;
    int last_index;
    bit last_in_packet;
  endclass

  // controls, set by the testbench
  int command_stall_percent = 0;
  int drain_pause_percent = 0;
  // holds every drain while set, so a channel stays draining as long as a test needs
  bit drain_hold = 1'b0;
  int event_delay_max = 40;

  // observations for the testbench
  int recov_events[8];
  int unexpected_discards = 0;
  int items_drained = 0;
  int drained_reports = 0;
  int timer_events = 0;

  int cycle = 0;
  longint ticks = 0;

  held_item committed[key_t];
  // sources: the two ports, then the recovery input
  localparam int Sources = 3;
  message_table tables[Sources][$];
  int command_table[Sources];
  drain_list lists[Channels][$];
  bit current_bank[Channels];

  bit timer_on[Channels][TimerSlots];
  longint timer_deadline[Channels][TimerSlots];
  bit timer_event_queued[Channels][TimerSlots];

  hfh_gap_event_t event_queue[$];
  bit event_offered;
  int event_due[$];

  int used_cells[Channels];
  int reserve_cells[Channels];
  int cap_cells[Channels];

  held_item hold_current;
  bit hold_provisional;
  int hold_source;

  held_item drain_current;
  drain_list drain_owner;
  int drain_flit;
  int drain_pause;
  int drain_turn = 0;

  function automatic int source_of(input logic port, input logic recovery);
    return recovery ? 2 : int'(port);
  endfunction

  function automatic void fail(input string message);
    $display("TEST FAILED: neighbour model, cycle %0d: %s", cycle, message);
    $fatal(1);
  endfunction

  function automatic int cells_of(input int length);
    int cells;
    cells = (length + BeatBytes - 1) / BeatBytes;
    return cells < 1 ? 1 : cells;
  endfunction

  function automatic key_t key_of(input int channel, input int epoch, input logic [63:0] position,
                                  input int index);
    return {8'(channel), 8'(epoch), position, 16'(index)};
  endfunction

  function automatic key_t key_of_item(input held_item h);
    return key_of(h.channel, h.epoch, h.item.position, h.item.packet_mode ? int'(h.item.index) : 0);
  endfunction

  // positions wrap at the sequence width of the channel's profile
  function automatic logic [PositionW-1:0] position_next(input int channel,
                                                         input logic [PositionW-1:0] position);
    int bytes;
    bytes = int'(profile_i[channel_cfg_i[channel].profile].sequence_bytes);
    if (bytes == 0 || bytes >= 8) return position + 1;
    return (position + 1) & ((64'd1 << (8 * bytes)) - 1);
  endfunction

  function automatic void release_cells(input held_item h);
    used_cells[h.channel] -= h.cells;
  endfunction

  // Quota, answered in the same cycle. A second copy is checked as a hold of its cells and the
  // rest of the other port's packet, and takes its own cells alone.
  function automatic bit quota_fits(input int channel, input int asked);
    int used;
    int share;
    int committed_count;
    used  = used_cells[channel];
    share = used > reserve_cells[channel] ? used : reserve_cells[channel];
    if (used + asked > reserve_cells[channel] + cap_cells[channel]) return 1'b0;
    if (used + asked <= reserve_cells[channel]) return 1'b1;
    committed_count = 0;
    for (int ch = 0; ch < Channels; ch++)
    committed_count += used_cells[ch] > reserve_cells[ch] ? used_cells[ch] : reserve_cells[ch];
    return committed_count + used + asked - share <= int'(CFG.num_cells);
  endfunction

  always_comb begin
    quota_grant_o = 1'b0;
    if (quota_valid_i && quota_i.op == QUOTA_HOLD) begin
      if (!quota_second_i) quota_grant_o = quota_fits(int'(quota_i.channel), int'(quota_i.cells));
      else if (!quota_i.rest_unbounded)
        quota_grant_o = quota_fits(int'(quota_i.channel), int'(quota_i.cells) + int'(quota_i.rest));
    end
  end

  // drain lists

  function automatic drain_list list_of(input int channel, input int epoch);
    foreach (lists[channel][k]) if (lists[channel][k].epoch == epoch) return lists[channel][k];
    return null;
  endfunction

  function automatic bit list_empty(input drain_list list, input int channel);
    key_t key;
    key = key_of(channel, list.epoch, list.next_position, list.packet_mode ? list.next_index : 0);
    return !committed.exists(key);
  endfunction

  // a run or an append joins the list at position, unless the list is still streaming
  function automatic void drain_append(input int channel, input int epoch,
                                       input logic [63:0] position, input int index,
                                       input bit packet_mode, input bit bank);
    drain_list list;
    if ($test$plusargs("trace"))
      $display(
          "%0d neighbour: append channel %0d epoch %0d at %0d", cycle, channel, epoch, position
      );
    list = list_of(channel, epoch);
    if (list == null) begin
      list = new;
      list.epoch = epoch;
      list.bank = bank;
      list.released = bank == current_bank[channel];
      // hfh_gap keeps one list per bank, which an append of another epoch takes over when empty
      for (int k = lists[channel].size() - 1; k >= 0; k--) begin
        if (lists[channel][k].bank != bank) continue;
        if (!list_empty(lists[channel][k], channel) || drain_owner == lists[channel][k])
          fail($sformatf(
               "channel %0d epoch %0d appends to bank %0d, which holds epoch %0d",
               channel,
               epoch,
               bank,
               lists[channel][k].epoch
               ));
        lists[channel].delete(k);
      end
      list.packet_mode = packet_mode;
      list.next_position = position;
      list.next_index = index;
      list.placed_since_report = 1'b0;
      lists[channel].push_back(list);
      return;
    end
    if (list.bank != bank) fail($sformatf("channel %0d epoch %0d in both banks", channel, epoch));
    if (list_empty(list, channel) && !(drain_current != null && drain_owner == list)) begin
      list.next_position = position;
      list.next_index = index;
      list.packet_mode = packet_mode;
    end
  endfunction

  // a report still queued is replaced, one already offered on gap_event_o stands
  function automatic void post_event(input hfh_gap_event_t event_value);
    int delay;
    if (event_value.kind == GAP_EVENT_DRAINED) begin
      foreach (event_queue[k])
      if (!(k == 0 && event_offered) && event_queue[k].kind == GAP_EVENT_DRAINED && event_queue[k].channel == event_value.channel)
        begin
        event_queue[k] = event_value;
        return;
      end
    end
    delay = event_delay_max > 0 ? $urandom_range(event_delay_max) : 0;
    event_queue.push_back(event_value);
    event_due.push_back(cycle + delay);
  endfunction

  // provisional tables

  function automatic void table_apply(input message_table t, input int index);
    held_item h;
    if (!t.resolved[index] || t.applied[index] || t.entry[index] == null) return;
    h = t.entry[index];
    if (!h.complete) return;
    t.applied[index] = 1'b1;
    h.epoch = t.epoch[index];
    if (t.keep[index]) begin
      committed[key_of_item(h)] = h;
    end else begin
      release_cells(h);
    end
  endfunction

  function automatic void tables_retire(input int port);
    while (tables[port].size() > 1 && command_table[port] > 0) begin
      message_table t;
      bit done;
      t = tables[port][0];
      done = t.named > 0 && t.arrived >= t.named;
      for (int k = 0; k < t.arrived && done; k++) done = t.applied[k];
      if (!done) break;
      void'(tables[port].pop_front());
      command_table[port]--;
    end
  endfunction

  function automatic message_table command_target(input int port, input int first);
    message_table t;
    if (tables[port].size() == 0) begin
      t = new;
      tables[port].push_back(t);
      command_table[port] = 0;
    end
    t = tables[port][command_table[port]];
    if (first == 0 && t.named > 0) begin
      command_table[port]++;
      if (command_table[port] == tables[port].size()) begin
        t = new;
        tables[port].push_back(t);
      end
      t = tables[port][command_table[port]];
    end
    return t;
  endfunction

  function automatic void table_resolve(input int port, input int first, input int last,
                                        input bit keep, input int epoch);
    message_table t;
    t = command_target(port, first);
    if (last >= TableDepth || first > last)
      fail($sformatf("message range %0d to %0d", first, last));
    if ($test$plusargs("trace"))
      $display(
          "%0d neighbour: source %0d table %0d of %0d, %0d arrived, first entry at %0d",
          cycle,
          port,
          command_table[port],
          tables[port].size(),
          t.arrived,
          t.arrived > 0 ? t.entry[0].item.position : 0
      );
    for (int k = first; k <= last; k++) begin
      if (t.resolved[k]) fail($sformatf("source %0d message %0d resolved twice", port, k));
      t.resolved[k] = 1'b1;
      t.keep[k] = keep;
      t.epoch[k] = epoch;
      table_apply(t, k);
    end
    if (last + 1 > t.named) t.named = last + 1;
    tables_retire(port);
  endfunction

  function automatic void table_discard(input int port);
    message_table t;
    t = command_target(port, 0);
    for (int k = 0; k < t.arrived; k++) begin
      if (!t.resolved[k]) begin
        t.resolved[k] = 1'b1;
        t.keep[k] = 1'b0;
        table_apply(t, k);
      end
    end
    if (t.arrived > t.named) t.named = t.arrived;
    if (t.named == 0) t.named = 1;
    tables_retire(port);
  endfunction

  // a provisional hold starts a new table unless it continues the packet of the last entry
  function automatic void table_insert(input int port, input held_item h);
    message_table t;
    held_item previous;
    bit continues;
    if (tables[port].size() == 0) begin
      t = new;
      tables[port].push_back(t);
      command_table[port] = 0;
    end
    t = tables[port][$];
    continues = t.arrived == 0;
    if (t.arrived > 0) begin
      previous = t.entry[t.arrived-1];
      continues = previous.channel == h.channel && !previous.item.last_in_packet &&
          !h.item.first_in_packet;
    end
    if (!continues) begin
      t = new;
      tables[port].push_back(t);
    end
    if (t.arrived == TableDepth)
      fail($sformatf("source %0d holds more than %0d", port, TableDepth));
    t.entry[t.arrived] = h;
    t.arrived++;
  endfunction

  function automatic void table_completed(input int port, input held_item h);
    foreach (tables[port][n]) begin
      for (int k = 0; k < tables[port][n].arrived; k++)
      if (tables[port][n].entry[k] == h) table_apply(tables[port][n], k);
    end
    tables_retire(port);
  endfunction

  // commands

  function automatic void command(input hfh_gap_cmd_t c);
    drain_list list;
    case (c.op)
      GAP_COMMIT: begin
        // a packet-sequenced close at E drains from the expected index, the first message named
        if (c.place == PLACE_DRAIN) begin
          message_table t;
          held_item h;
          h = null;
          if (c.first != '0) begin
            t = command_target(source_of(c.port, c.recovery), int'(c.first));
            h = t.entry[int'(c.first)];
          end
          if (h != null && h.item.packet_mode)
            drain_append(c.channel, c.epoch, c.position, int'(h.item.index), 1'b1, c.slot[SlotW-1]);
          else drain_append(c.channel, c.epoch, c.position, 0, 1'b0, c.slot[SlotW-1]);
        end
        table_resolve(source_of(c.port, c.recovery), int'(c.first), int'(c.last),
                      c.place != PLACE_FREE, c.epoch);
      end
      GAP_DRAIN: begin
        // a snapshot cut drops the first skip positions of the run, every index of each
        logic [PositionW-1:0] start;
        start = c.position;
        for (int n = 0; n < int'(c.skip); n++) begin
          key_t keys[$];
          foreach (committed[key])
          if (key[95:88] == 8'(c.channel) && key[87:80] == 8'(c.epoch) && key[79:16] == start)
            keys.push_back(key);
          foreach (keys[k]) begin
            release_cells(committed[keys[k]]);
            committed.delete(keys[k]);
          end
          start = position_next(int'(c.channel), start);
        end
        drain_append(c.channel, c.epoch, start, 0, 1'b0, c.slot[SlotW-1]);
      end
      GAP_DISCARD: begin
        if (c.all) begin
          key_t keys[$];
          foreach (committed[key]) if (int'(key[95:88]) == int'(c.channel)) keys.push_back(key);
          foreach (keys[k]) begin
            release_cells(committed[keys[k]]);
            committed.delete(keys[k]);
          end
          lists[c.channel].delete();
          for (int s = 0; s < TimerSlots; s++) timer_on[c.channel][s] = 1'b0;
        end else if (c.place == PLACE_PROVISIONAL) begin
          table_discard(source_of(c.port, c.recovery));
        end else begin
          unexpected_discards++;
        end
      end
      GAP_TIMER_START: begin
        if (c.slot >= TimerSlots) fail($sformatf("timer slot %0d", c.slot));
        timer_on[c.channel][c.slot] = 1'b1;
        timer_deadline[c.channel][c.slot] = ticks + longint'(c.ticks);
      end
      GAP_TIMER_STOP: begin
        if (c.slot >= TimerSlots) fail($sformatf("timer slot %0d", c.slot));
        timer_on[c.channel][c.slot] = 1'b0;
      end
      GAP_BANK_SWAP: begin
        drain_list kept[$];
        foreach (lists[c.channel][k]) begin
          list = lists[c.channel][k];
          if (list.released) begin
            if (!list_empty(list, c.channel) || drain_owner == list)
              fail($sformatf("channel %0d bank swap with its drain list not empty", c.channel));
          end else begin
            list.released = 1'b1;
            kept.push_back(list);
          end
        end
        lists[c.channel] = kept;
        current_bank[c.channel] = !current_bank[c.channel];
      end
      default: fail($sformatf("gap command %0d", c.op));
    endcase
  endfunction

  // holds, commands, timers and events
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed.delete();
      for (int p = 0; p < Sources; p++) begin
        tables[p].delete();
        command_table[p] = 0;
      end
      for (int ch = 0; ch < Channels; ch++) begin
        lists[ch].delete();
        current_bank[ch] = 1'b0;
        used_cells[ch] = 0;
        reserve_cells[ch] = 0;
        cap_cells[ch] = 0;
        for (int s = 0; s < TimerSlots; s++) begin
          timer_on[ch][s] = 1'b0;
          timer_event_queued[ch][s] = 1'b0;
        end
      end
      event_queue.delete();
      event_due.delete();
      event_offered = 1'b0;
      hold_current  = null;
      drain_current = null;
      drain_owner   = null;
      drain_pause   = 0;
      gap_cmd_ready_o <= 1'b0;
      gap_event_valid_o <= 1'b0;
      drain_valid_o <= 1'b0;
    end else begin
      cycle++;

      // quota
      if (quota_valid_i && quota_i.op == QUOTA_HOLD && quota_grant_o)
        used_cells[quota_i.channel] += int'(quota_i.cells);
      if (quota_valid_i && quota_i.op == QUOTA_COMMIT) begin
        reserve_cells[quota_i.channel] = int'(channel_cfg_i[quota_i.channel].reserve_cells);
        cap_cells[quota_i.channel] = int'(channel_cfg_i[quota_i.channel].cap_cells);
      end

      // held items, one flit per cycle, placement on the first
      if (hold_valid_i) begin
        if (hold_i.flit.sop) begin
          if (hold_current != null) fail("hold starts before the last one ended");
          hold_current = new;
          hold_current.item = hold_i.flit.item;
          hold_current.channel = int'(hold_i.channel);
          hold_current.epoch = int'(hold_i.epoch);
          hold_current.cells = cells_of(int'(hold_i.flit.item.length));
          hold_current.complete = 1'b0;
          hold_provisional = hold_i.place == PLACE_PROVISIONAL;
          hold_source = source_of(hold_i.port, hold_i.recovery);
          case (hold_i.place)
            PLACE_PROVISIONAL: table_insert(hold_source, hold_current);
            PLACE_FREE: ;
            default: committed[key_of_item(hold_current)] = hold_current;
          endcase
          if (hold_i.place == PLACE_DRAIN)
            drain_append(hold_current.channel, hold_current.epoch, hold_current.item.position,
                         hold_current.item.packet_mode ? int'(hold_current.item.index) : 0,
                         hold_current.item.packet_mode, hold_i.slot[SlotW-1]);
          if (hold_i.place == PLACE_FREE) release_cells(hold_current);
        end
        if (hold_current == null) fail("hold flit without a first flit");
        hold_current.beats.push_back(hold_i.flit.data);
        if (hold_i.flit.eop) begin
          hold_current.complete = 1'b1;
          if (hold_provisional) table_completed(hold_source, hold_current);
          hold_current = null;
        end
      end

      // commands
      if (gap_cmd_valid_i && gap_cmd_ready_o) command(gap_cmd_i);
      gap_cmd_ready_o <= $urandom_range(99) >= command_stall_percent;

      // timers act after their tick, as the scan would
      if (tick_i) begin
        ticks++;
        for (int ch = 0; ch < Channels; ch++) begin
          for (int s = 0; s < TimerSlots; s++) begin
            if (timer_on[ch][s] && ticks >= timer_deadline[ch][s]) begin
              hfh_gap_event_t timer_event;
              timer_on[ch][s] = 1'b0;
              timer_event = '0;
              timer_event.kind = GAP_EVENT_TIMER;
              timer_event.channel = ChannelW'(ch);
              timer_event.slot = SlotW'(s);
              post_event(timer_event);
              timer_events++;
            end
          end
        end
      end

      // events, offered once due
      if (gap_event_valid_o && gap_event_ready_i) begin
        void'(event_queue.pop_front());
        void'(event_due.pop_front());
        event_offered = 1'b0;
      end
      if (event_queue.size() > 0 && event_due[0] <= cycle && !(gap_event_valid_o && !gap_event_ready_i))
      begin
        gap_event_valid_o <= 1'b1;
        gap_event_o <= event_queue[0];
        event_offered = 1'b1;
      end else if (gap_event_valid_o && gap_event_ready_i) begin
        gap_event_valid_o <= 1'b0;
      end
    end
  end

  // drain engine, one item at a time, round robin over channels with a released list
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_flit = 0;
    end else begin
      if (drain_valid_o && drain_ready_i) begin
        drain_flit++;
        if (drain_flit == drain_current.beats.size()) begin
          drain_list list;
          held_item  h;
          list = drain_owner;
          h = drain_current;
          committed.delete(key_of_item(h));
          release_cells(h);
          items_drained++;
          list.last_position = h.item.position;
          list.last_index = int'(h.item.index);
          list.last_in_packet = h.item.last_in_packet;
          list.placed_since_report = 1'b1;
          list.packet_mode = h.item.packet_mode;
          if (list.packet_mode && !h.item.last_in_packet) begin
            list.next_index = int'(h.item.index) + 1;
          end else begin
            list.next_position = position_next(h.channel, h.item.position);
            list.next_index = 0;
          end
          drain_current = null;
          drain_owner = null;
          drain_flit = 0;
        end
      end

      // a list that ran empty reports the last position placed
      for (int ch = 0; ch < Channels; ch++) begin
        foreach (lists[ch][k]) begin
          drain_list list;
          list = lists[ch][k];
          if (list.released && list.placed_since_report && list_empty(
                  list, ch
              ) && drain_owner != list) begin
            hfh_gap_event_t report;
            report = '0;
            report.kind = GAP_EVENT_DRAINED;
            report.channel = ChannelW'(ch);
            report.position = list.last_position;
            report.index = IndexW'(list.last_index);
            report.last_in_packet = list.last_in_packet;
            post_event(report);
            drained_reports++;
            if ($test$plusargs("trace"))
              $display(
                  "%0d neighbour: channel %0d list of epoch %0d empty at %0d.%0d",
                  cycle,
                  ch,
                  list.epoch,
                  list.next_position,
                  list.next_index
              );
            list.placed_since_report = 1'b0;
          end
        end
      end

      if (drain_pause > 0) drain_pause--;
      if (drain_current == null && drain_pause == 0) begin
        for (int n = 0; n < Channels && drain_current == null; n++) begin
          int ch;
          ch = (drain_turn + n) % Channels;
          foreach (lists[ch][k]) begin
            drain_list list;
            key_t key;
            list = lists[ch][k];
            if (!list.released || drain_current != null) continue;
            key =
                key_of(ch, list.epoch, list.next_position, list.packet_mode ? list.next_index : 0);
            if (committed.exists(key) && committed[key].complete) begin
              drain_current = committed[key];
              if ($test$plusargs("trace"))
                $display(
                    "%0d neighbour: drain channel %0d epoch %0d at %0d, %0d lists",
                    cycle,
                    ch,
                    list.epoch,
                    list.next_position,
                    lists[ch].size()
                );
              drain_owner = list;
              drain_flit  = 0;
              drain_turn  = (ch + 1) % Channels;
            end
          end
        end
        if (drain_current != null && $urandom_range(99) < drain_pause_percent)
          drain_pause = $urandom_range(1, 30);
      end

      drain_valid_o <= drain_current != null && drain_pause == 0 && !drain_hold;
      if (drain_current != null) begin
        hfh_flit_t flit;
        flit = '0;
        flit.sop = drain_flit == 0;
        flit.eop = drain_flit == drain_current.beats.size() - 1;
        flit.item = drain_current.item;
        flit.item.epoch = EpochW'(drain_owner.epoch);
        flit.data = drain_current.beats[drain_flit];
        drain_flit_o <= flit;
      end
    end
  end

  // recovery side: no command is sent, every event is counted by kind
  assign recov_cmd_valid_o = 1'b0;
  assign recov_cmd_o = '0;

  always @(posedge clk_i) begin
    if (rst_ni && recov_event_valid_i) recov_events[int'(recov_event_i.kind)]++;
  end

  // nothing held for a drain, no event and no item in flight
  always @(posedge clk_i) begin
    bit idle;
    idle = hold_current == null && event_queue.size() == 0 && drain_current == null &&
        !gap_event_valid_o;
    for (int ch = 0; ch < Channels; ch++)
    foreach (lists[ch][k])
    if (lists[ch][k].released && (!list_empty(
            lists[ch][k], ch
        ) || lists[ch][k].placed_since_report))
      idle = 1'b0;
    idle_o <= idle;
  end

endmodule
