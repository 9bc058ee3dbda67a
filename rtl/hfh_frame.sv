module hfh_frame
  import hfh_frame_pkg::*;
#(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter int unsigned PORT = 0,
    parameter bit RECOVERY = 1'b0
) (
    input  logic                                               clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                               in_valid_i,
    input  hfh_pkg::hfh_payload_beat_t                         in_i,
    input  hfh_pkg::hfh_profile_t                              profile_i        [CFG.num_profiles],
    input  logic                       [hfh_pkg::ProfileW-1:0] channel_profile_i[CFG.num_channels],
    input  logic                       [  hfh_pkg::StampW-1:0] cycle_i,
    output logic                                               desc_valid_o,
    output hfh_pkg::hfh_message_t                              desc_o,
    input  logic                                               desc_ready_i,
    output logic                                               beat_valid_o,
    output hfh_pkg::hfh_beat_t                                 beat_o,
    input  logic                                               beat_ready_i,
    output logic                                               drop_valid_o,
    output hfh_pkg::hfh_drop_e                                 drop_reason_o,
    output logic                                               busy_o
);

  // Messages of 16 bytes or more are split at one input beat per cycle. The input buffer
  // absorbs the extra cycles that smaller messages and failed packets take.
  localparam int unsigned InputDepth = 8;

  // input buffer and profile lookup
  logic         staged_valid;
  staged_beat_t staged;
  logic         staged_ready;
  logic         may_stall;

  hfh_frame_input #(
      .CFG  (CFG),
      .DEPTH(InputDepth)
  ) u_input (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (in_valid_i),
      .in_i             (in_i),
      .profile_i        (profile_i),
      .channel_profile_i(channel_profile_i),
      .cycle_i          (cycle_i),
      .out_valid_o      (staged_valid),
      .out_o            (staged),
      .out_ready_i      (staged_ready),
      .may_stall_o      (may_stall),
      .busy_o           (busy_o)
  );

  // length field candidates
  logic         extracted_valid;
  staged_beat_t extracted;
  candidate_t   candidates      [Lanes];
  logic         extracted_ready;

  hfh_frame_extract u_extract (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (staged_valid),
      .in_i            (staged),
      .in_ready_o      (staged_ready),
      .out_valid_o     (extracted_valid),
      .out_o           (extracted),
      .out_candidates_o(candidates),
      .out_ready_i     (extracted_ready)
  );

  // message boundaries
  logic         event_valid;
  split_event_t split_event;
  split_slice_t slice;
  packet_info_t packet;

  hfh_frame_split u_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (extracted_valid),
      .in_i           (extracted),
      .in_candidates_i(candidates),
      .in_ready_o     (extracted_ready),
      .may_stall_i    (may_stall),
      .event_valid_o  (event_valid),
      .event_o        (split_event),
      .slice_o        (slice),
      .packet_o       (packet)
  );

  // 64-byte beats
  logic               beat_write     [2];
  hfh_pkg::hfh_beat_t beat_write_data[2];

  hfh_frame_gearbox u_gearbox (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_valid_i(event_valid),
      .slice_i      (slice),
      .write_o      (beat_write),
      .write_beat_o (beat_write_data)
  );

  // descriptors, commit and drops
  logic                  beat_room   [2];
  logic                  desc_room   [2];
  logic                  beat_enable;
  logic                  push;
  hfh_pkg::hfh_message_t descriptor;
  logic                  commit;
  logic                  rollback;

  hfh_frame_event u_event (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_valid_i(event_valid),
      .event_i      (split_event),
      .packet_i     (packet),
      .beat_write_i (beat_write),
      .beat_room_i  (beat_room),
      .desc_room_i  (desc_room),
      .beat_enable_o(beat_enable),
      .push_o       (push),
      .descriptor_o (descriptor),
      .commit_o     (commit),
      .rollback_o   (rollback),
      .drop_valid_o (drop_valid_o),
      .drop_reason_o(drop_reason_o)
  );

  // beats of a packet cut short are not written
  logic beat_store[2];

  assign beat_store[0] = beat_write[0] && beat_enable;
  assign beat_store[1] = beat_write[1] && beat_enable;

  // output queues
  logic                  desc_write     [2];
  hfh_pkg::hfh_message_t desc_write_data[2];

  assign desc_write[0] = push;
  assign desc_write[1] = 1'b0;
  assign desc_write_data[0] = descriptor;
  assign desc_write_data[1] = descriptor;

  hfh_frame_fifo #(
      .data_t(hfh_pkg::hfh_message_t),
      .DEPTH (CFG.port_desc_depth),
      .BANKS (1)
  ) u_desc_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (desc_write),
      .write_data_i(desc_write_data),
      .commit_i    (push),
      .rollback_i  (1'b0),
      .out_valid_o (desc_valid_o),
      .out_o       (desc_o),
      .out_ready_i (desc_ready_i),
      .room_o      (desc_room)
  );

  hfh_frame_fifo #(
      .data_t(hfh_pkg::hfh_beat_t),
      .DEPTH (CFG.port_beat_depth),
      .BANKS (2)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (beat_store),
      .write_data_i(beat_write_data),
      .commit_i    (commit),
      .rollback_i  (rollback),
      .out_valid_o (beat_valid_o),
      .out_o       (beat_o),
      .out_ready_i (beat_ready_i),
      .room_o      (beat_room)
  );

`ifndef SYNTHESIS
  // beats written since the last commit or rollback
  localparam int unsigned OpenW = hfh_pkg::LengthW + 1;

  logic [OpenW-1:0] open_beats_q;
  logic [OpenW-1:0] open_beats;

  assign open_beats = open_beats_q + OpenW'(beat_store[0]) + OpenW'(beat_store[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_beats_q <= '0;
    end else if (commit || rollback) begin
      open_beats_q <= '0;
    end else begin
      open_beats_q <= open_beats;
    end
  end

  desc_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(
      desc_o
  ));

  beat_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ));

  one_message_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid |-> !(slice.current_valid && slice.current_first && slice.next_valid));

  committed_beats_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit |-> open_beats == (({1'b0, descriptor.length} + 17'd63) >> 6));

  empty_descriptor_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && !commit |-> (descriptor.length == '0 && open_beats_q == '0) || rollback);

  last_beat_commits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (beat_store[0] && beat_write_data[0].last) || beat_store[1] |-> commit || rollback);

  packet_flits_first_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && !descriptor.first_in_packet |-> descriptor.packet_flits == '0);

  port_meta_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_i.first |-> RECOVERY ? in_i.meta.line == hfh_pkg::LINE_R
                                            : 32'(in_i.meta.port) == PORT
                                              && in_i.meta.line != hfh_pkg::LINE_R);
`endif

endmodule
