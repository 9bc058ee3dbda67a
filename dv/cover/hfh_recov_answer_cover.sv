module hfh_recov_answer_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       apply_i,
    input logic       open_i,
    input logic       head_i,
    input logic       lost_wait_i,
    input logic       unchanged_i,
    input logic       ring_enable_i,
    input logic [1:0] recovery_i,
    input logic       requested_i,
    input logic [1:0] kind_i,
    input logic [3:0] retries_i,
    input logic       request_i,
    input logic [1:0] decided_kind_i
);

  // encodings of hfh_pkg::hfh_recover_e and hfh_recov_pkg::request_kind_e
  localparam logic [1:0] RecoverSnapshot = 2'd1;
  localparam logic [1:0] RecoverNone = 2'd2;
  localparam logic [1:0] Retransmit = 2'd0;
  localparam logic [1:0] SnapshotContinue = 2'd2;

  typedef enum logic [3:0] {
    ROW_CLOSED,
    ROW_NO_RECOVERY,
    ROW_FIRST_REQUEST,
    ROW_FIRST_SNAPSHOT_WAIT,
    ROW_RANGE_CHANGED,
    ROW_RETRY,
    ROW_SNAPSHOT,
    ROW_SNAPSHOT_WAIT,
    ROW_LOST
  } row_e;

  // the rows in the order hfh_recov_answer decides them
  row_e row;
  always_comb begin
    if (!open_i || (lost_wait_i && unchanged_i)) begin
      row = ROW_CLOSED;
    end else if (!ring_enable_i || recovery_i == RecoverNone) begin
      row = ROW_NO_RECOVERY;
    end else if (!requested_i) begin
      row = (kind_i != Retransmit && !head_i) ? ROW_FIRST_SNAPSHOT_WAIT : ROW_FIRST_REQUEST;
    end else if (!unchanged_i || lost_wait_i) begin
      row = ROW_RANGE_CHANGED;
    end else if (retries_i != '0) begin
      row = ROW_RETRY;
    end else if (kind_i == Retransmit && recovery_i == RecoverSnapshot) begin
      row = head_i ? ROW_SNAPSHOT : ROW_SNAPSHOT_WAIT;
    end else begin
      row = ROW_LOST;
    end
  end

  covergroup recov_retry_table_cg @(posedge clk_i);
    option.per_instance = 0;
    row: coverpoint row iff (rst_ni && apply_i) {
      bins closed = {ROW_CLOSED};
      bins no_recovery = {ROW_NO_RECOVERY};
      bins first_request = {ROW_FIRST_REQUEST};
      bins first_snapshot_wait = {ROW_FIRST_SNAPSHOT_WAIT};
      bins range_changed = {ROW_RANGE_CHANGED};
      bins retry = {ROW_RETRY};
      bins snapshot = {ROW_SNAPSHOT};
      bins snapshot_wait = {ROW_SNAPSHOT_WAIT};
      bins lost = {ROW_LOST};
    }
    snapshot_continue: coverpoint decided_kind_i iff (rst_ni && apply_i && request_i) {
      bins hit = {SnapshotContinue};
    }
  endgroup

  recov_retry_table_cg recov_retry_table = new();

endmodule

bind hfh_recov_answer hfh_recov_answer_cover u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .apply_i       (apply_o),
    .open_i        (answer_q.open),
    .head_i        (answer_q.head),
    .lost_wait_i   (lost_wait),
    .unchanged_i   (unchanged),
    .ring_enable_i (request_ring_enable_i),
    .recovery_i    (2'(settings.recovery)),
    .requested_i   (requested_i[answer_index]),
    .kind_i        (2'(kind_i[answer_index])),
    .retries_i     (old_range.retries),
    .request_i     (decide_request_o),
    .decided_kind_i(2'(decide_kind_o))
);
