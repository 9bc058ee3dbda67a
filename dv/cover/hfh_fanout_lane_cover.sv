module hfh_fanout_lane_cover #(
    parameter int unsigned NumRings = 16,
    parameter int unsigned ChannelW = 6
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumRings-1:0] drop_i,
    input logic [NumRings-1:0] gap_i,
    input logic                packet_i,
    input logic                snapshot_i,
    input logic [ChannelW-1:0] channel_i
);

  typedef enum logic [1:0] {
    DROP_NONE,
    DROP_RECORD,
    DROP_PACKET,
    DROP_SNAPSHOT
  } drop_e;

  // the last drop of each ring, kept until a GAP record of the same channel names it
  drop_e                drop_q   [NumRings];
  logic  [ChannelW-1:0] channel_q[NumRings];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < NumRings; r++) begin
        drop_q[r]    <= DROP_NONE;
        channel_q[r] <= '0;
      end
    end else begin
      for (int unsigned r = 0; r < NumRings; r++) begin
        if (drop_i[r]) begin
          drop_q[r]    <= packet_i ? DROP_PACKET : snapshot_i ? DROP_SNAPSHOT : DROP_RECORD;
          channel_q[r] <= channel_i;
        end else if (gap_i[r] && channel_q[r] == channel_i) begin
          drop_q[r] <= DROP_NONE;
        end
      end
    end
  end

  covergroup fanout_gap_record_cg with function sample (drop_e cause);
    option.per_instance = 0;
    after: coverpoint cause {
      bins ring_drop = {DROP_RECORD};
      bins packet_drop = {DROP_PACKET};
      bins snapshot_drop = {DROP_SNAPSHOT};
    }
  endgroup

  fanout_gap_record_cg fanout_gap_record = new();

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned r = 0; r < NumRings; r++) begin
        if (gap_i[r] && channel_q[r] == channel_i && drop_q[r] != DROP_NONE) begin
          fanout_gap_record.sample(drop_q[r]);
        end
      end
    end
  end

endmodule

bind hfh_fanout_lane hfh_fanout_lane_cover #(
    .NumRings(NumRings),
    .ChannelW(hfh_pkg::ChannelW)
) u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .drop_i    (drop_o),
    .gap_i     (write_gap_o),
    .packet_i  (new_packet),
    .snapshot_i(is_snap_begin),
    .channel_i (decide_item_q.channel)
);
