module hfh_recov_issue
  import hfh_pkg::*;
  import hfh_recov_pkg::*;
#(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned ContextIndexW = $clog2(CFG.num_contexts)
) (
    input  logic                               clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           [        TimeW-1:0] time_i,
    output logic                               request_valid_o,
    output hfh_flit_t                          request_flit_o,
    input  logic                               request_ready_i,
    input  logic                               request_space_ok_i,
    input  logic                               request_ring_enable_i,
    input  logic           [        UnitW-1:0] free_units_i          [   CFG.num_lanes],
    input  ctx_state_e                         state_i               [CFG.num_contexts],
    input  logic                               lane_i                [CFG.num_contexts],
    input  logic           [     ChannelW-1:0] channel_i             [CFG.num_contexts],
    input  logic           [              7:0] generation_i          [CFG.num_contexts],
    input  request_kind_e                      kind_i                [CFG.num_contexts],
    input  logic           [     ReserveW-1:0] units_i               [CFG.num_contexts],
    input  logic           [     ReserveW-1:0] need_i                [CFG.num_contexts],
    input  logic                               free_now_i            [CFG.num_contexts],
    input  logic                               entry_write_i,
    input  logic           [ContextIndexW-1:0] entry_write_index_i,
    input  request_entry_t                     entry_write_data_i,
    output logic                               pick_o,
    output logic           [ContextIndexW-1:0] pick_index_o,
    output logic           [ContextIndexW-1:0] send_index_o,
    output logic                               abort_o,
    output logic                               done_o,
    output logic           [     ReserveW-1:0] done_units_o,
    output logic                               credit_write_o,
    output logic           [     ContextW-1:0] credit_write_context_o,
    output logic           [      CreditW-1:0] credit_write_data_o,
    input  logic                               credit_write_ready_i
);

  localparam int unsigned NumLanes = CFG.num_lanes;
  localparam int unsigned NumContexts = CFG.num_contexts;
  localparam int unsigned SumGroup = 8;
  localparam int unsigned SumGroups = (NumContexts + SumGroup - 1) / SumGroup;
  localparam int unsigned SumW = ReserveW + ContextIndexW;

  function automatic logic [ContextW-1:0] widen(input logic [ContextIndexW-1:0] index);
    logic [ContextW-1:0] wide;
    wide = '0;
    wide[ContextIndexW-1:0] = index;
    return wide;
  endfunction

  // reserved units of each lane, summed in two registered steps
  logic [ SumW-1:0] partial_q  [NumLanes] [SumGroups];
  logic [ SumW-1:0] reserved_q [NumLanes];
  logic [UnitW-1:0] available_q[NumLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        reserved_q[l]  <= '0;
        available_q[l] <= '0;
        for (int unsigned g = 0; g < SumGroups; g++) begin
          partial_q[l][g] <= '0;
        end
      end
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        logic [SumW-1:0] total;
        logic [  SumW:0] taken;
        total = '0;
        for (int unsigned g = 0; g < SumGroups; g++) begin
          logic [SumW-1:0] part;
          part = '0;
          for (int unsigned k = 0; k < SumGroup; k++) begin
            if (g * SumGroup + k < NumContexts) begin
              if (lane_i[g*SumGroup+k] == 1'(l)) begin
                part = part + SumW'(units_i[g*SumGroup+k]);
              end
            end
          end
          partial_q[l][g] <= part;
          total = total + partial_q[l][g];
        end
        reserved_q[l] <= total;
        taken = {1'b0, reserved_q[l]} + (SumW + 1)'(TransitUnits);
        available_q[l] <= (SumW + 1)'(free_units_i[l]) > taken
            ? UnitW'((SumW + 1)'(free_units_i[l]) - taken) : '0;
      end
    end
  end

  // a request waits until its lane can promise its units, or the chunk floor for a larger one
  function automatic logic [ReserveW-1:0] floor_of(input logic [ReserveW-1:0] asked);
    return 32'(asked) < ChunkFloor ? asked : ReserveW'(ChunkFloor);
  endfunction

  // pick, one record at a time through the request RAM
  typedef enum logic [1:0] {
    ISSUE_IDLE = 2'd0,
    ISSUE_READ = 2'd1,
    ISSUE_SEND = 2'd2,
    ISSUE_WAIT = 2'd3
  } issue_state_e;

  issue_state_e                       state_q;
  logic           [ContextIndexW-1:0] index_q;
  logic           [              2:0] settle_q;
  logic           [     ReserveW-1:0] units_q;
  logic           [      CreditW-1:0] credit_q;
  logic                               written_q;
  hfh_flit_t                          flit_q;
  request_entry_t                     entry;

  always_comb begin
    logic found;
    found        = 1'b0;
    pick_index_o = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      if (!found && state_i[c] == CTX_ISSUE && !free_now_i[c]
          && available_q[lane_i[c]] >= UnitW'(floor_of(
              need_i[c]
          ))) begin
        found        = 1'b1;
        pick_index_o = ContextIndexW'(c);
      end
    end
    pick_o = found && state_q == ISSUE_IDLE && settle_q == '0
        && request_ring_enable_i && request_space_ok_i;
  end

  hfh_ram_1r1w #(
      .DEPTH(NumContexts),
      .WIDTH($bits(request_entry_t))
  ) u_request (
      .clk_i       (clk_i),
      .write_i     (entry_write_i),
      .write_addr_i(entry_write_index_i),
      .write_data_i(entry_write_data_i),
      .read_i      (pick_o),
      .read_addr_i (pick_index_o),
      .read_data_o (entry)
  );

  // A record is withdrawn when the request ring is disabled, because the ring takes nothing
  // then, and it is put back when the lane buffer filled up between the pick and the record.
  // A context freed by its lane after the pick sends nothing.
  logic                short;
  logic                gone;
  logic [   UnitW-1:0] lane_units;
  logic [ReserveW-1:0] need;
  logic [ReserveW-1:0] granted;
  logic [        31:0] credit;

  assign lane_units = available_q[lane_i[index_q]];
  assign need = need_i[index_q];
  assign granted = lane_units >= UnitW'(need) ? need : ReserveW'(lane_units);
  assign credit = (kind_i[index_q] == REQUEST_RETRANSMIT ? 32'(granted) : 32'(granted) - 32'd2)
      * UnitBytes;
  assign short = lane_units < UnitW'(floor_of(need));
  assign gone = state_i[index_q] != CTX_ISSUING;
  assign abort_o = (state_q == ISSUE_SEND && (short || gone))
      || (state_q == ISSUE_WAIT && !request_ring_enable_i);
  assign done_o = request_valid_o && request_ready_i && request_ring_enable_i;

  // the credit is written while the record waits, and the record is offered once it is
  assign credit_write_o = state_q == ISSUE_WAIT && !written_q && credit_write_ready_i;
  assign credit_write_context_o = widen(index_q);
  assign credit_write_data_o = credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ISSUE_IDLE;
      index_q   <= '0;
      units_q   <= '0;
      credit_q  <= '0;
      written_q <= 1'b0;
      settle_q  <= '0;
      flit_q    <= '0;
    end else begin
      if (settle_q != '0) begin
        settle_q <= settle_q - 3'd1;
      end
      if (credit_write_o) begin
        written_q <= 1'b1;
      end
      case (state_q)
        ISSUE_IDLE: begin
          if (pick_o) begin
            state_q <= ISSUE_READ;
            index_q <= pick_index_o;
          end
        end
        ISSUE_READ: begin
          state_q <= ISSUE_SEND;
        end
        ISSUE_SEND: begin
          if (short || gone) begin
            state_q <= ISSUE_IDLE;
          end else begin
            state_q <= ISSUE_WAIT;
            units_q <= granted;
            credit_q <= CreditW'(credit);
            written_q <= 1'b0;
            flit_q <= '0;
            flit_q.sop <= 1'b1;
            flit_q.eop <= 1'b1;
            flit_q.urgent <= 1'b1;
            flit_q.item.kind <= KIND_REQUEST;
            flit_q.item.channel <= channel_i[index_q];
            flit_q.item.line <= LINE_BLOCK;
            flit_q.item.position <= entry.first;
            flit_q.item.position_last <= entry.last;
            flit_q.item.timestamp <= time_i;
            flit_q.item.length <= LengthW'(32);
            flit_q.item.epoch <= entry.epoch;
            flit_q.item.first_in_packet <= 1'b1;
            flit_q.item.last_in_packet <= 1'b1;
            flit_q.data <= request_payload(
                entry.last,
                widen(
                    index_q
                ),
                generation_i[index_q] + 8'd1,
                kind_i[index_q],
                credit,
                entry.session
            );
          end
        end
        default: begin
          if (done_o || abort_o) begin
            state_q  <= ISSUE_IDLE;
            settle_q <= 3'd4;
          end
        end
      endcase
    end
  end

  assign request_valid_o = state_q == ISSUE_WAIT && written_q;
  assign request_flit_o  = flit_q;
  assign send_index_o    = index_q;
  assign done_units_o    = units_q;

`ifndef SYNTHESIS
  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_valid_o && !request_ready_i && request_ring_enable_i |=> !request_ring_enable_i
      || request_valid_o && $stable(
      request_flit_o
  ));

  credit_floor_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> units_q >= floor_of(
      need_i[index_q]
  ) && units_q <= need_i[index_q]);

  pick_issue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_o |-> state_i[pick_index_o] == CTX_ISSUE);
`endif

endmodule
