module hfh_ring_space #(
    parameter  hfh_pkg::hfh_cfg_t CFG   = hfh_pkg::HFH_CFG,
    localparam int unsigned       Rings = CFG.num_rings + 1,
    localparam int unsigned       Lanes = CFG.num_lanes
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [     31:0] ring_size_i       [        Rings],
    input logic [     31:0] ring_mask_i       [        Rings],
    input logic [     31:0] read_pointer_i    [        Rings],
    input logic [     31:0] alloc_position_i  [        Rings],
    input logic [Rings-1:0] ring_active_i,
    input logic [      7:0] queue_items_i     [CFG.num_rings][Lanes],
    input logic [     16:0] queue_head_bytes_i[CFG.num_rings][Lanes],
    input logic             request_pending_i,
    input logic [     16:0] request_bytes_i,

    output logic [Rings-1:0] space_ok_o
);

  localparam int unsigned RequestIndex = CFG.num_rings;

  // a record that would cross the ring end is charged the skipped tail as well
  function automatic logic fits(input logic [16:0] bytes, input logic [31:0] tail,
                                input logic signed [32:0] free,
                                input logic signed [32:0] wrap_free);
    if ({15'd0, bytes} > tail) begin
      fits = wrap_free >= $signed({16'd0, bytes});
    end else begin
      fits = free >= $signed({16'd0, bytes});
    end
  endfunction

  // used bytes and distance to the ring end, then free space with and without a wrap
  logic        [31:0] used_q     [Rings];
  logic        [31:0] tail_q     [Rings];
  logic signed [32:0] free_q     [Rings];
  logic signed [32:0] wrap_free_q[Rings];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < Rings; r++) begin
        used_q[r]      <= '0;
        tail_q[r]      <= '0;
        free_q[r]      <= '0;
        wrap_free_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < Rings; r++) begin
        used_q[r] <= (alloc_position_i[r] - read_pointer_i[r]) & ring_mask_i[r];
        tail_q[r] <= ring_size_i[r] - (alloc_position_i[r] & ring_mask_i[r]);
        free_q[r] <= $signed({1'b0, ring_size_i[r]}) - 33'sd64 - $signed({1'b0, used_q[r]});
        wrap_free_q[r] <= $signed(
            {1'b0, ring_size_i[r]}
        ) - 33'sd64 - $signed(
            {1'b0, used_q[r]}
        ) - $signed(
            {1'b0, tail_q[r]}
        );
      end
    end
  end

  // room for the head record of every non-empty queue
  logic [Rings-1:0] room;

  always_comb begin
    room = '1;
    for (int r = 0; r < Rings; r++) begin
      if (r == RequestIndex) begin
        if (request_pending_i && !fits(request_bytes_i, tail_q[r], free_q[r], wrap_free_q[r])) begin
          room[r] = 1'b0;
        end
      end else begin
        for (int l = 0; l < Lanes; l++) begin
          if (queue_items_i[r][l] != 8'd0 && !fits(
                  queue_head_bytes_i[r][l], tail_q[r], free_q[r], wrap_free_q[r]
              )) begin
            room[r] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_ok_o <= '0;
    end else begin
      space_ok_o <= ring_active_i & room;
    end
  end

`ifndef SYNTHESIS
  for (genvar r = 0; r < Rings; r++) begin : gen_check
    ring_size_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ring_active_i[r] |-> $onehot(
        ring_size_i[r]
    ) && ring_size_i[r] >= 32'd4096 && ring_size_i[r] <= 32'd1 << 30);
  end
`endif

endmodule
