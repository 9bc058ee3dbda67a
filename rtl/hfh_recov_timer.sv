module hfh_recov_timer
  import hfh_pkg::*;
  import hfh_recov_pkg::*;
#(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned ContextIndexW = $clog2(CFG.num_contexts)
) (
    input  logic                           clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           tick_i,
    input  ctx_state_e                     state_i        [CFG.num_contexts],
    input  logic       [        TickW-1:0] deadline_i     [CFG.num_contexts],
    input  logic                           free_now_i     [CFG.num_contexts],
    output logic       [        TickW-1:0] tick_count_o,
    output logic                           timeout_go_o,
    output logic       [ContextIndexW-1:0] timeout_index_o
);

  localparam int unsigned NumContexts = CFG.num_contexts;

  // tick count and the expired flag of each outstanding context
  logic [      TickW-1:0] tick_count_q;
  logic [NumContexts-1:0] expired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_q    <= '0;
      tick_count_q <= '0;
    end else begin
      if (tick_i) begin
        tick_count_q <= tick_count_q + TickW'(1);
      end
      // the flag holds from the deadline tick until the context leaves OUTSTANDING
      for (int unsigned c = 0; c < NumContexts; c++) begin
        expired_q[c] <= state_i[c] == CTX_OUTSTANDING
            && (expired_q[c] || tick_count_q == deadline_i[c]);
      end
    end
  end

  assign tick_count_o = tick_count_q;

  // lowest expired context first
  always_comb begin
    timeout_go_o    = 1'b0;
    timeout_index_o = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      if (!timeout_go_o && expired_q[c] && state_i[c] == CTX_OUTSTANDING && !free_now_i[c]) begin
        timeout_go_o    = 1'b1;
        timeout_index_o = ContextIndexW'(c);
      end
    end
  end

`ifndef SYNTHESIS
  timeout_outstanding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timeout_go_o |-> state_i[timeout_index_o] == CTX_OUTSTANDING && expired_q[timeout_index_o]);
`endif

endmodule
