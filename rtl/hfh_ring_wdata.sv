module hfh_ring_wdata #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                                push_valid_i,
    input  logic [          hfh_pkg::RingW-1:0] push_ring_i,
    input  logic [hfh_ring_pkg::StageSlotW-1:0] push_slot_i,
    input  logic [                         1:0] push_beat_i,
    input  logic [                         2:0] push_beats_i,
    input  logic [                         2:0] push_first_i,
    input  logic [                         2:0] push_last_i,
    input  logic                                push_frees_i,
    input  logic                                push_publish_i,
    input  logic [                        63:0] push_data_i,
    output logic                                room_o,

    output logic                                read_valid_o,
    output logic [          hfh_pkg::RingW-1:0] read_ring_o,
    output logic [hfh_ring_pkg::StageSlotW-1:0] read_slot_o,
    output logic [                         1:0] read_beat_o,
    input  logic [          hfh_pkg::BeatW-1:0] read_data_i,

    output logic                      release_valid_o,
    output logic [hfh_pkg::RingW-1:0] release_ring_o,

    input  logic                w_ready_i,
    output logic                w_valid_o,
    output hfh_pkg::hfh_axi_w_t w_o,
    output logic                empty_o
);

  import hfh_pkg::*;

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutW = $clog2(OutDepth);

  typedef struct packed {
    logic [RingW-1:0]                    ring;
    logic [hfh_ring_pkg::StageSlotW-1:0] slot;
    logic [1:0]                          beat;
    logic [2:0]                          beats;
    logic [2:0]                          first;
    logic [2:0]                          last;
    logic                                frees;
    logic                                publish;
    logic [63:0]                         data;
  } burst_t;

  // bursts whose AW was accepted, in AW order
  burst_t              queue_q       [QueueDepth];
  logic   [QueueW-1:0] queue_read_q;
  logic   [QueueW-1:0] queue_write_q;
  logic   [  QueueW:0] queue_count_q;
  burst_t              head;
  logic                head_valid;
  logic                pop;

  assign head       = queue_q[queue_read_q];
  assign head_valid = queue_count_q != '0;
  assign room_o     = 32'(queue_count_q) + 2 <= QueueDepth;

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      queue_q[queue_write_q] <= '{
          ring: push_ring_i,
          slot: push_slot_i,
          beat: push_beat_i,
          beats: push_beats_i,
          first: push_first_i,
          last: push_last_i,
          frees: push_frees_i,
          publish: push_publish_i,
          data: push_data_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (push_valid_i) begin
        queue_write_q <= queue_write_q + QueueW'(1);
      end
      if (pop) begin
        queue_read_q <= queue_read_q + QueueW'(1);
      end
      queue_count_q <= queue_count_q + (QueueW + 1)'(push_valid_i) - (QueueW + 1)'(pop);
    end
  end

  // one staging read per beat, a beat slot in the output FIFO reserved for each
  logic [   1:0] beat_q;
  logic          step;
  logic          last_beat;
  logic [   2:0] first_word;
  logic [   2:0] last_word;
  logic          pipe_valid_q;
  logic          pipe_publish_q;
  logic          pipe_last_q;
  logic [   7:0] pipe_words_q;
  logic [  63:0] pipe_data_q;
  logic [OutW:0] out_count_q;

  assign step = head_valid && 32'(out_count_q) + 32'(pipe_valid_q) < OutDepth;
  assign last_beat = 3'(beat_q) + 3'd1 == head.beats;
  assign pop = step && last_beat;
  assign first_word = (beat_q == 2'd0) ? head.first : 3'd0;
  assign last_word = last_beat ? head.last : 3'd7;

  assign read_valid_o = step && !head.publish;
  assign read_ring_o = head.ring;
  assign read_slot_o = head.slot;
  assign read_beat_o = head.beat + beat_q;

  assign release_valid_o = step && last_beat && head.frees && !head.publish;
  assign release_ring_o = head.ring;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q         <= '0;
      pipe_valid_q   <= 1'b0;
      pipe_publish_q <= 1'b0;
      pipe_last_q    <= 1'b0;
      pipe_words_q   <= '0;
      pipe_data_q    <= '0;
    end else begin
      pipe_valid_q <= step;
      if (step) begin
        beat_q         <= last_beat ? 2'd0 : beat_q + 2'd1;
        pipe_publish_q <= head.publish;
        pipe_last_q    <= last_beat;
        pipe_data_q    <= head.data;
        for (int w = 0; w < 8; w++) begin
          pipe_words_q[w] <= 3'(w) >= first_word && 3'(w) <= last_word;
        end
      end
    end
  end

  // W output
  hfh_axi_w_t            out_q       [OutDepth];
  logic       [OutW-1:0] out_read_q;
  logic       [OutW-1:0] out_write_q;
  hfh_axi_w_t            beat;
  logic                  out_pop;

  always_comb begin
    beat.data = pipe_publish_q ? {8{pipe_data_q}} : read_data_i;
    for (int w = 0; w < 8; w++) begin
      beat.strb[8*w+:8] = {8{pipe_words_q[w]}};
    end
    beat.last = pipe_last_q;
  end

  assign out_pop = w_valid_o && w_ready_i;

  always_ff @(posedge clk_i) begin
    if (pipe_valid_q) begin
      out_q[out_write_q] <= beat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_read_q  <= '0;
      out_write_q <= '0;
      out_count_q <= '0;
    end else begin
      if (pipe_valid_q) begin
        out_write_q <= out_write_q + OutW'(1);
      end
      if (out_pop) begin
        out_read_q <= out_read_q + OutW'(1);
      end
      out_count_q <= out_count_q + (OutW + 1)'(pipe_valid_q) - (OutW + 1)'(out_pop);
    end
  end

  assign w_valid_o = out_count_q != '0;
  assign w_o       = out_q[out_read_q];
  assign empty_o   = !head_valid && !pipe_valid_q && out_count_q == '0;

`ifndef SYNTHESIS
  queue_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> 32'(queue_count_q) < QueueDepth);

  out_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(out_count_q) <= OutDepth);

  burst_length_sane_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid |-> head.beats != 3'd0 && head.beats <= 3'd4 && 3'(head.beat) + head.beats <= 3'd4);

  ring_index_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> 32'(push_ring_i) <= CFG.num_rings);
`endif

endmodule
