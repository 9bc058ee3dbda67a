module hfh_seq_judge_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       message_valid_i,
    input logic [1:0] line_i,
    input logic [2:0] region_i,
    input logic       draining_i,
    input logic       recovery_dup_i,
    input logic       piece_valid_i,
    input logic       piece_ok_i,
    input logic       partial_i,
    input logic       held_i,
    input logic       abort_valid_i,
    input logic       abort_sync_i,
    input logic       abort_pending_i
);

  // region encoding of hfh_seq_pkg::region_e
  localparam logic [2:0] RegionDup = 3'd0;
  localparam logic [2:0] RegionAtE = 3'd1;
  localparam logic [2:0] RegionAbove = 3'd6;

  typedef enum logic [2:0] {
    ROW_DUPLICATE,
    ROW_AT_E_DRAINING,
    ROW_AT_E_DELIVERED,
    ROW_INSIDE_GAP,
    ROW_ABOVE_H
  } row_e;

  row_e row;

  always_comb begin
    if (region_i == RegionDup || (line_i == 2'd2 && recovery_dup_i)) begin
      row = ROW_DUPLICATE;
    end else if (region_i == RegionAtE) begin
      row = draining_i ? ROW_AT_E_DRAINING : ROW_AT_E_DELIVERED;
    end else if (region_i == RegionAbove) begin
      row = ROW_ABOVE_H;
    end else begin
      row = ROW_INSIDE_GAP;
    end
  end

  covergroup seq_classification_cg @(posedge clk_i);
    option.per_instance = 0;
    line: coverpoint line_i iff (rst_ni && message_valid_i) {
      bins line_a = {2'd0}; bins line_b = {2'd1}; bins line_r = {2'd2};
    }
    row: coverpoint row iff (rst_ni && message_valid_i) {
      bins duplicate = {ROW_DUPLICATE};
      bins at_e_draining = {ROW_AT_E_DRAINING};
      bins at_e_delivered = {ROW_AT_E_DELIVERED};
      bins inside_gap = {ROW_INSIDE_GAP};
      bins above_h = {ROW_ABOVE_H};
    }
    line_row: cross line, row;
  endgroup

  covergroup seq_commit_piece_cg @(posedge clk_i);
    option.per_instance = 0;
    kind: coverpoint region_i iff (rst_ni && piece_valid_i && piece_ok_i) {
      bins duplicate = {3'd0};
      bins at_e = {3'd1};
      bins gap_bottom = {3'd2};
      bins whole_gap = {3'd3};
      bins gap_top = {3'd4};
      bins gap_split = {3'd5};
      bins above_h = {3'd6};
    }
    fifth_slot_refusal: coverpoint region_i iff (rst_ni && piece_valid_i && !piece_ok_i) {
      bins gap_split = {3'd5}; bins above_h = {3'd6};
    }
  endgroup

  // the close of a run cut inside a gap, and a close at a gap that holds an index
  covergroup seq_partial_close_cg @(posedge clk_i);
    option.per_instance = 0;
    place: coverpoint region_i iff (rst_ni && piece_valid_i && partial_i && piece_ok_i) {
      bins at_e = {3'd1}; bins gap_first = {3'd2, 3'd3}; bins gap_split = {3'd4, 3'd5};
    }
    fifth_slot_refusal: coverpoint region_i iff (rst_ni && piece_valid_i && partial_i
        && !piece_ok_i) {
      bins gap_split = {3'd4, 3'd5};
    }
    held_whole: coverpoint region_i iff (rst_ni && piece_valid_i && held_i && !partial_i) {
      bins gap_first = {3'd2, 3'd3};
    }
    held_part: coverpoint region_i iff (rst_ni && piece_valid_i && held_i && partial_i) {
      bins gap_first = {3'd2, 3'd3};
    }
  endgroup

  typedef enum logic [1:0] {
    RUN_SYNC,
    RUN_PENDING,
    RUN_EXTENSION
  } run_e;

  run_e aborted_run;
  assign aborted_run = abort_sync_i ? RUN_SYNC : abort_pending_i ? RUN_PENDING : RUN_EXTENSION;

  covergroup seq_provisional_abort_cg @(posedge clk_i);
    option.per_instance = 0;
    run: coverpoint aborted_run iff (rst_ni && abort_valid_i) {
      bins sync = {RUN_SYNC};
      bins pending_session = {RUN_PENDING};
      bins extension = {RUN_EXTENSION};
    }
  endgroup

  seq_classification_cg seq_classification = new();
  seq_commit_piece_cg seq_commit_piece = new();
  seq_provisional_abort_cg seq_provisional_abort = new();
  seq_partial_close_cg seq_partial_close = new();

endmodule

// hfh_seq_judge sees every message and close event of the classify stage with its piece
bind hfh_seq_judge hfh_seq_judge_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .message_valid_i  (valid_i && event_i.kind == hfh_seq_pkg::EV_MESSAGE && settings_i.enable
        && line_used && !message.aborted && message.kind == hfh_pkg::KIND_MESSAGE && st.synced
        && message.session == st.session && !run_continues),
    .line_i(2'(message.line)),
    .region_i(3'(region)),
    .draining_i(cs.draining),
    .recovery_dup_i(recovery_dup),
    .piece_valid_i    (valid_i && event_i.kind == hfh_seq_pkg::EV_CLOSE && settings_i.enable
        && !((run_i.sync || run_i.fresh) && !st.synced)
        && !(run_i.fresh && run_i.session != st.session && st.hold
        && run_i.session != st.pending) && !run_i.heartbeat),
    .piece_ok_i(piece_ok),
    .partial_i(run_i.gap && !run_i.ends),
    .held_i(piece_i.held != '0),
    .abort_valid_i    (valid_i && event_i.kind == hfh_seq_pkg::EV_MESSAGE && settings_i.enable
        && line_used && (message.aborted || message.kind == hfh_pkg::KIND_NONE) && is_port
        && run_i.open && run_i.count != '0),
    .abort_sync_i(run_i.sync),
    .abort_pending_i(run_i.fresh)
);
