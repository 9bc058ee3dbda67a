module hfh_ring_publish #(
    parameter  hfh_pkg::hfh_cfg_t CFG   = hfh_pkg::HFH_CFG,
    localparam int unsigned       Rings = CFG.num_rings + 1
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [              31:0] ring_size_i    [Rings],
    input logic [              31:0] ring_mask_i    [Rings],
    input logic [hfh_pkg::TickW-1:0] publish_timer_i[Rings],
    input logic [              31:0] threshold_i    [Rings],
    input logic [              63:0] writeback_i    [Rings],
    input logic [              31:0] read_pointer_i [Rings],
    input logic [         Rings-1:0] irq_enable_i,
    input logic [         Rings-1:0] ring_active_i,
    input logic [         Rings-1:0] ring_clear_i,
    input logic [         Rings-1:0] irq_clear_i,
    input logic                      tick_i,
    input logic                      quiesce_i,

    input logic                      record_valid_i,
    input logic [hfh_pkg::RingW-1:0] record_ring_i,
    input logic [              31:0] record_end_i,
    input logic                      record_urgent_i,

    input logic                      done_valid_i,
    input logic [hfh_pkg::RingW-1:0] done_ring_i,
    input logic                      done_publish_i,
    input logic [              31:0] done_value_i,
    input logic                      done_error_i,

    input logic post_issue_i,

    output logic [         Rings-1:0] flush_o,
    output logic                      post_valid_o,
    output logic [hfh_pkg::RingW-1:0] post_ring_o,
    output logic [              63:0] post_address_o,
    output logic [              63:0] post_data_o,
    output logic [              31:0] post_pointer_o,
    output logic [              31:0] post_position_o,

    output logic [Rings-1:0] irq_o,
    output logic [Rings-1:0] irq_status_o,
    output logic [Rings-1:0] publish_o,
    output logic [     31:0] published_pointer_o[Rings]
);

  import hfh_pkg::*;

  // free space after each record, two stages
  logic             check_valid_q;
  logic [RingW-1:0] check_ring_q;
  logic [     31:0] check_end_q;
  logic [     31:0] check_used_q;
  logic             check_urgent_q;
  logic             verdict_valid_q;
  logic [RingW-1:0] verdict_ring_q;
  logic [     31:0] verdict_end_q;
  logic             verdict_urgent_q;
  logic             verdict_low_q;
  logic [     31:0] record_used;
  logic             check_low;

  always_comb begin
    record_used = '0;
    check_low   = 1'b0;
    for (int r = 0; r < Rings; r++) begin
      if (record_ring_i == RingW'(r)) begin
        record_used = (record_end_i - read_pointer_i[r]) & ring_mask_i[r];
      end
      if (check_ring_q == RingW'(r)) begin
        check_low = ring_size_i[r] - check_used_q < threshold_i[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q    <= 1'b0;
      check_ring_q     <= '0;
      check_end_q      <= '0;
      check_used_q     <= '0;
      check_urgent_q   <= 1'b0;
      verdict_valid_q  <= 1'b0;
      verdict_ring_q   <= '0;
      verdict_end_q    <= '0;
      verdict_urgent_q <= 1'b0;
      verdict_low_q    <= 1'b0;
    end else begin
      check_valid_q   <= record_valid_i;
      verdict_valid_q <= check_valid_q;
      if (record_valid_i) begin
        check_ring_q   <= record_ring_i;
        check_end_q    <= record_end_i;
        check_used_q   <= record_used;
        check_urgent_q <= record_urgent_i;
      end
      if (check_valid_q) begin
        verdict_ring_q   <= check_ring_q;
        verdict_end_q    <= check_end_q;
        verdict_urgent_q <= check_urgent_q;
        verdict_low_q    <= check_low;
      end
    end
  end

  // per-ring publish state
  logic [     31:0] last_end_q   [Rings];
  logic [Rings-1:0] timer_run_q;
  logic [TickW-1:0] timer_q      [Rings];
  logic [Rings-1:0] due_q;
  logic [Rings-1:0] next_due_q;
  logic [Rings-1:0] error_seen_q;
  logic [     31:0] target_q     [Rings];
  logic [Rings-1:0] target_new_q;
  logic [Rings-1:0] covered_q;
  logic [     31:0] count_q      [Rings];
  logic [     31:0] acked_q      [Rings];
  logic [Rings-1:0] irq_status_q;
  logic [Rings-1:0] eligible;

  always_comb begin
    for (int r = 0; r < Rings; r++) begin
      eligible[r] = due_q[r] && covered_q[r] && !target_new_q[r] &&
          ring_active_i[r] && !error_seen_q[r] && !quiesce_i;
    end
  end

  // writeback request, round robin over rings
  logic [RingW-1:0] turn_q;
  logic [RingW-1:0] post_ring;
  logic             post_valid;

  always_comb begin
    post_valid = 1'b0;
    post_ring  = '0;
    for (int step = Rings - 1; step >= 0; step--) begin
      int candidate;
      candidate = int'(turn_q) + step;
      if (candidate >= Rings) begin
        candidate = candidate - Rings;
      end
      if (eligible[candidate]) begin
        post_valid = 1'b1;
        post_ring  = RingW'(candidate);
      end
    end
  end

  always_comb begin
    post_address_o  = '0;
    post_data_o     = '0;
    post_pointer_o  = '0;
    post_position_o = '0;
    for (int r = 0; r < Rings; r++) begin
      if (post_ring == RingW'(r)) begin
        post_address_o  = writeback_i[r];
        post_pointer_o  = target_q[r] & ring_mask_i[r];
        post_position_o = target_q[r];
        post_data_o     = {count_q[r] + 32'd1, target_q[r] & ring_mask_i[r]};
      end
    end
  end

  assign post_valid_o = post_valid;
  assign post_ring_o  = post_ring;

  // The free-space rule rests from its own start until the host moves its read pointer, because
  // the host has not yet answered the publish it caused. A record written meanwhile below the
  // threshold is owed, and a scan of one ring per cycle starts the publish once the pointer has
  // moved and the free space is still below the threshold.
  logic [RingW-1:0] scan_q;
  logic [RingW-1:0] scan_ring_q;
  logic [     31:0] scan_used_q;
  logic             scan_stale_q;
  logic [     31:0] pointer_seen_q[Rings];
  logic [Rings-1:0] rest_q;
  logic [Rings-1:0] owed_q;
  logic             scan_low;
  logic [     31:0] scan_used;

  always_comb begin
    scan_used = '0;
    scan_low  = 1'b0;
    for (int r = 0; r < Rings; r++) begin
      if (scan_q == RingW'(r)) begin
        scan_used = (last_end_q[r] - read_pointer_i[r]) & ring_mask_i[r];
      end
      if (scan_ring_q == RingW'(r)) begin
        scan_low = ring_size_i[r] - scan_used_q < threshold_i[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q       <= '0;
      scan_ring_q  <= '0;
      scan_used_q  <= '0;
      scan_stale_q <= 1'b0;
    end else begin
      scan_q       <= (32'(scan_q) + 1 >= Rings) ? '0 : scan_q + RingW'(1);
      scan_ring_q  <= scan_q;
      scan_used_q  <= scan_used;
      // a record whose verdict lands now is not in last_end_q yet, so this look cannot clear it
      scan_stale_q <= verdict_valid_q && verdict_ring_q == scan_q;
    end
  end

  // events of each ring in this cycle
  logic [Rings-1:0] record_here;
  logic [Rings-1:0] scan_here;
  logic [Rings-1:0] low_fire;
  logic [Rings-1:0] owe;
  logic [Rings-1:0] owed_fire;
  logic [Rings-1:0] issue_here;
  logic [Rings-1:0] done_here;
  logic [Rings-1:0] expire;
  logic [Rings-1:0] start;
  logic [Rings-1:0] begin_publish;
  logic [     31:0] end_now       [Rings];
  logic [     31:0] acked_next    [Rings];

  always_comb begin
    for (int r = 0; r < Rings; r++) begin
      record_here[r] = verdict_valid_q && verdict_ring_q == RingW'(r);
      scan_here[r] = scan_ring_q == RingW'(r);
      low_fire[r] = record_here[r] && verdict_low_q && !rest_q[r];
      owe[r] = record_here[r] && verdict_low_q && rest_q[r];
      owed_fire[r] = scan_here[r] && scan_low && owed_q[r] && !rest_q[r];
      issue_here[r] = post_issue_i && post_ring == RingW'(r);
      done_here[r] = done_valid_i && done_ring_i == RingW'(r);
      end_now[r] = record_here[r] ? verdict_end_q : last_end_q[r];
      expire[r] = timer_run_q[r] && tick_i && publish_timer_i[r] != '0 &&
          timer_q[r] + TickW'(1) >= publish_timer_i[r];
      start[r] = expire[r] || (record_here[r] && verdict_urgent_q) || low_fire[r] || owed_fire[r];
      // a collected publish begins when it takes its target at the issue of the waiting one
      begin_publish[r] = issue_here[r] ? (next_due_q[r] || start[r]) : (start[r] && !due_q[r]);
      acked_next[r] = (done_here[r] && !done_publish_i && !done_error_i && !error_seen_q[r]) ?
          done_value_i : acked_q[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q       <= '0;
      timer_run_q  <= '0;
      due_q        <= '0;
      next_due_q   <= '0;
      error_seen_q <= '0;
      target_new_q <= '0;
      covered_q    <= '0;
      irq_status_q <= '0;
      publish_o    <= '0;
      rest_q       <= '0;
      owed_q       <= '0;
      for (int r = 0; r < Rings; r++) begin
        pointer_seen_q[r]      <= '0;
        last_end_q[r]          <= '0;
        timer_q[r]             <= '0;
        target_q[r]            <= '0;
        count_q[r]             <= '0;
        acked_q[r]             <= '0;
        published_pointer_o[r] <= '0;
      end
    end else begin
      if (post_issue_i) begin
        turn_q <= (32'(post_ring) + 1 >= Rings) ? '0 : post_ring + RingW'(1);
      end

      for (int r = 0; r < Rings; r++) begin
        publish_o[r] <= issue_here[r];
        pointer_seen_q[r] <= read_pointer_i[r];
        // compared against the value the response brings, which saves a cycle on every publish
        covered_q[r] <= $signed(acked_next[r] - target_q[r]) >= 0;

        if (ring_clear_i[r]) begin
          last_end_q[r]          <= '0;
          timer_run_q[r]         <= 1'b0;
          timer_q[r]             <= '0;
          due_q[r]               <= 1'b0;
          next_due_q[r]          <= 1'b0;
          error_seen_q[r]        <= 1'b0;
          target_q[r]            <= '0;
          target_new_q[r]        <= 1'b0;
          count_q[r]             <= '0;
          acked_q[r]             <= '0;
          published_pointer_o[r] <= '0;
          rest_q[r]              <= 1'b0;
          owed_q[r]              <= 1'b0;
        end else begin
          last_end_q[r] <= end_now[r];

          // free-space rule at rest
          if (low_fire[r] || owed_fire[r]) begin
            rest_q[r] <= 1'b1;
          end else if (read_pointer_i[r] != pointer_seen_q[r]) begin
            rest_q[r] <= 1'b0;
          end
          if (begin_publish[r]) begin
            owed_q[r] <= 1'b0;
          end else if (owe[r]) begin
            owed_q[r] <= 1'b1;
          end else if (scan_here[r] && !scan_low && !scan_stale_q && !rest_q[r]) begin
            owed_q[r] <= 1'b0;
          end

          // the timer starts at the first record after a publish began, and an expiry collected
          // into a waiting publish stops it until then
          if (begin_publish[r] || expire[r]) begin
            timer_run_q[r] <= 1'b0;
          end else if (record_here[r] && !timer_run_q[r]) begin
            timer_run_q[r] <= 1'b1;
            timer_q[r]     <= '0;
          end else if (timer_run_q[r] && tick_i) begin
            timer_q[r] <= timer_q[r] + TickW'(1);
          end

          // the target is fixed when the publish becomes due, and a start while it waits is
          // collected into the next publish, which takes its target when this one issues
          if (issue_here[r]) begin
            due_q[r]        <= next_due_q[r] || start[r];
            next_due_q[r]   <= 1'b0;
            target_new_q[r] <= next_due_q[r] || start[r];
            if (next_due_q[r] || start[r]) begin
              target_q[r] <= end_now[r];
            end
          end else if (start[r] && due_q[r]) begin
            next_due_q[r]   <= 1'b1;
            target_new_q[r] <= 1'b0;
          end else if (start[r]) begin
            due_q[r]        <= 1'b1;
            target_new_q[r] <= 1'b1;
            target_q[r]     <= end_now[r];
          end else begin
            target_new_q[r] <= 1'b0;
          end

          if (issue_here[r]) begin
            count_q[r]             <= count_q[r] + 32'd1;
            published_pointer_o[r] <= target_q[r] & ring_mask_i[r];
          end

          // nothing at or after a failed burst is ever published
          if (done_here[r] && done_error_i) begin
            error_seen_q[r] <= 1'b1;
          end
          acked_q[r] <= acked_next[r];
        end

        // the interrupt status survives a disable and clears only by software, and a ring
        // stopped by a write error raises none until it is enabled again
        if (done_here[r] && done_publish_i && !done_error_i && !error_seen_q[r] &&
            !ring_clear_i[r]) begin
          irq_status_q[r] <= 1'b1;
        end else if (irq_clear_i[r]) begin
          irq_status_q[r] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < Rings; r++) begin
      flush_o[r] = due_q[r];
      irq_o[r] = irq_status_q[r] && irq_enable_i[r];
      irq_status_o[r] = irq_status_q[r];
    end
  end

`ifndef SYNTHESIS
  post_only_when_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) post_issue_i |-> post_valid);

  writeback_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_valid |-> post_address_o[2:0] == 3'd0);
`endif

endmodule
