module hfh_frame_gearbox
  import hfh_frame_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               slice_valid_i,
    input  split_slice_t       slice_i,
    output logic               write_o      [2],
    output hfh_pkg::hfh_beat_t write_beat_o [2]
);

  localparam int unsigned Slots = hfh_pkg::BeatBytes;
  localparam int unsigned CountW = LaneW + 1;
  localparam int unsigned StopW = SlotW + 1;
  localparam int unsigned StreamW = hfh_pkg::StreamW;

  typedef logic [8*Slots-1:0] slots_t;

  slots_t                 held_q;
  slots_t                 base;
  slots_t                 merged;
  slots_t                 spilled;
  slots_t                 fresh;
  logic   [2*StreamW-1:0] doubled;
  logic   [  StreamW-1:0] rotated;
  logic   [  StreamW-1:0] shifted;
  logic   [          7:0] turn;
  logic   [    SlotW-1:0] start;
  logic   [   CountW-1:0] count;
  logic   [    StopW-1:0] stop;
  logic   [    LaneW-1:0] spill;
  logic                   fill;
  logic                   over;
  logic                   current;

  // lane i of the beat goes to slot (i + rotate) mod 64
  assign doubled = {slice_i.data, slice_i.data};
  assign turn = 8'(StreamW) - {1'b0, slice_i.current_rotate[LaneW-1:0], 3'b000};
  assign rotated = doubled[turn+:StreamW];
  assign start = SlotW'(slice_i.current_low) + slice_i.current_rotate;
  assign count = CountW'(slice_i.current_high) - CountW'(slice_i.current_low) + CountW'(1'b1);
  assign stop = StopW'(start) + StopW'(count);
  assign fill = stop >= StopW'(Slots);
  assign over = stop > StopW'(Slots);
  assign spill = over ? LaneW'(stop) : '0;
  assign current = slice_valid_i && slice_i.current_valid;

  // slots above the fill level of a beat in progress are always zero
  assign base = slice_i.current_first ? '0 : held_q;

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    localparam int unsigned Slot = slot;
    logic [StopW-1:0] distance;

    // slots below the start wrap to distances far above the count, and at most 15 bytes spill
    assign distance = StopW'(Slot) - StopW'(start);
    assign merged[8*slot+:8] = (distance < StopW'(count)) ? rotated[8*(Slot%Lanes)+:8]
                                                         : base[8*slot+:8];

    if (slot < Lanes - 1) begin : gen_spill
      assign spilled[8*slot+:8] = (LaneW'(Slot) < spill) ? rotated[8*slot+:8] : 8'h00;
    end else begin : gen_clear
      assign spilled[8*slot+:8] = 8'h00;
    end
  end

  // the next message starts at slot 0 of a new beat
  assign shifted = slice_i.data >> {slice_i.next_low, 3'b000};
  assign fresh   = {{(8 * (Slots - Lanes)) {1'b0}}, shifted};

  always_ff @(posedge clk_i) begin
    if (slice_valid_i && slice_i.next_valid) begin
      held_q <= fresh;
    end else if (current && !slice_i.current_last) begin
      held_q <= fill ? spilled : merged;
    end
  end

  assign write_o[0] = current && (fill || slice_i.current_last);
  assign write_beat_o[0] = '{last: slice_i.current_last && !over, data: merged};
  assign write_o[1] = current && slice_i.current_last && over;
  assign write_beat_o[1] = '{last: 1'b1, data: spilled};

`ifndef SYNTHESIS
  segment_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      current |-> slice_i.current_high >= slice_i.current_low);

  next_after_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slice_valid_i && slice_i.next_valid |-> current && slice_i.current_last);
`endif

endmodule
