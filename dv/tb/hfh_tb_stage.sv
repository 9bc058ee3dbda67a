// hfh_frame: the push has no port, so the descriptor's first cycle at desc_o stands for it, and
// the stamp gives the cycle in which the last byte left hfh_rx_parse
module hfh_tb_stage_frame
  import hfh_pkg::*;
#(
    parameter bit RECOVERY = 1'b0
) (
    input logic                      clk_i,
    input logic         [StampW-1:0] cycle_i,
    input logic                      in_valid_i,
    input logic                      desc_valid_o,
    input hfh_message_t              desc_o
);
  import hfh_tb_stage_pkg::*;

  longint cycle = 0;
  bit input_seen[2**StampW];

  always @(posedge clk_i) begin
    cycle++;
    input_seen[cycle_i] = in_valid_i;
    if (!RECOVERY && desc_valid_o && desc_o.kind == KIND_MESSAGE && enabled) begin
      automatic
      longint
      k = key(
          NoRing, int'(desc_o.channel), int'(desc_o.line), longint'(desc_o.position)
      );
      if (!stamp[StageFrame].exists(k)) begin
        automatic longint behind = longint'(StampW'(cycle_i - desc_o.stamp));
        if (!input_seen[desc_o.stamp])
          error($sformatf(
                "channel %0d position %0d: stamp %0d names a cycle without an input beat",
                desc_o.channel,
                desc_o.position,
                desc_o.stamp
                ));
        note(StageParse, NoRing, int'(desc_o.channel), int'(desc_o.line), longint'(desc_o.position),
             cycle - behind);
        note(StageFrame, NoRing, int'(desc_o.channel), int'(desc_o.line), longint'(desc_o.position),
             cycle);
      end
    end
  end

endmodule

// hfh_seq: the pick and the verdict have no port, so the descriptor handshake into the head
// register and the first flit on the lane output stand for them
module hfh_tb_stage_seq
  import hfh_pkg::*;
(
    input logic         clk_i,
    input logic         port_desc_valid_i[2],
    input hfh_message_t port_desc_i      [2],
    input logic         port_desc_ready_o[2],
    input logic         lane_valid_o,
    input hfh_flit_t    lane_flit_o
);
  import hfh_tb_stage_pkg::*;

  longint cycle = 0;

  always @(posedge clk_i) begin
    cycle++;
    for (int p = 0; p < 2; p++)
    if (port_desc_valid_i[p] && port_desc_ready_o[p] && port_desc_i[p].kind == KIND_MESSAGE)
      note(StageTake, NoRing, int'(port_desc_i[p].channel), int'(port_desc_i[p].line),
           longint'(port_desc_i[p].position), cycle);
    if (lane_valid_o && lane_flit_o.sop && lane_flit_o.item.kind == KIND_MESSAGE)
      note(StageLane, NoRing, int'(lane_flit_o.item.channel), int'(lane_flit_o.item.line),
           longint'(lane_flit_o.item.position), cycle);
  end

endmodule

// hfh_fanout: the queue write shows only in the registered item count, so each queue's items
// are followed in order from the lane input, and an item counts as written in the first cycle
// in which queue_items_o plus the items popped before that cycle reach it
module hfh_tb_stage_fanout
  import hfh_pkg::*;
#(
    parameter hfh_cfg_t CFG = HFH_CFG
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          lane_valid_i    [   CFG.num_lanes],
    input hfh_flit_t                     lane_flit_i     [   CFG.num_lanes],
    input hfh_subscription_t             subscription_i  [CFG.num_channels],
    input logic                          ring_enable_i   [   CFG.num_rings],
    input logic                          pop_valid_i,
    input logic              [RingW-1:0] pop_ring_i,
    input logic                          pop_lane_i,
    input logic                          pop_flit_valid_o,
    input hfh_flit_t                     pop_flit_o,
    input logic              [      7:0] queue_items_o   [   CFG.num_rings][CFG.num_lanes],
    input logic                          drop_valid_o    [   CFG.num_rings][CFG.num_lanes]
);
  import hfh_tb_stage_pkg::*;

  localparam int Rings = CFG.num_rings;
  localparam int Lanes = CFG.num_lanes;

  longint cycle = 0;
  longint pending_key[Rings][Lanes][$];
  int pending_flits[Rings][Lanes][$];
  longint written[Rings][Lanes];
  longint popped[Rings][Lanes];
  int head_flits[Rings][Lanes];
  bit lost[Rings][Lanes];
  bit open_ring[Lanes][Rings];
  int pop_ring_at[4];
  longint pop_key_at[4];
  longint pop_cycle_at[4];

  function automatic void forget(input int r);
    for (int l = 0; l < Lanes; l++) begin
      pending_key[r][l].delete();
      pending_flits[r][l].delete();
      written[r][l] = 0;
      popped[r][l] = 0;
      head_flits[r][l] = 0;
      lost[r][l] = 0;
      open_ring[l][r] = 0;
    end
  endfunction

  initial begin
    for (int r = 0; r < Rings; r++) forget(r);
    for (int i = 0; i < 4; i++) pop_ring_at[i] = -1;
  end

  always @(posedge clk_i) begin
    automatic int slot;
    cycle++;
    slot = int'(cycle % 4);

    if (!rst_ni) begin
      for (int r = 0; r < Rings; r++) forget(r);
      for (int i = 0; i < 4; i++) pop_ring_at[i] = -1;
    end else begin
      for (int r = 0; r < Rings; r++) if (!ring_enable_i[r]) forget(r);

      // queue writes shown by the item count of this cycle
      for (int r = 0; r < Rings; r++)
      for (int l = 0; l < Lanes; l++) begin
        automatic longint shown = longint'(queue_items_o[r][l]) + popped[r][l];
        if (drop_valid_o[r][l]) lost[r][l] = 1;
        // an item popped before the count showed it keeps no queue event and stays untraced
        if (written[r][l] < popped[r][l]) written[r][l] = popped[r][l];
        while (!lost[r][l] && written[r][l] < shown) begin
          automatic int at = int'(written[r][l] - popped[r][l]);
          if (at >= pending_key[r][l].size()) begin
            error($sformatf("ring %0d lane %0d counts an item the lane never sent", r, l));
            lost[r][l] = 1;
            break;
          end
          if (pending_key[r][l][at] >= 0) begin
            automatic longint k = pending_key[r][l][at];
            if (!stamp[StageQueue].exists(k) && enabled) stamp[StageQueue][k] = cycle;
          end
          written[r][l]++;
        end
      end

      // items entering from the lanes
      for (int l = 0; l < Lanes; l++)
      if (lane_valid_i[l]) begin
        automatic hfh_item_t item = lane_flit_i[l].item;
        for (int r = 0; r < Rings; r++) begin
          if (lane_flit_i[l].sop)
            open_ring[l][r] = subscription_i[item.channel].ring_mask[r] && ring_enable_i[r];
          if (!open_ring[l][r]) continue;
          if (lane_flit_i[l].sop) begin
            pending_key[r][l].push_back(
                item.kind == KIND_MESSAGE ? key(
                r, int'(item.channel), int'(item.line), longint'(item.position)) : -1);
            pending_flits[r][l].push_back(1);
          end else if (pending_flits[r][l].size() > 0) begin
            automatic int last = pending_flits[r][l].size() - 1;
            pending_flits[r][l][last] = pending_flits[r][l][last] + 1;
          end
          if (lane_flit_i[l].eop) open_ring[l][r] = 0;
        end
      end

      // pops, matched with the flit that returns two cycles later
      pop_ring_at[slot] = -1;
      if (pop_valid_i && int'(pop_ring_i) < Rings) begin
        automatic int r = int'(pop_ring_i);
        automatic int l = int'(pop_lane_i);
        pop_ring_at[slot]  = r;
        pop_cycle_at[slot] = cycle;
        pop_key_at[slot]   = -2;
        if (!lost[r][l] && pending_flits[r][l].size() > 0) begin
          if (head_flits[r][l] == 0) pop_key_at[slot] = pending_key[r][l][0];
          head_flits[r][l]++;
          if (head_flits[r][l] >= pending_flits[r][l][0]) begin
            void'(pending_key[r][l].pop_front());
            void'(pending_flits[r][l].pop_front());
            head_flits[r][l] = 0;
            popped[r][l]++;
          end
        end else if (!lost[r][l]) begin
          error($sformatf("ring %0d lane %0d popped while its queue is empty", r, l));
          lost[r][l] = 1;
        end
      end
      if (pop_flit_valid_o && pop_flit_o.sop && pop_flit_o.item.kind == KIND_MESSAGE) begin
        automatic int back = int'((cycle - 2) % 4);
        if (pop_ring_at[back] < 0) begin
          error($sformatf(
                "a popped flit of channel %0d came without a pop two cycles before",
                pop_flit_o.item.channel
                ));
        end else begin
          automatic
          longint
          k = key(
              pop_ring_at[back],
              int'(pop_flit_o.item.channel),
              int'(pop_flit_o.item.line),
              longint'(pop_flit_o.item.position)
          );
          if (pop_key_at[back] != -2 && pop_key_at[back] != k)
            error($sformatf(
                  "ring %0d: popped channel %0d position %0d, the queue order gives another item",
                  pop_ring_at[back],
                  pop_flit_o.item.channel,
                  pop_flit_o.item.position
                  ));
          note(StagePop, pop_ring_at[back], int'(pop_flit_o.item.channel),
               int'(pop_flit_o.item.line), longint'(pop_flit_o.item.position), pop_cycle_at[back]);
        end
      end
    end
  end

endmodule

bind hfh_frame hfh_tb_stage_frame #(
    .RECOVERY(RECOVERY)
) stage_monitor (
    .clk_i       (clk_i),
    .cycle_i     (cycle_i),
    .in_valid_i  (in_valid_i),
    .desc_valid_o(desc_valid_o),
    .desc_o      (desc_o)
);

bind hfh_seq hfh_tb_stage_seq stage_monitor (
    .clk_i            (clk_i),
    .port_desc_valid_i(port_desc_valid_i),
    .port_desc_i      (port_desc_i),
    .port_desc_ready_o(port_desc_ready_o),
    .lane_valid_o     (lane_valid_o),
    .lane_flit_o      (lane_flit_o)
);

bind hfh_fanout hfh_tb_stage_fanout #(
    .CFG(CFG)
) stage_monitor (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .lane_valid_i    (lane_valid_i),
    .lane_flit_i     (lane_flit_i),
    .subscription_i  (subscription_i),
    .ring_enable_i   (ring_enable_i),
    .pop_valid_i     (pop_valid_i),
    .pop_ring_i      (pop_ring_i),
    .pop_lane_i      (pop_lane_i),
    .pop_flit_valid_o(pop_flit_valid_o),
    .pop_flit_o      (pop_flit_o),
    .queue_items_o   (queue_items_o),
    .drop_valid_o    (drop_valid_o)
);
