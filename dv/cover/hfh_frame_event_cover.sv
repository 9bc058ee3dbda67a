module hfh_frame_event_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic input_overrun_i,
    input logic output_overrun_i
);

  covergroup frame_abort_cg @(posedge clk_i);
    option.per_instance = 0;
    aborted_descriptor: coverpoint abort_i iff (rst_ni) {bins hit = {1'b1};}
    overrun_input_buffer: coverpoint input_overrun_i iff (rst_ni) {bins hit = {1'b1};}
    overrun_queue_full: coverpoint output_overrun_i iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  frame_abort_cg frame_abort = new();

endmodule

bind hfh_frame_event hfh_frame_event_cover u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (push_o && abort),
    .input_overrun_i (failure && event_i.outcome == hfh_frame_pkg::CLOSE_OVERRUN),
    .output_overrun_i(overrun)
);
