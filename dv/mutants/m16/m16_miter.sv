module m16_miter
  import hfh_pkg::*;
#(
    localparam int unsigned NumChannels = HFH_CFG.num_channels,
    localparam int unsigned ChannelAddrW = $clog2(NumChannels),
    localparam int unsigned NumRuns = 2 * HFH_CFG.max_gaps
) (
    input logic hold_valid_i,
    input hfh_hold_t hold_i,
    input hfh_chain_t hold_item_i,
    input hfh_chain_t [NumRuns-1:0] hold_word_i,
    input logic [ChannelAddrW-1:0] hold_channel_i,
    input logic cmd_valid_i,
    input hfh_gap_cmd_t cmd_i,
    input hfh_chain_t cmd_piece_i,
    input hfh_chain_t [NumRuns-1:0] cmd_word_i,
    input logic [ChannelAddrW-1:0] cmd_channel_i,
    input logic [NumChannels*NumRuns-1:0] run_valid_flat,
    input logic [NumChannels*2-1:0] list_valid_flat,
    input logic [NumChannels*2*CellW-1:0] list_tail_flat,
    input logic [2:0] prov_valid_flat,
    input hfh_chain_t [2:0] prov_flat,
    output logic ok
);
  logic run_valid[NumChannels][NumRuns];
  logic [1:0] list_valid[NumChannels];
  logic [CellW-1:0] list_tail[NumChannels][2];
  logic prov_valid[3];
  hfh_chain_t prov[3];
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      for (int r = 0; r < NumRuns; r++) run_valid[c][r] = run_valid_flat[c*NumRuns+r];
      list_valid[c] = list_valid_flat[c*2+:2];
      for (int b = 0; b < 2; b++) list_tail[c][b] = list_tail_flat[(c*2+b)*CellW+:CellW];
    end
    for (int p = 0; p < 3; p++) begin
      prov_valid[p] = prov_valid_flat[p];
      prov[p] = prov_flat[p];
    end
  end

  // outputs of the design (g) and of the row (m)
  logic g_run_write, m_run_write;
  logic [ChannelAddrW-1:0] g_run_write_channel, m_run_write_channel;
  hfh_chain_t [NumRuns-1:0] g_run_write_word, m_run_write_word;
  logic g_run_valid_write[NumRuns], m_run_valid_write[NumRuns];
  logic g_link_push[2], m_link_push[2];
  logic [CellW-1:0] g_link_address[2], m_link_address[2], g_link_next[2], m_link_next[2];
  logic g_append_valid, m_append_valid, g_append_bank, m_append_bank;
  logic [ChannelAddrW-1:0] g_append_channel, m_append_channel, g_discard_channel, m_discard_channel;
  hfh_chain_t g_append_chain, m_append_chain, g_discard_chain, m_discard_chain;
  logic [PositionW-1:0] g_append_position, m_append_position;
  logic [CellW-1:0] g_append_skip, m_append_skip;
  logic [EpochW-1:0] g_append_epoch, m_append_epoch;
  logic g_discard_valid, m_discard_valid;

  hfh_gap_place u_gold (
      .hold_valid_i,
      .hold_i,
      .hold_item_i,
      .hold_word_i,
      .hold_channel_i,
      .cmd_valid_i,
      .cmd_i,
      .cmd_piece_i,
      .cmd_word_i,
      .cmd_channel_i,
      .run_valid_i(run_valid),
      .list_valid_i(list_valid),
      .list_tail_i(list_tail),
      .prov_valid_i(prov_valid),
      .prov_i(prov),
      .run_write_o(g_run_write),
      .run_write_channel_o(g_run_write_channel),
      .run_write_word_o(g_run_write_word),
      .run_valid_write_o(g_run_valid_write),
      .link_push_o(g_link_push),
      .link_address_o(g_link_address),
      .link_next_o(g_link_next),
      .append_valid_o(g_append_valid),
      .append_channel_o(g_append_channel),
      .append_bank_o(g_append_bank),
      .append_chain_o(g_append_chain),
      .append_position_o(g_append_position),
      .append_skip_o(g_append_skip),
      .append_epoch_o(g_append_epoch),
      .discard_valid_o(g_discard_valid),
      .discard_chain_o(g_discard_chain),
      .discard_channel_o(g_discard_channel)
  );

  hfh_gap_place_mutant u_mutant (
      .hold_valid_i,
      .hold_i,
      .hold_item_i,
      .hold_word_i,
      .hold_channel_i,
      .cmd_valid_i,
      .cmd_i,
      .cmd_piece_i,
      .cmd_word_i,
      .cmd_channel_i,
      .run_valid_i(run_valid),
      .list_valid_i(list_valid),
      .list_tail_i(list_tail),
      .prov_valid_i(prov_valid),
      .prov_i(prov),
      .run_write_o(m_run_write),
      .run_write_channel_o(m_run_write_channel),
      .run_write_word_o(m_run_write_word),
      .run_valid_write_o(m_run_valid_write),
      .link_push_o(m_link_push),
      .link_address_o(m_link_address),
      .link_next_o(m_link_next),
      .append_valid_o(m_append_valid),
      .append_channel_o(m_append_channel),
      .append_bank_o(m_append_bank),
      .append_chain_o(m_append_chain),
      .append_position_o(m_append_position),
      .append_skip_o(m_append_skip),
      .append_epoch_o(m_append_epoch),
      .discard_valid_o(m_discard_valid),
      .discard_chain_o(m_discard_chain),
      .discard_channel_o(m_discard_channel)
  );

  // every output equal, the append fields only while an append is valid
  always_comb begin
    ok = g_run_write == m_run_write && g_run_write_channel == m_run_write_channel &&
        g_run_write_word == m_run_write_word && g_append_valid == m_append_valid &&
        g_discard_valid == m_discard_valid && g_discard_chain == m_discard_chain &&
        g_discard_channel == m_discard_channel;
    for (int r = 0; r < NumRuns; r++) ok = ok && g_run_valid_write[r] == m_run_valid_write[r];
    for (int k = 0; k < 2; k++)
    ok = ok && g_link_push[k] == m_link_push[k] && g_link_address[k] == m_link_address[k] &&
          g_link_next[k] == m_link_next[k];
    if (g_append_valid)
      ok = ok && g_append_channel == m_append_channel && g_append_bank == m_append_bank &&
          g_append_chain == m_append_chain && g_append_position == m_append_position &&
          g_append_skip == m_append_skip && g_append_epoch == m_append_epoch;
  end
endmodule
