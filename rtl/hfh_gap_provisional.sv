module hfh_gap_provisional #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned NumChannels = CFG.num_channels,
    localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1,
    localparam int unsigned NumSources = 3
) (
    input logic clk_i,
    // assertions are disabled in reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // last flit of a held item
    input logic                      hold_valid_i,
    input logic [               1:0] hold_source_i,
    input logic                      hold_provisional_i,
    input logic [  ChannelAddrW-1:0] hold_channel_i,
    input logic [hfh_pkg::CellW-1:0] hold_head_i,
    input logic [hfh_pkg::CellW-1:0] hold_tail_i,

    // commands: the table read at acceptance, the effect a cycle later
    input  logic                                     accept_i,
    // only the source, op, place and message fields of a command concern the tables
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_pkg::hfh_gap_cmd_t                    accept_cmd_i,
    input  logic                                     cmd_valid_i,
    input  hfh_pkg::hfh_gap_cmd_t                    cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [ChannelAddrW-1:0] cmd_channel_i,
    output hfh_pkg::hfh_chain_t                      piece_o,

    output logic                                   prov_valid_o  [NumSources],
    output hfh_pkg::hfh_chain_t                    prov_o        [NumSources],
    output logic                [ChannelAddrW-1:0] prov_channel_o[NumSources]
);

  import hfh_pkg::*;

  logic                          prov_valid_q      [NumSources];
  hfh_chain_t                    prov_q            [NumSources];
  logic       [ChannelAddrW-1:0] prov_channel_q    [NumSources];
  logic       [  ProvisionalW:0] prov_count_q      [NumSources];
  logic                          table_write       [NumSources];
  logic       [ProvisionalW-1:0] table_write_index;
  logic       [       CellW-1:0] table_first_data  [NumSources];
  logic       [       CellW-1:0] table_last_data   [NumSources];
  logic                          flush;
  logic       [             1:0] accept_source;
  logic       [             1:0] cmd_source;

  assign flush = cmd_valid_i && cmd_i.op == GAP_DISCARD && cmd_i.all;
  assign accept_source = provisional_source(accept_cmd_i.port, accept_cmd_i.recovery);
  assign cmd_source = provisional_source(cmd_i.port, cmd_i.recovery);

  // message tables, first and last cell of each held message
  for (genvar p = 0; p < NumSources; p++) begin : gen_table
    hfh_ram_1r1w #(
        .DEPTH(ProvisionalDepth),
        .WIDTH(CellW)
    ) u_first (
        .clk_i       (clk_i),
        .write_i     (table_write[p]),
        .write_addr_i(table_write_index),
        .write_data_i(hold_head_i),
        .read_i      (accept_i && accept_source == 2'(p)),
        .read_addr_i (accept_cmd_i.first),
        .read_data_o (table_first_data[p])
    );

    hfh_ram_1r1w #(
        .DEPTH(ProvisionalDepth),
        .WIDTH(CellW)
    ) u_last (
        .clk_i       (clk_i),
        .write_i     (table_write[p]),
        .write_addr_i(table_write_index),
        .write_data_i(hold_tail_i),
        .read_i      (accept_i && accept_source == 2'(p)),
        .read_addr_i (accept_cmd_i.last),
        .read_data_o (table_last_data[p])
    );
  end

  assign piece_o.head = table_first_data[cmd_source];
  assign piece_o.tail = table_last_data[cmd_source];

  // provisional runs
  always_comb begin
    for (int unsigned p = 0; p < NumSources; p++) begin
      table_write[p] = hold_valid_i && hold_provisional_i && hold_source_i == 2'(p);
    end
    table_write_index = ProvisionalW'(prov_count_q[hold_source_i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumSources; p++) begin
        prov_valid_q[p]   <= 1'b0;
        prov_q[p]         <= '0;
        prov_channel_q[p] <= '0;
        prov_count_q[p]   <= '0;
      end
    end else begin
      if (hold_valid_i && hold_provisional_i) begin
        prov_count_q[hold_source_i]   <= prov_count_q[hold_source_i] + 1'b1;
        prov_q[hold_source_i].tail    <= hold_tail_i;
        prov_channel_q[hold_source_i] <= hold_channel_i;
        if (!prov_valid_q[hold_source_i]) begin
          prov_q[hold_source_i].head <= hold_head_i;
        end
        prov_valid_q[hold_source_i] <= 1'b1;
      end
      if (cmd_valid_i && cmd_i.op == GAP_COMMIT &&
          {1'b0, cmd_i.last} + 1'b1 >= prov_count_q[cmd_source]) begin
        prov_valid_q[cmd_source] <= 1'b0;
        prov_count_q[cmd_source] <= '0;
      end
      if (cmd_valid_i && cmd_i.op == GAP_DISCARD && !cmd_i.all &&
          cmd_i.place == PLACE_PROVISIONAL) begin
        prov_valid_q[cmd_source] <= 1'b0;
        prov_count_q[cmd_source] <= '0;
      end
      if (flush) begin
        for (int unsigned p = 0; p < NumSources; p++) begin
          if (prov_channel_q[p] == cmd_channel_i) begin
            prov_valid_q[p] <= 1'b0;
            prov_count_q[p] <= '0;
          end
        end
      end
    end
  end

  assign prov_valid_o   = prov_valid_q;
  assign prov_o         = prov_q;
  assign prov_channel_o = prov_channel_q;

`ifndef SYNTHESIS
  provisional_table_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_valid_i && hold_provisional_i |-> 32'(prov_count_q[hold_source_i]) < ProvisionalDepth);

  commit_piece_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i.op == GAP_COMMIT |-> cmd_i.first <= cmd_i.last);
`endif

endmodule
