module hfh_gap_pause #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned NumChannels = CFG.num_channels,
    localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input hfh_pkg::hfh_subscription_t subscription_i[  NumChannels],
    input logic                       ring_backlog_i[CFG.num_rings],
    input logic                       space_ok_i    [CFG.num_rings],
    input logic                       ring_record_i [CFG.num_rings],

    // cells the engine takes and cells appended to current lists
    input logic                    take_i,
    input logic [ChannelAddrW-1:0] take_channel_i,
    input logic                    append_i,
    input logic [ChannelAddrW-1:0] append_channel_i,
    input logic [             7:0] append_cells_i,
    input logic                    waiting_i       [NumChannels],

    output logic paused_o[NumChannels]
);

  localparam int unsigned NumRings = CFG.num_rings;
  localparam int unsigned StallLimit = 2048;
  localparam int unsigned StallW = $clog2(StallLimit + 1);
  localparam int unsigned PauseTurn = 1024;
  localparam int unsigned TurnW = $clog2(PauseTurn);
  localparam int unsigned CreditW = 10;

  logic [ StallW-1:0] stall_count_q[   NumRings];
  logic               ring_holds   [   NumRings];
  logic               held_q       [NumChannels];
  logic               turn_due_q   [NumChannels];
  logic [  TurnW-1:0] turn_count_q;
  logic [CreditW-1:0] credit_q     [NumChannels];

  // A ring holds drains while it is backlogged and has host space, unless it has gone
  // StallLimit cycles backlogged without writing a record. The first record lets it hold again.
  for (genvar r = 0; r < NumRings; r++) begin : gen_ring_pause
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall_count_q[r] <= '0;
      end else begin
        if (ring_record_i[r] || !ring_backlog_i[r]) begin
          stall_count_q[r] <= '0;
        end else if (stall_count_q[r] != StallW'(StallLimit)) begin
          stall_count_q[r] <= stall_count_q[r] + 1'b1;
        end
      end
    end

    assign ring_holds[r] = ring_backlog_i[r] && space_ok_i[r] &&
        (ring_record_i[r] || stall_count_q[r] != StallW'(StallLimit));
  end

  // A held channel with cells waiting gets one drain turn in every PauseTurn cycles, so a drain
  // behind a ring that keeps writing records but stays backlogged still finishes. The turn ends
  // at the first cell the engine takes, and the engine then completes that item and leaves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_count_q <= '0;
    end else begin
      turn_count_q <= turn_count_q + 1'b1;
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : gen_pause
    // The channel's hold is registered in place of the ring holds, so it still follows the ring
    // inputs by one cycle and the drain pick does not wait on subscription_i. A mask change
    // takes effect one cycle after it.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[c] <= 1'b0;
      end else begin
        logic held;
        held = 1'b0;
        for (int unsigned r = 0; r < NumRings; r++) begin
          if (subscription_i[c].ring_mask[r] && ring_holds[r]) begin
            held = 1'b1;
          end
        end
        held_q[c] <= held;
      end
    end

    assign paused_o[c] = held_q[c] && !turn_due_q[c] && credit_q[c] == '0;

    // Cells that join the current list of a held channel are credited, and each cell the engine
    // takes spends one, so the pause holds back what the list held and never what arrives behind
    // it. Otherwise a channel that overloads its own ring would hold its live messages in the
    // buffer until the quota refuses them.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[c] <= '0;
      end else begin
        logic [CreditW:0] credit;
        credit = {1'b0, credit_q[c]};
        if (take_i && take_channel_i == ChannelAddrW'(c) && credit != '0) begin
          credit = credit - 1'b1;
        end
        if (append_i && append_channel_i == ChannelAddrW'(c)) begin
          credit = credit + (CreditW + 1)'(append_cells_i);
        end
        if (!held_q[c]) begin
          credit_q[c] <= '0;
        end else if (credit[CreditW]) begin
          credit_q[c] <= '1;
        end else begin
          credit_q[c] <= credit[CreditW-1:0];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        turn_due_q[c] <= 1'b0;
      end else if (take_i && take_channel_i == ChannelAddrW'(c)) begin
        turn_due_q[c] <= 1'b0;
      end else if (turn_count_q == '1) begin
        turn_due_q[c] <= held_q[c] && waiting_i[c];
      end
    end
  end

endmodule
