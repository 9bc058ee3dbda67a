module hfh_frame_extract
  import hfh_frame_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         in_valid_i,
    input  staged_beat_t in_i,
    output logic         in_ready_o,
    output logic         out_valid_o,
    output staged_beat_t out_o,
    output candidate_t   out_candidates_o[Lanes],
    input  logic         out_ready_i
);

  logic               valid_q;
  staged_beat_t       beat_q;
  candidate_t         candidates_q[Lanes];
  candidate_t         candidates  [Lanes];
  logic         [7:0] carried;

  assign in_ready_o = !valid_q || out_ready_i;

  // a two-byte field ending at lane 0 starts in the previous beat
  assign carried = in_i.entry.beat.first ? 8'h00 : beat_q.entry.beat.data[hfh_pkg::StreamW-8+:8];

  function automatic logic [FarW-1:0] saturate(logic [SumW-1:0] sum);
    return {sum[SumW-1] || (sum[SumW-2:PosW] != '0), sum[PosW-1:0]};
  endfunction

  // every lane is taken as the end of a length field
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    logic [     7:0] current;
    logic [     7:0] earlier;
    logic [    15:0] field;
    logic [SumW-1:0] position;
    logic [SumW-1:0] last_sum;
    logic [SumW-1:0] next_sum;

    assign current = in_i.entry.beat.data[8*lane+:8];

    if (lane == 0) begin : gen_carried
      assign earlier = carried;
    end else begin : gen_inside
      assign earlier = in_i.entry.beat.data[8*(lane-1)+:8];
    end

    assign field = !in_i.settings.length_wide ? {8'h00, current}
                 : in_i.settings.length_big_endian ? {earlier, current} : {current, earlier};
    assign position = SumW'({in_i.index, LaneW'(lane)});
    assign last_sum = position + SumW'(field) + in_i.settings.end_offset;
    assign next_sum = position + SumW'(field) + in_i.settings.next_offset;

    assign candidates[lane].last = saturate(last_sum);
    assign candidates[lane].next = saturate(next_sum);
    assign candidates[lane].valid = $signed(SumW'(field)) >= $signed(in_i.settings.length_floor);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (in_ready_o) begin
      valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      beat_q <= in_i;
      candidates_q <= candidates;
    end
  end

  assign out_valid_o = valid_q;
  assign out_o = beat_q;
  assign out_candidates_o = candidates_q;

`ifndef SYNTHESIS
  hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));
`endif

endmodule
