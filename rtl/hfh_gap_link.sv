module hfh_gap_link #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned NumChannels = CFG.num_channels,
    localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1,
    localparam int unsigned NumRuns = 2 * CFG.max_gaps,
    localparam int unsigned LinkDepth = 3,
    localparam int unsigned LinkCountW = $clog2(LinkDepth + 1)
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // links of the placement, one hold or one command per cycle
    input logic                      apply_i,
    input logic                      push_i   [2],
    input logic [hfh_pkg::CellW-1:0] address_i[2],
    input logic [hfh_pkg::CellW-1:0] next_i   [2],

    // the command alone, for the links that leave at once
    input logic                                       cmd_valid_i,
    // only the op, place and slots of a command give its links
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::hfh_gap_cmd_t                      cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  [  ChannelAddrW-1:0] cmd_channel_i,
    input hfh_pkg::hfh_chain_t                        cmd_piece_i,
    input hfh_pkg::hfh_chain_t   [       NumRuns-1:0] cmd_word_i,
    input logic                                       run_valid_i  [NumChannels][NumRuns],
    input logic                  [               1:0] list_valid_i [NumChannels],
    input logic                  [hfh_pkg::CellW-1:0] list_tail_i  [NumChannels][      2],

    output logic                                      busy_o,
    output logic                     [LinkCountW-1:0] count_o,
    output logic                                      link_write_valid_o,
    output hfh_pkg::hfh_link_write_t                  link_write_o
);

  import hfh_pkg::*;

  function automatic logic [SlotW-1:0] run_of(input logic [SlotW-1:0] slot);
    return slot;
  endfunction

  logic [     CellW-1:0] queue_address_q[LinkDepth];
  logic [     CellW-1:0] queue_next_q   [LinkDepth];
  logic [LinkCountW-1:0] count_q;
  logic                  overflow_q;

  // A command's link writes go out at once when the queue is empty, and queued ones hold off reads
  // of the chains until they are written. A hold's link names the cell hfh_buf allocated in the
  // same cycle, so it always goes through the queue. The direct links are worked out again from
  // the command alone, because the shared placement logic would still carry cell_write_cell_i to
  // link_write_o in timing even though a hold and a command never apply in one cycle.
  logic                  direct;
  logic [     CellW-1:0] direct_address;
  logic [     CellW-1:0] direct_next;
  logic                  cmd_push       [        2];
  logic [     CellW-1:0] cmd_address    [        2];
  logic [     CellW-1:0] cmd_next       [        2];

  always_comb begin
    logic [SlotW-1:0] slot;
    logic [SlotW-1:0] slot_next;
    logic             bank;
    slot      = run_of(cmd_i.slot);
    slot_next = run_of(cmd_i.slot_next);
    bank      = cmd_i.slot[SlotW-1];
    for (int unsigned k = 0; k < 2; k++) begin
      cmd_push[k]    = 1'b0;
      cmd_address[k] = '0;
      cmd_next[k]    = '0;
    end

    if (cmd_i.op == GAP_COMMIT) begin
      case (cmd_i.place)
        PLACE_DRAIN: begin
          cmd_push[0]    = list_valid_i[cmd_channel_i][bank];
          cmd_address[0] = list_tail_i[cmd_channel_i][bank];
          cmd_next[0]    = cmd_piece_i.head;
        end
        PLACE_APPEND: begin
          cmd_push[0]    = run_valid_i[cmd_channel_i][slot];
          cmd_address[0] = cmd_word_i[slot].tail;
          cmd_next[0]    = cmd_piece_i.head;
        end
        PLACE_PREPEND: begin
          cmd_push[1]    = run_valid_i[cmd_channel_i][slot];
          cmd_address[1] = cmd_piece_i.tail;
          cmd_next[1]    = cmd_word_i[slot].head;
        end
        PLACE_JOIN: begin
          cmd_push[0]    = run_valid_i[cmd_channel_i][slot];
          cmd_address[0] = cmd_word_i[slot].tail;
          cmd_next[0]    = cmd_piece_i.head;
          cmd_push[1]    = run_valid_i[cmd_channel_i][slot_next];
          cmd_address[1] = cmd_piece_i.tail;
          cmd_next[1]    = cmd_word_i[slot_next].head;
        end
        default: begin
        end
      endcase
    end else if (cmd_i.op == GAP_DRAIN) begin
      cmd_push[0]    = run_valid_i[cmd_channel_i][slot] && list_valid_i[cmd_channel_i][bank];
      cmd_address[0] = list_tail_i[cmd_channel_i][bank];
      cmd_next[0]    = cmd_word_i[slot].head;
    end
  end

  always_comb begin
    direct         = 1'b0;
    direct_address = cmd_address[0];
    direct_next    = cmd_next[0];
    if (count_q == '0 && cmd_valid_i) begin
      for (int k = 1; k >= 0; k--) begin
        if (cmd_push[k]) begin
          direct         = 1'b1;
          direct_address = cmd_address[k];
          direct_next    = cmd_next[k];
        end
      end
    end
  end

  // queue of links still to write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      int unsigned fill;
      logic skip;
      fill = int'(count_q);
      skip = direct;
      if (count_q != '0) begin
        for (int unsigned i = 0; i + 1 < LinkDepth; i++) begin
          queue_address_q[i] <= queue_address_q[i+1];
          queue_next_q[i]    <= queue_next_q[i+1];
        end
        fill = fill - 1;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (push_i[k] && apply_i) begin
          if (skip) begin
            skip = 1'b0;
          end else if (fill < LinkDepth) begin
            queue_address_q[fill[$clog2(LinkDepth)-1:0]] <= address_i[k];
            queue_next_q[fill[$clog2(LinkDepth)-1:0]]    <= next_i[k];
            fill = fill + 1;
          end else begin
            overflow_q <= 1'b1;
          end
        end
      end
      count_q <= LinkCountW'(fill);
    end
  end

  assign busy_o               = count_q != '0;
  assign count_o              = count_q;
  assign link_write_valid_o   = count_q != '0 || direct;
  assign link_write_o.address = count_q != '0 ? queue_address_q[0] : direct_address;
  assign link_write_o.next    = count_q != '0 ? queue_next_q[0] : direct_next;

`ifndef SYNTHESIS
  link_queue_never_overflows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overflow_q);

  for (genvar k = 0; k < 2; k++) begin : gen_link_check
    command_links_match_placement_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_valid_i |-> cmd_push[k] == push_i[k] &&
            (!push_i[k] || (cmd_address[k] == address_i[k] && cmd_next[k] == next_i[k])));
  end
`endif

endmodule
