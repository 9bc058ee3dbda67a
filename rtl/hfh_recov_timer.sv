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
    input  ctx_state_e                     state_i               [CFG.num_contexts],
    input  logic                           free_now_i            [CFG.num_contexts],
    input  logic                           deadline_write_i,
    input  logic       [ContextIndexW-1:0] deadline_write_index_i,
    input  logic       [        TickW-1:0] deadline_write_data_i,
    output logic       [        TickW-1:0] tick_count_o,
    output logic                           timeout_go_o,
    output logic       [ContextIndexW-1:0] timeout_index_o
);

  localparam int unsigned NumContexts = CFG.num_contexts;

  // deadlines, visited one context per cycle
  logic [        TickW-1:0] tick_count_q;
  logic [ContextIndexW-1:0] scan_q;
  logic                     scan_valid_q;
  logic [ContextIndexW-1:0] scan_index_q;
  logic [        TickW-1:0] deadline;

  hfh_ram_1r1w #(
      .DEPTH(NumContexts),
      .WIDTH(TickW)
  ) u_deadline (
      .clk_i       (clk_i),
      .write_i     (deadline_write_i),
      .write_addr_i(deadline_write_index_i),
      .write_data_i(deadline_write_data_i),
      .read_i      (1'b1),
      .read_addr_i (scan_q),
      .read_data_o (deadline)
  );

  // A context is visited every CFG.num_contexts cycles and a tick lasts at least 256, so an
  // equal compare cannot miss the deadline tick. A read in the cycle of the deadline write
  // returns the old word, and it is not judged because the context was not outstanding yet.
  logic [NumContexts-1:0] expired_q;
  logic                   reached;

  assign reached = scan_valid_q && state_i[scan_index_q] == CTX_OUTSTANDING
      && deadline == tick_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      scan_q       <= '0;
      scan_valid_q <= 1'b0;
      scan_index_q <= '0;
      expired_q    <= '0;
    end else begin
      if (tick_i) begin
        tick_count_q <= tick_count_q + TickW'(1);
      end
      scan_q       <= scan_q + ContextIndexW'(1);
      scan_valid_q <= state_i[scan_q] == CTX_OUTSTANDING;
      scan_index_q <= scan_q;

      // the flag holds from the deadline tick until the context leaves OUTSTANDING
      for (int unsigned c = 0; c < NumContexts; c++) begin
        expired_q[c] <= state_i[c] == CTX_OUTSTANDING
            && (expired_q[c] || (reached && scan_index_q == ContextIndexW'(c)));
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

  scan_power_of_two_a :
  assert property (@(posedge clk_i) (1 << ContextIndexW) == NumContexts);
`endif

endmodule
