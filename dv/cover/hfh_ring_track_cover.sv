module hfh_ring_track_cover #(
    parameter int unsigned CountW = 10,
    parameter int unsigned Slots = 256,
    parameter int unsigned BeatLimit = 512
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [CountW-1:0] bursts_i,
    input logic [CountW-1:0] beats_i
);

  covergroup ring_outstanding_cg @(posedge clk_i);
    option.per_instance = 0;
    bursts_at_limit: coverpoint bursts_i == CountW'(Slots) iff (rst_ni) {bins hit = {1'b1};}
    beats_at_limit: coverpoint beats_i == CountW'(BeatLimit) iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  ring_outstanding_cg ring_outstanding = new();

endmodule

bind hfh_ring_track hfh_ring_track_cover #(
    .CountW   (CountW),
    .Slots    (Slots),
    .BeatLimit(BeatLimit)
) u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .bursts_i(bursts_q),
    .beats_i (beats_q)
);
