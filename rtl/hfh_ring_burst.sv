module hfh_ring_burst #(
    parameter  hfh_pkg::hfh_cfg_t CFG    = hfh_pkg::HFH_CFG,
    localparam int unsigned       Rings  = CFG.num_rings + 1,
    localparam int unsigned       CountW = $clog2(2 * CFG.write_slots + 1)
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hfh_pkg::hfh_ring_mode_e                      mode_i         [Rings],
    input logic                    [              63:0] base_i         [Rings],
    input logic                    [              31:0] ring_mask_i    [Rings],
    input logic                    [hfh_pkg::TickW-1:0] combine_timer_i[Rings],
    input logic                    [         Rings-1:0] ring_active_i,
    input logic                    [         Rings-1:0] ring_clear_i,
    input logic                    [         Rings-1:0] flush_i,
    input logic                                         tick_i,
    input logic                                         quiesce_i,

    input logic                          event_valid_i,
    input hfh_ring_pkg::hfh_ring_event_t event_i,

    input  logic                      post_valid_i,
    input  logic [hfh_pkg::RingW-1:0] post_ring_i,
    input  logic [              63:0] post_address_i,
    input  logic [              63:0] post_data_i,
    input  logic [              31:0] post_pointer_i,
    output logic                      post_issue_o,

    input logic [CountW-1:0] bursts_i,
    input logic [CountW-1:0] beats_i,
    input logic [CountW-1:0] burst_limit_i,
    input logic [CountW-1:0] beat_limit_i,
    input logic              wq_room_i,

    input  logic                 aw_ready_i,
    output logic                 aw_valid_o,
    output hfh_pkg::hfh_axi_aw_t aw_o,

    output logic                      issue_valid_o,
    output logic [hfh_pkg::RingW-1:0] issue_ring_o,
    output logic                      issue_publish_o,
    output logic [               2:0] issue_beats_o,
    output logic [              31:0] issue_value_o,
    output logic [              31:0] issue_start_o,

    output logic                                push_valid_o,
    output logic [          hfh_pkg::RingW-1:0] push_ring_o,
    output logic [hfh_ring_pkg::StageSlotW-1:0] push_slot_o,
    output logic [                         1:0] push_beat_o,
    output logic [                         2:0] push_beats_o,
    output logic [                         2:0] push_first_o,
    output logic [                         2:0] push_last_o,
    output logic                                push_frees_o,
    output logic                                push_publish_o,
    output logic [                        63:0] push_data_o,

    output logic [31:0] write_pointer_o[Rings]
);

  import hfh_pkg::*;
  import hfh_ring_pkg::*;

  localparam int unsigned RequestIndex = CFG.num_rings;

  localparam logic [3:0] CacheNonBufferable = 4'b0010;
  localparam logic [2:0] ProtData = 3'b010;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] SizeBeat = 3'd6;

  // data bursts that may pass a waiting writeback before it goes first
  localparam int unsigned PostPatience = 4;

  // per-ring positions in the ring's byte stream
  logic [          31:0] written_q      [Rings];
  logic [          31:0] complete_q     [Rings];
  logic [          31:0] issued_q       [Rings];
  logic [     Rings-1:0] jump_valid_q;
  logic [          31:0] jump_from_q    [Rings];
  logic [          31:0] jump_to_q      [Rings];
  logic [          23:0] jump_block_q   [Rings];
  logic [           4:0] jump_word_q    [Rings];
  logic [StageSlotW-1:0] issue_slot_q   [Rings];
  logic [          31:0] block_record_q [Rings] [StageBlocks];
  logic [          55:0] block_address_q[Rings];
  logic [     Rings-1:0] ready_q;
  logic [     Rings-1:0] older_q        [Rings];
  logic [     TickW-1:0] combine_count_q[Rings];
  logic [     Rings-1:0] combine_due_q;
  logic                  relaxed_q;

  // next burst of each ring
  logic [     Rings-1:0] full;
  logic [     Rings-1:0] jump_here;
  logic [     Rings-1:0] pending;
  logic [     Rings-1:0] staged;
  logic [     Rings-1:0] partial_ok;
  logic [     Rings-1:0] ready;
  logic [     Rings-1:0] eligible;
  logic [     Rings-1:0] last_block;
  logic [           4:0] last_word      [Rings];
  logic [           1:0] beats_less     [Rings];
  logic [          31:0] burst_end      [Rings];
  logic [          31:0] burst_record   [Rings];

  always_comb begin
    for (int r = 0; r < Rings; r++) begin
      full[r] = written_q[r][31:8] != issued_q[r][31:8];
      jump_here[r] = jump_valid_q[r] && jump_block_q[r] == issued_q[r][31:8];
      // a full block of a long record can leave the issue point past the last record end
      pending[r] = complete_q[r][31:8] == issued_q[r][31:8] &&
          complete_q[r][7:3] > issued_q[r][7:3];
      staged[r] = written_q[r] != issued_q[r];
      partial_ok[r] = (mode_i[r] == RING_LOW_LATENCY) ? pending[r]
          : ((flush_i[r] || combine_due_q[r]) && staged[r]);
      ready[r] = full[r] || partial_ok[r];
      last_block[r] = &(issued_q[r][29:8] | ~ring_mask_i[r][29:8]);

      if (full[r]) begin
        last_word[r] = jump_here[r] ? jump_word_q[r] : 5'd31;
        burst_end[r] = jump_here[r] ? jump_from_q[r] : {issued_q[r][31:8] + 24'd1, 8'd0};
        burst_record[r] = block_record_q[r][issue_slot_q[r]];
      end else if (mode_i[r] == RING_LOW_LATENCY) begin
        last_word[r] = complete_q[r][7:3] - 5'd1;
        burst_end[r] = complete_q[r];
        burst_record[r] = complete_q[r];
      end else begin
        last_word[r] = written_q[r][7:3] - 5'd1;
        burst_end[r] = written_q[r];
        burst_record[r] = complete_q[r];
      end
      beats_less[r] = last_word[r][4:3] - issued_q[r][7:6];

      eligible[r] = ready[r] && ring_active_i[r] && (full[r] || relaxed_q) &&
          {1'b0, beats_i} + (CountW + 1)'(beats_less[r]) + (CountW + 1)'(1) <= {1'b0, beat_limit_i};
    end
  end

  // oldest waiting ring, rings that became ready in this cycle count as youngest
  logic [Rings-1:0] rise;
  logic [Rings-1:0] select;
  logic [Rings-1:0] renew;
  logic [Rings-1:0] above  [Rings];

  always_comb begin
    rise = ready & ~ready_q;
    for (int i = 0; i < Rings; i++) begin
      logic [Rings-1:0] ahead;
      above[i]  = {Rings{1'b1}} << (i + 1);
      ahead     = rise[i] ? (rise & above[i]) : (rise | older_q[i]);
      select[i] = eligible[i] && (eligible & ~ahead & ~(Rings'(1) << i)) == '0;
    end
  end

  // issue
  logic             aw_free;
  logic             room;
  logic             take_post;
  logic             take_data;
  logic             post_first;
  logic [      2:0] post_wait_q;
  logic [RingW-1:0] pick;

  assign aw_free = !aw_valid_o || aw_ready_i;
  assign room = aw_free && wq_room_i && !quiesce_i && bursts_i < burst_limit_i &&
      beats_i < beat_limit_i;
  // A writeback goes when no data burst is eligible or after PostPatience data bursts have passed
  // it. Publish timers of all rings expire on the same tick, and writebacks issued ahead of data
  // would hold every ring's records behind them.
  assign post_first = post_valid_i && (!(|eligible) || 32'(post_wait_q) >= PostPatience);
  assign take_post = room && post_first;
  assign take_data = room && !post_first && (|eligible);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_wait_q <= '0;
    end else if (!post_valid_i || take_post) begin
      post_wait_q <= '0;
    end else if (take_data) begin
      post_wait_q <= post_wait_q + 3'd1;
    end
  end

  always_comb begin
    pick = '0;
    for (int r = 0; r < Rings; r++) begin
      if (select[r]) begin
        pick = RingW'(r);
      end
    end
  end

  function automatic logic [RingW-1:0] ring_id(input logic [RingW-1:0] index);
    ring_id = (index == RingW'(RequestIndex)) ? RingW'(RequestRing) : index;
  endfunction

  // burst fields of the picked ring
  logic [          55:0] pick_address;
  logic [          31:0] pick_start;
  logic [           1:0] pick_beats_less;
  logic [           2:0] pick_last_word;
  logic [StageSlotW-1:0] pick_slot;
  logic                  pick_full;
  logic [          31:0] pick_record;

  always_comb begin
    pick_address    = '0;
    pick_start      = '0;
    pick_beats_less = '0;
    pick_last_word  = '0;
    pick_slot       = '0;
    pick_full       = 1'b0;
    pick_record     = '0;
    for (int r = 0; r < Rings; r++) begin
      if (pick == RingW'(r)) begin
        pick_address    = block_address_q[r];
        pick_start      = issued_q[r];
        pick_beats_less = beats_less[r];
        pick_last_word  = last_word[r][2:0];
        pick_slot       = issue_slot_q[r];
        pick_full       = full[r];
        pick_record     = burst_record[r];
      end
    end
  end

  assign renew = rise | ((take_data && !pick_full) ? Rings'(1) << pick : '0);

  assign post_issue_o    = take_post;
  assign issue_valid_o   = take_post || take_data;
  assign issue_ring_o    = take_post ? post_ring_i : pick;
  assign issue_publish_o = take_post;
  assign issue_beats_o   = take_post ? 3'd1 : 3'(pick_beats_less) + 3'd1;
  assign issue_value_o   = take_post ? post_pointer_i : pick_record;
  assign issue_start_o   = take_post ? '0 : pick_start;

  // address channel and the W queue entry that follows it
  logic                  side_publish_q;
  logic [     RingW-1:0] side_ring_q;
  logic [StageSlotW-1:0] side_slot_q;
  logic [           1:0] side_beat_q;
  logic [           2:0] side_beats_q;
  logic [           2:0] side_first_q;
  logic [           2:0] side_last_q;
  logic                  side_frees_q;
  logic [          63:0] side_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_o     <= 1'b0;
      aw_o           <= '0;
      side_publish_q <= 1'b0;
      side_ring_q    <= '0;
      side_slot_q    <= '0;
      side_beat_q    <= '0;
      side_beats_q   <= '0;
      side_first_q   <= '0;
      side_last_q    <= '0;
      side_frees_q   <= 1'b0;
      side_data_q    <= '0;
    end else if (take_post) begin
      aw_valid_o     <= 1'b1;
      aw_o.id        <= ring_id(post_ring_i);
      aw_o.addr      <= {post_address_i[63:6], 6'd0};
      aw_o.len       <= 8'd0;
      aw_o.size      <= SizeBeat;
      aw_o.burst     <= BurstIncr;
      aw_o.cache     <= CacheNonBufferable;
      aw_o.prot      <= ProtData;
      side_publish_q <= 1'b1;
      side_ring_q    <= post_ring_i;
      side_slot_q    <= '0;
      side_beat_q    <= '0;
      side_beats_q   <= 3'd1;
      side_first_q   <= post_address_i[5:3];
      side_last_q    <= post_address_i[5:3];
      side_frees_q   <= 1'b0;
      side_data_q    <= post_data_i;
    end else if (take_data) begin
      aw_valid_o     <= 1'b1;
      aw_o.id        <= ring_id(pick);
      aw_o.addr      <= {pick_address, pick_start[7:6], 6'd0};
      aw_o.len       <= 8'(pick_beats_less);
      aw_o.size      <= SizeBeat;
      aw_o.burst     <= BurstIncr;
      aw_o.cache     <= CacheNonBufferable;
      aw_o.prot      <= ProtData;
      side_publish_q <= 1'b0;
      side_ring_q    <= pick;
      side_slot_q    <= pick_slot;
      side_beat_q    <= pick_start[7:6];
      side_beats_q   <= 3'(pick_beats_less) + 3'd1;
      side_first_q   <= pick_start[5:3];
      side_last_q    <= pick_last_word;
      side_frees_q   <= pick_full;
      side_data_q    <= '0;
    end else if (aw_ready_i) begin
      aw_valid_o <= 1'b0;
    end
  end

  assign push_valid_o   = aw_valid_o && aw_ready_i;
  assign push_ring_o    = side_ring_q;
  assign push_slot_o    = side_slot_q;
  assign push_beat_o    = side_beat_q;
  assign push_beats_o   = side_beats_q;
  assign push_first_o   = side_first_q;
  assign push_last_o    = side_last_q;
  assign push_frees_o   = side_frees_q;
  assign push_publish_o = side_publish_q;
  assign push_data_o    = side_data_q;

  // per-ring state
  logic [Rings-1:0] issue_here;
  logic [Rings-1:0] event_here;

  always_comb begin
    for (int r = 0; r < Rings; r++) begin
      issue_here[r] = take_data && pick == RingW'(r);
      event_here[r] = event_valid_i && event_i.ring == RingW'(r);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jump_valid_q  <= '0;
      ready_q       <= '0;
      combine_due_q <= '0;
      relaxed_q     <= 1'b0;
      for (int r = 0; r < Rings; r++) begin
        written_q[r]       <= '0;
        complete_q[r]      <= '0;
        issued_q[r]        <= '0;
        jump_from_q[r]     <= '0;
        jump_to_q[r]       <= '0;
        jump_block_q[r]    <= '0;
        jump_word_q[r]     <= '0;
        issue_slot_q[r]    <= '0;
        block_address_q[r] <= '0;
        older_q[r]         <= '0;
        combine_count_q[r] <= '0;
        write_pointer_o[r] <= '0;
        for (int s = 0; s < StageBlocks; s++) begin
          block_record_q[r][s] <= '0;
        end
      end
    end else begin
      // below an eighth of the slots or a sixteenth of the beats free, only bursts that reach
      // their block end are issued
      relaxed_q <= 32'(bursts_i) + 32'(burst_limit_i >> 5) < 32'(burst_limit_i) &&
          32'(beats_i) + 32'(beat_limit_i >> 4) + 4 <= 32'(beat_limit_i);
      ready_q <= ready & ring_active_i;

      for (int r = 0; r < Rings; r++) begin
        write_pointer_o[r] <= complete_q[r] & ring_mask_i[r];

        if (ring_clear_i[r]) begin
          written_q[r]       <= '0;
          complete_q[r]      <= '0;
          issued_q[r]        <= '0;
          jump_valid_q[r]    <= 1'b0;
          issue_slot_q[r]    <= '0;
          block_address_q[r] <= base_i[r][63:8];
          combine_count_q[r] <= '0;
          combine_due_q[r]   <= 1'b0;
          for (int s = 0; s < StageBlocks; s++) begin
            block_record_q[r][s] <= '0;
          end
        end else begin
          if (issue_here[r]) begin
            if (full[r]) begin
              issue_slot_q[r] <= issue_slot_q[r] + StageSlotW'(1);
              if (jump_here[r]) begin
                issued_q[r]        <= jump_to_q[r];
                jump_valid_q[r]    <= 1'b0;
                block_address_q[r] <= base_i[r][63:8];
              end else begin
                issued_q[r]        <= burst_end[r];
                block_address_q[r] <= last_block[r] ? base_i[r][63:8] : block_address_q[r] + 56'd1;
              end
            end else begin
              issued_q[r] <= burst_end[r];
            end
          end

          // last record end in the block of each group's last word
          if (event_here[r]) begin
            written_q[r] <= event_i.marker ? event_i.jump : event_i.end_position;
            if (event_i.eop) begin
              complete_q[r] <= event_i.end_position;
            end
            for (int s = 0; s < StageBlocks; s++) begin
              if (StageSlotW'(s) == (event_i.straddle ? event_i.slot + StageSlotW'(1) : event_i.slot)) begin
                block_record_q[r][s] <= event_i.eop ? event_i.end_position : complete_q[r];
              end
            end
            if (event_i.marker) begin
              jump_valid_q[r] <= 1'b1;
              jump_from_q[r]  <= event_i.end_position;
              jump_to_q[r]    <= event_i.jump;
              jump_block_q[r] <= event_i.position[31:8];
              jump_word_q[r]  <= event_i.position[7:3];
            end
          end

          // combining timer, started by the first byte staged after an issue
          if (mode_i[r] != RING_COMBINE || !staged[r] || issue_here[r] ||
              combine_timer_i[r] == '0) begin
            combine_count_q[r] <= '0;
            combine_due_q[r]   <= 1'b0;
          end else if (tick_i && !combine_due_q[r]) begin
            combine_count_q[r] <= combine_count_q[r] + TickW'(1);
            if (combine_count_q[r] + TickW'(1) >= combine_timer_i[r]) begin
              combine_due_q[r] <= 1'b1;
            end
          end
        end
      end

      // age order
      for (int i = 0; i < Rings; i++) begin
        if (renew[i]) begin
          older_q[i] <= renew & above[i];
        end else begin
          older_q[i] <= older_q[i] | renew;
        end
      end
    end
  end

`ifndef SYNTHESIS
  burst_inside_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o |-> 3'(aw_o.addr[7:6]) + 3'(aw_o.len[1:0]) <= 3'd3 && aw_o.len <= 8'd3);

  burst_beats_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o |-> 32'(side_beats_q) == 32'(aw_o.len) + 1);

  one_selected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      select
  ) && (|eligible == |select));

  issue_moves_forward_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_data |-> pick_start[2:0] == 3'd0 && pick_record[2:0] == 3'd0);

  positions_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i |-> event_i.position[2:0] == 3'd0 && event_i.end_position[2:0] == 3'd0);

  writeback_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_valid_i |-> post_address_i[2:0] == 3'd0);

  wq_room_on_push_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_post |-> !take_data);
`endif

endmodule
