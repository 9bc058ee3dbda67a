module hfh_gap_pause_cover #(
    parameter int unsigned NumChannels = 64,
    parameter int unsigned NumRings = 16,
    parameter int unsigned StallW = 12,
    parameter int unsigned StallLimit = 2048
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              paused_i     [NumChannels],
    input logic [StallW-1:0] stall_count_i[   NumRings]
);

  logic [NumChannels-1:0] paused;
  logic [NumChannels-1:0] paused_q;
  logic                   pause_started;
  logic                   pause_cleared;
  logic                   stall_limit;

  always_comb begin
    stall_limit = 1'b0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      paused[c] = paused_i[c];
    end
    for (int unsigned r = 0; r < NumRings; r++) begin
      if (stall_count_i[r] == StallW'(StallLimit)) begin
        stall_limit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paused_q <= '0;
    end else begin
      paused_q <= paused;
    end
  end

  assign pause_started = (paused & ~paused_q) != '0;
  assign pause_cleared = (~paused & paused_q) != '0;

  covergroup gap_pause_cg @(posedge clk_i);
    option.per_instance = 0;
    pause_started: coverpoint pause_started iff (rst_ni) {bins hit = {1'b1};}
    pause_cleared: coverpoint pause_cleared iff (rst_ni) {bins hit = {1'b1};}
    pause_at_limit: coverpoint stall_limit iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  gap_pause_cg gap_pause = new();

endmodule

bind hfh_gap_pause hfh_gap_pause_cover #(
    .NumChannels(NumChannels),
    .NumRings   (NumRings),
    .StallW     (StallW),
    .StallLimit (StallLimit)
) u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .paused_i(paused_o),
    .stall_count_i(stall_count_q)
);
