module hfh_rx_parse_group
  import hfh_pkg::*;
#(
    parameter hfh_cfg_t CFG   = HFH_CFG,
    parameter type      cmd_t = hfh_group_cmd_t,
    parameter type      rsp_t = hfh_group_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          lookup_i,
    input  hfh_group_key_t                lookup_key_i,
    output logic                          hit_o,
    output logic           [ChannelW-1:0] channel_o,
    output logic                          line_o,
    input  logic                          cmd_valid_i,
    input  cmd_t                          cmd_i,
    output logic                          cmd_ready_o,
    output logic                          rsp_valid_o,
    output rsp_t                          rsp_o
);

  localparam int unsigned Sets = CFG.group_sets;
  localparam int unsigned Ways = CFG.group_ways;
  localparam int unsigned StashEntries = CFG.stash_entries;
  localparam int unsigned SetW = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned KeyW = $bits(hfh_group_key_t);
  localparam int unsigned Slices = (KeyW + SetW - 1) / SetW;

  // validity of way entries lives in flops, so the ram holds no valid bit
  typedef struct packed {
    hfh_group_key_t      key;
    logic [ChannelW-1:0] channel;
    logic                line;
  } way_entry_t;

  localparam int unsigned EntryW = $bits(way_entry_t);

  typedef way_entry_t [Ways-1:0] row_t;

  typedef enum logic [1:0] {
    CmdReset,
    CmdIdle,
    CmdRead,
    CmdEval
  } cmd_state_e;

  // set index, xor fold of the key in slices of SetW bits
  function automatic logic [SetW-1:0] set_of(hfh_group_key_t key);
    logic [Slices*SetW-1:0] bits;
    logic [SetW-1:0] set;
    bits = (Slices * SetW)'(key);
    set  = '0;
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      set ^= bits[slice*SetW+:SetW];
    end
    return set;
  endfunction

  logic [Sets-1:0][Ways-1:0] live_q;
  hfh_group_entry_t [StashEntries-1:0] stash_q;

  cmd_state_e state_q;
  cmd_t cmd_q;
  logic [SetW-1:0] cmd_set;
  logic cmd_read;

  logic read;
  logic [SetW-1:0] read_set;
  logic [Ways*EntryW-1:0] read_data;
  row_t row;

  logic write;
  row_t write_row;
  logic [Ways*EntryW-1:0] write_data;

  assign cmd_set = set_of(cmd_q.key);
  assign cmd_read = (state_q == CmdRead) && !lookup_i;

  // packet lookups own the read port, commands take the cycles left over
  assign read = lookup_i || cmd_read;
  assign read_set = lookup_i ? set_of(lookup_key_i) : cmd_set;
  assign row = row_t'(read_data);

  hfh_ram_1r1w #(
      .DEPTH(Sets),
      .WIDTH(Ways * EntryW)
  ) u_table (
      .clk_i       (clk_i),
      .write_i     (write),
      .write_addr_i(cmd_set),
      .write_data_i(write_data),
      .read_i      (read),
      .read_addr_i (read_set),
      .read_data_o (read_data)
  );

  // packet lookup, first stage
  logic lookup_q;
  hfh_group_key_t key_q;
  logic [Ways-1:0] ways_live_q;
  logic stash_hit_q;
  logic [ChannelW-1:0] stash_channel_q;
  logic stash_line_q;

  logic [StashEntries-1:0] stash_match;
  logic [ChannelW-1:0] stash_channel;
  logic stash_line;

  // keys are unique across ways and stash, so the matches are or-ed
  always_comb begin
    stash_channel = '0;
    stash_line = 1'b0;
    for (int unsigned entry = 0; entry < StashEntries; entry++) begin
      stash_match[entry] = stash_q[entry].valid && (stash_q[entry].key == lookup_key_i);
      if (stash_match[entry]) begin
        stash_channel |= stash_q[entry].channel;
        stash_line |= stash_q[entry].line;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= 1'b0;
      key_q <= '0;
      ways_live_q <= '0;
      stash_hit_q <= 1'b0;
      stash_channel_q <= '0;
      stash_line_q <= 1'b0;
    end else begin
      lookup_q <= lookup_i;
      if (lookup_i) begin
        key_q <= lookup_key_i;
        ways_live_q <= live_q[read_set];
        stash_hit_q <= |stash_match;
        stash_channel_q <= stash_channel;
        stash_line_q <= stash_line;
      end
    end
  end

  // packet lookup, way compare
  logic [Ways-1:0] way_match;
  logic way_hit;
  logic [ChannelW-1:0] way_channel;
  logic way_line;

  always_comb begin
    way_channel = '0;
    way_line = 1'b0;
    for (int unsigned way = 0; way < Ways; way++) begin
      way_match[way] = ways_live_q[way] && (row[way].key == key_q);
      if (way_match[way]) begin
        way_channel |= row[way].channel;
        way_line |= row[way].line;
      end
    end
    way_hit = |way_match;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o <= 1'b0;
      channel_o <= '0;
      line_o <= 1'b0;
    end else if (lookup_q) begin
      hit_o <= way_hit || stash_hit_q;
      channel_o <= way_channel | stash_channel_q;
      line_o <= way_line | stash_line_q;
    end
  end

  // command evaluation
  logic [Ways-1:0] cmd_way_match;
  logic [Ways-1:0] cmd_way_free;
  logic [StashEntries-1:0] cmd_stash_match;
  logic [StashEntries-1:0] cmd_stash_free;
  logic [Ways-1:0] first_free_way;
  logic [StashEntries-1:0] first_free_stash;
  logic cmd_found;
  way_entry_t found_entry;
  way_entry_t new_entry;

  always_comb begin
    found_entry = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      cmd_way_match[way] = live_q[cmd_set][way] && (row[way].key == cmd_q.key);
      cmd_way_free[way]  = !live_q[cmd_set][way];
      if (cmd_way_match[way]) begin
        found_entry |= row[way];
      end
    end
    for (int unsigned entry = 0; entry < StashEntries; entry++) begin
      cmd_stash_match[entry] = stash_q[entry].valid && (stash_q[entry].key == cmd_q.key);
      cmd_stash_free[entry]  = !stash_q[entry].valid;
      if (cmd_stash_match[entry]) begin
        found_entry.channel |= stash_q[entry].channel;
        found_entry.line |= stash_q[entry].line;
      end
    end
    cmd_found = |{cmd_way_match, cmd_stash_match};
    first_free_way = '0;
    first_free_stash = '0;
    for (int way = int'(Ways) - 1; way >= 0; way--) begin
      if (cmd_way_free[way]) begin
        first_free_way = '0;
        first_free_way[way] = 1'b1;
      end
    end
    for (int entry = int'(StashEntries) - 1; entry >= 0; entry--) begin
      if (cmd_stash_free[entry]) begin
        first_free_stash = '0;
        first_free_stash[entry] = 1'b1;
      end
    end
    new_entry = '{key: cmd_q.key, channel: cmd_q.channel, line: cmd_q.line};
  end

  logic eval;
  logic insert_way;
  logic insert_stash;
  logic delete_way;
  logic delete_stash;
  rsp_t rsp;

  assign eval = (state_q == CmdEval);

  always_comb begin
    insert_way = 1'b0;
    insert_stash = 1'b0;
    delete_way = 1'b0;
    delete_stash = 1'b0;
    rsp = '0;
    rsp.status = GROUP_OK;
    unique case (cmd_q.op)
      GROUP_INSERT: begin
        if (cmd_found) begin
          rsp.status = GROUP_DUPLICATE;
        end else if (|cmd_way_free) begin
          insert_way = 1'b1;
        end else if (|cmd_stash_free) begin
          insert_stash = 1'b1;
        end else begin
          rsp.status = GROUP_FULL;
        end
      end
      GROUP_DELETE: begin
        if (!cmd_found) begin
          rsp.status = GROUP_MISSING;
        end
        delete_way   = |cmd_way_match;
        delete_stash = |cmd_stash_match;
      end
      GROUP_LOOKUP: begin
        if (cmd_found) begin
          rsp.channel = found_entry.channel;
          rsp.line = found_entry.line;
        end else begin
          rsp.status = GROUP_MISSING;
        end
      end
      GROUP_NOP: ;
    endcase
  end

  // the row is written whole, the other ways keep what the command read
  always_comb begin
    write_row = row;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (first_free_way[way]) begin
        write_row[way] = new_entry;
      end
    end
  end

  assign write = eval && insert_way;
  assign write_data = (Ways * EntryW)'(write_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      stash_q <= '0;
    end else if (eval) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        if (insert_way && first_free_way[way]) begin
          live_q[cmd_set][way] <= 1'b1;
        end
        if (delete_way && cmd_way_match[way]) begin
          live_q[cmd_set][way] <= 1'b0;
        end
      end
      for (int unsigned entry = 0; entry < StashEntries; entry++) begin
        if (insert_stash && first_free_stash[entry]) begin
          stash_q[entry] <= '{
              valid: 1'b1,
              key: cmd_q.key,
              channel: cmd_q.channel,
              line: cmd_q.line
          };
        end
        if (delete_stash && cmd_stash_match[entry]) begin
          stash_q[entry].valid <= 1'b0;
        end
      end
    end
  end

  // command sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CmdReset;
      cmd_q <= '0;
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
    end else begin
      rsp_valid_o <= 1'b0;
      unique case (state_q)
        CmdReset: state_q <= CmdIdle;
        CmdIdle: begin
          if (cmd_valid_i) begin
            cmd_q   <= cmd_i;
            state_q <= CmdRead;
          end
        end
        CmdRead: begin
          if (cmd_read) begin
            state_q <= CmdEval;
          end
        end
        CmdEval: begin
          rsp_valid_o <= 1'b1;
          rsp_o <= rsp;
          state_q <= CmdIdle;
        end
      endcase
    end
  end

  assign cmd_ready_o = (state_q == CmdIdle);

`ifndef SYNTHESIS
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      busy_q <= 1'b1;
    end else if (rsp_valid_o) begin
      busy_q <= 1'b0;
    end
  end

  // table shape
  if (Sets < 2 || (1 << SetW) != Sets) begin : gen_sets_check
    $error("group_sets must be a power of two of at least 2");
  end

  // commands
  cmd_one_at_a_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ready_o |-> !busy_q || rsp_valid_o);

  rsp_only_when_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> busy_q);

  cmd_held_until_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ));

  cmd_read_not_shared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_read && lookup_i));

  // a key lives in at most one place
  lookup_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_q |-> $onehot0(
      {way_match, stash_hit_q}
  ));

  cmd_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eval |-> $onehot0(
      {cmd_way_match, cmd_stash_match}
  ));
`endif

endmodule
