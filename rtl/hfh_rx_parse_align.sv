module hfh_rx_parse_align
  import hfh_pkg::*;
#(
    parameter int unsigned EndW = 18
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      beat_valid_i,
    input  logic        [StreamW-1:0] beat_i,
    input  logic                      beat_last_i,
    input  logic        [        4:0] beat_bytes_i,
    input  logic        [        3:0] shift_i,
    input  logic                      payload_i,
    input  logic                      window_i,
    input  logic signed [   EndW-1:0] payload_end_i,
    output logic                      window_valid_o,
    output logic                      window_final_o,
    output logic        [        4:0] window_bytes_o,
    output logic        [StreamW-1:0] window_data_o,
    output logic                      tail_valid_o,
    output logic        [        4:0] tail_bytes_o,
    output logic        [StreamW-1:0] tail_data_o
);

  localparam logic signed [EndW-1:0] FullBeat = EndW'(StreamBytes);

  // the first two bytes of a beat never start a payload
  logic [StreamW-1:16] previous_q;

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      previous_q <= beat_i[StreamW-1:16];
    end
  end

  // payload end seen from this beat, cut short by the end of the frame
  logic signed [EndW-1:0] beat_end;
  logic signed [EndW-1:0] end_here;
  logic signed [EndW-1:0] shift;
  logic signed [EndW-1:0] window_end;

  assign beat_end = $signed({{(EndW - 5) {1'b0}}, beat_bytes_i});
  assign shift = $signed({{(EndW - 4) {1'b0}}, shift_i});
  assign end_here = (beat_last_i && payload_end_i > beat_end) ? beat_end : payload_end_i;
  assign window_end = end_here + FullBeat - shift;

  // An output beat starts at the shift offset of an input beat. It is a window beat when it
  // runs into the next input beat and a tail beat when it ends inside its own.
  logic window_valid;
  logic window_final;
  logic [4:0] window_bytes;
  logic tail_valid;
  logic [4:0] tail_bytes;

  assign window_valid = beat_valid_i && window_i && (end_here > 0);
  assign window_final = (end_here <= shift);
  assign window_bytes = (window_end >= FullBeat) ? 5'(StreamBytes) : window_end[4:0];

  assign tail_valid   = beat_valid_i && payload_i && (end_here > shift) && (end_here <= FullBeat);
  assign tail_bytes   = end_here[4:0] - {1'b0, shift_i};

  // shifter, legal payload offsets are 2, 6, 10 and 14
  logic [StreamW-1:0] window_shifted;
  logic [StreamW-1:0] tail_shifted;

  always_comb begin
    case (shift_i[3:2])
      2'd0: begin
        window_shifted = {beat_i[2*8-1:0], previous_q[StreamW-1:2*8]};
        tail_shifted   = {16'b0, beat_i[StreamW-1:2*8]};
      end
      2'd1: begin
        window_shifted = {beat_i[6*8-1:0], previous_q[StreamW-1:6*8]};
        tail_shifted   = {48'b0, beat_i[StreamW-1:6*8]};
      end
      2'd2: begin
        window_shifted = {beat_i[10*8-1:0], previous_q[StreamW-1:10*8]};
        tail_shifted   = {80'b0, beat_i[StreamW-1:10*8]};
      end
      default: begin
        window_shifted = {beat_i[14*8-1:0], previous_q[StreamW-1:14*8]};
        tail_shifted   = {112'b0, beat_i[StreamW-1:14*8]};
      end
    endcase
  end

  // bytes past the count are zero
  function automatic logic [StreamW-1:0] byte_mask(logic [4:0] count);
    logic [StreamW-1:0] mask;
    for (int unsigned lane = 0; lane < StreamBytes; lane++) begin
      mask[lane*8+:8] = (5'(lane) < count) ? 8'hff : 8'h00;
    end
    return mask;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_o <= 1'b0;
      window_final_o <= 1'b0;
      window_bytes_o <= '0;
      tail_valid_o   <= 1'b0;
      tail_bytes_o   <= '0;
    end else begin
      window_valid_o <= window_valid;
      window_final_o <= window_final;
      window_bytes_o <= window_bytes;
      tail_valid_o   <= tail_valid;
      tail_bytes_o   <= tail_bytes;
    end
  end

  always_ff @(posedge clk_i) begin
    window_data_o <= window_shifted & byte_mask(window_bytes);
    tail_data_o   <= tail_shifted & byte_mask(tail_bytes);
  end

`ifndef SYNTHESIS
  payload_offset_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (window_valid || tail_valid) |-> shift_i[1:0] == 2'b10);

  window_bytes_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_valid |-> window_bytes >= 5'd1 && window_bytes <= 5'(StreamBytes));

  tail_bytes_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_valid |-> tail_bytes >= 5'd1 && tail_bytes < 5'(StreamBytes));
`endif

endmodule
