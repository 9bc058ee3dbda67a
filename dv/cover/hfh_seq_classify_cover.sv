module hfh_seq_classify_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic hold_other_line_i,
    input logic hold_timer_i,
    input logic hold_line_down_i
);

  covergroup seq_hold_end_cg @(posedge clk_i);
    option.per_instance = 0;
    other_line: coverpoint hold_other_line_i iff (rst_ni) {bins ended = {1'b1};}
    timer: coverpoint hold_timer_i iff (rst_ni) {bins ended = {1'b1};}
    line_down: coverpoint hold_line_down_i iff (rst_ni) {bins ended = {1'b1};}
  endgroup

  seq_hold_end_cg seq_hold_end = new();

endmodule

bind hfh_seq_classify hfh_seq_classify_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .hold_other_line_i(valid_i && pending_close && st.hold
        && ((run_i.line == hfh_pkg::LINE_B) != st.hold_line) && !st.switching),
    .hold_timer_i     (valid_i && event_i.kind == hfh_seq_pkg::EV_GAP
        && event_i.gap_event.kind != hfh_pkg::GAP_EVENT_DRAINED
        && event_i.gap_event.slot == hfh_pkg::SlotW'(hfh_pkg::SessionTimerSlot) && st.hold
        && !st.switching),
    .hold_line_down_i (valid_i && event_i.kind == hfh_seq_pkg::EV_LINE_DOWN && st.hold
        && !st.switching && event_i.line != st.hold_line)
);
