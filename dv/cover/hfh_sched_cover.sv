module hfh_sched_cover #(
    parameter int unsigned NumSlots = 17,
    parameter int unsigned BucketW  = 20
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       choose_i,
    input logic                       visit_i,
    input logic        [         1:0] class_i,
    input logic        [NumSlots-1:0] slot_ok_i,
    input logic        [NumSlots-1:0] slot_urgent_i,
    input logic signed [ BucketW-1:0] urgent_bucket_i[NumSlots]
);

  // encoding of class_e in hfh_sched
  localparam logic [1:0] ClassUrgent = 2'd1;
  localparam logic [1:0] ClassMin = 2'd2;
  localparam logic [1:0] ClassDwrr = 2'd3;

  logic urgent_starved;

  always_comb begin
    urgent_starved = 1'b0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (slot_ok_i[s] && slot_urgent_i[s] && urgent_bucket_i[s] <= 0) begin
        urgent_starved = 1'b1;
      end
    end
  end

  covergroup sched_grant_cg @(posedge clk_i);
    option.per_instance = 0;
    grant_class: coverpoint {
      class_i, visit_i
    } iff (rst_ni && choose_i) {
      bins urgent = {{ClassUrgent, 1'b0}};
      bins minimum = {{ClassMin, 1'b0}};
      bins weighted_turn = {{ClassDwrr, 1'b0}};
      bins weighted_visit = {{ClassDwrr, 1'b1}};
    }
    urgent_bucket_empty_with_urgent_queued: coverpoint urgent_starved iff (rst_ni) {
      bins hit = {1'b1};
    }
  endgroup

  sched_grant_cg sched_grant = new();

endmodule

bind hfh_sched hfh_sched_cover #(
    .NumSlots(NumSlots),
    .BucketW (BucketW)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .choose_i       (choose),
    .visit_i        (visit),
    .class_i        (2'(choice_class)),
    .slot_ok_i      (slot_ok),
    .slot_urgent_i  (slot_urgent),
    .urgent_bucket_i(urgent_bucket_q)
);
