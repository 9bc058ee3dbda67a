module hfh_buf_bank_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic direct_write_i,
    input logic queued_write_i,
    input logic queue_read_i
);

  covergroup buf_write_queue_cg @(posedge clk_i);
    option.per_instance = 0;
    bypass: coverpoint direct_write_i iff (rst_ni) {bins hit = {1'b1};}
    queued: coverpoint queued_write_i iff (rst_ni) {bins hit = {1'b1};}
    read_from_queue: coverpoint queue_read_i iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  buf_write_queue_cg buf_write_queue = new();

endmodule

bind hfh_buf_bank hfh_buf_bank_cover u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .direct_write_i(sram_direct),
    .queued_write_i(write_valid_i && !sram_direct),
    .queue_read_i  (read_valid_i && read_hit)
);
