module hfh_buf_quota_cover #(
    parameter int unsigned NumLanes = 2,
    parameter int unsigned CountW = 15,
    parameter int unsigned RoomW = 16
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              hold_i          [NumLanes],
    input logic              grant_i         [NumLanes],
    input logic              count_ok_i      [NumLanes],
    input logic              within_reserve_i[NumLanes],
    input logic [CountW-1:0] cells_i         [NumLanes],
    input logic [ RoomW-1:0] cap_room_i      [NumLanes]
);

  typedef enum logic [1:0] {
    REFUSE_NONE,
    REFUSE_CAP,
    REFUSE_TOTAL,
    REFUSE_SUPPLY
  } refusal_e;

  refusal_e refusal[NumLanes];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      refusal[l] = REFUSE_NONE;
      if (hold_i[l] && !grant_i[l]) begin
        if (RoomW'(cells_i[l]) > cap_room_i[l]) begin
          refusal[l] = REFUSE_CAP;
        end else if (!count_ok_i[l] && !within_reserve_i[l]) begin
          refusal[l] = REFUSE_TOTAL;
        end else if (count_ok_i[l]) begin
          refusal[l] = REFUSE_SUPPLY;
        end
      end
    end
  end

  covergroup buf_quota_refusal_cg with function sample (int unsigned lane, refusal_e reason);
    option.per_instance = 0;
    lane: coverpoint lane {bins lane_0 = {0}; bins lane_1 = {1};}
    reason: coverpoint reason {
      bins reserve_plus_cap = {REFUSE_CAP};
      bins total = {REFUSE_TOTAL};
      bins bank_supply = {REFUSE_SUPPLY};
    }
    lane_reason: cross lane, reason;
  endgroup

  buf_quota_refusal_cg buf_quota_refusal = new();

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (refusal[l] != REFUSE_NONE) begin
          buf_quota_refusal.sample(l, refusal[l]);
        end
      end
    end
  end

endmodule

bind hfh_buf_quota hfh_buf_quota_cover #(
    .NumLanes(NumLanes),
    .CountW  (CountW),
    .RoomW   (RoomW)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .hold_i          (hold),
    .grant_i         (grant),
    .count_ok_i      (count_ok),
    .within_reserve_i(within_reserve),
    .cells_i         (cells),
    .cap_room_i      (cap_room)
);
