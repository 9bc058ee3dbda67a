module hfh_fanout_cover #(
    parameter int unsigned NumRings = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic backlog_i[NumRings]
);

  logic [NumRings-1:0] backlog;
  logic [NumRings-1:0] backlog_q;

  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      backlog[r] = backlog_i[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= '0;
    end else begin
      backlog_q <= backlog;
    end
  end

  covergroup fanout_backlog_cg @(posedge clk_i);
    option.per_instance = 0;
    set: coverpoint (backlog & ~backlog_q) != '0 iff (rst_ni) {bins hit = {1'b1};}
    cleared: coverpoint (~backlog & backlog_q) != '0 iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  fanout_backlog_cg fanout_backlog = new();

endmodule

bind hfh_fanout hfh_fanout_cover #(
    .NumRings(NumRings)
) u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .backlog_i(queue_backlog_o)
);
