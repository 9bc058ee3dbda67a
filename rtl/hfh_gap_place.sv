module hfh_gap_place #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned NumChannels = CFG.num_channels,
    localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1,
    localparam int unsigned NumRuns = 2 * CFG.max_gaps,
    localparam int unsigned NumSources = 3
) (
    // last flit of a held item
    input logic                                   hold_valid_i,
    // the flit data and the timer fields are used elsewhere in hfh_gap
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::hfh_hold_t                     hold_i,
    input hfh_pkg::hfh_chain_t                    hold_item_i,
    input hfh_pkg::hfh_chain_t [     NumRuns-1:0] hold_word_i,
    input logic                [ChannelAddrW-1:0] hold_channel_i,

    // command in its apply cycle
    input logic                                     cmd_valid_i,
    input hfh_pkg::hfh_gap_cmd_t                    cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input hfh_pkg::hfh_chain_t                      cmd_piece_i,
    input hfh_pkg::hfh_chain_t   [     NumRuns-1:0] cmd_word_i,
    input logic                  [ChannelAddrW-1:0] cmd_channel_i,

    // chains as they stand
    input logic                                     run_valid_i [NumChannels][NumRuns],
    input logic                [               1:0] list_valid_i[NumChannels],
    input logic                [hfh_pkg::CellW-1:0] list_tail_i [NumChannels][      2],
    input logic                                     prov_valid_i[ NumSources],
    input hfh_pkg::hfh_chain_t                      prov_i      [ NumSources],

    // run RAM write
    output logic                                   run_write_o,
    output logic                [ChannelAddrW-1:0] run_write_channel_o,
    output hfh_pkg::hfh_chain_t [     NumRuns-1:0] run_write_word_o,
    output logic                                   run_valid_write_o  [NumRuns],

    // links, drain list appends and chains to free
    output logic                                         link_push_o      [2],
    output logic                [    hfh_pkg::CellW-1:0] link_address_o   [2],
    output logic                [    hfh_pkg::CellW-1:0] link_next_o      [2],
    output logic                                         append_valid_o,
    output logic                [      ChannelAddrW-1:0] append_channel_o,
    output logic                                         append_bank_o,
    output hfh_pkg::hfh_chain_t                          append_chain_o,
    output logic                [hfh_pkg::PositionW-1:0] append_position_o,
    output logic                [    hfh_pkg::CellW-1:0] append_skip_o,
    output logic                [   hfh_pkg::EpochW-1:0] append_epoch_o,
    output logic                                         discard_valid_o,
    output hfh_pkg::hfh_chain_t                          discard_chain_o,
    output logic                [      ChannelAddrW-1:0] discard_channel_o
);

  import hfh_pkg::*;

  typedef hfh_chain_t [NumRuns-1:0] runs_t;

  function automatic logic [SlotW-1:0] run_of(input logic [SlotW-1:0] slot);
    return slot;
  endfunction

  // port 0, port 1 or the recovery input
  logic [1:0] cmd_source;
  assign cmd_source = provisional_source(cmd_i.port, cmd_i.recovery);

  // a hold's last flit or a commit
  logic                          place_valid;
  hfh_place_e                    place;
  logic       [       SlotW-1:0] place_slot;
  logic       [       SlotW-1:0] place_slot_next;
  hfh_chain_t                    place_item;
  logic                          place_link_first;
  runs_t                         place_word;
  logic       [   PositionW-1:0] place_position;
  logic       [      EpochW-1:0] place_epoch;
  logic       [ChannelAddrW-1:0] place_target;

  always_comb begin
    place_valid      = 1'b0;
    place            = PLACE_FREE;
    place_slot       = '0;
    place_slot_next  = '0;
    place_item       = '0;
    place_link_first = 1'b0;
    place_word       = hold_word_i;
    place_position   = '0;
    place_epoch      = '0;
    place_target     = hold_channel_i;
    if (hold_valid_i) begin
      place_valid     = 1'b1;
      place           = hold_i.place;
      place_slot      = hold_i.slot;
      place_slot_next = hold_i.slot_next;
      place_item      = hold_item_i;
      place_position  = hold_i.flit.item.position;
      place_epoch     = hold_i.epoch;
    end else if (cmd_valid_i && cmd_i.op == GAP_COMMIT) begin
      place_valid      = 1'b1;
      place            = cmd_i.place;
      place_slot       = cmd_i.slot;
      place_slot_next  = cmd_i.slot_next;
      place_item       = cmd_piece_i;
      place_link_first = 1'b1;
      place_word       = cmd_word_i;
      place_position   = cmd_i.position;
      place_epoch      = cmd_i.epoch;
      place_target     = cmd_channel_i;
    end
  end

  // run updates
  always_comb begin
    logic [SlotW-1:0] slot;
    logic [SlotW-1:0] slot_next;
    logic bank;
    slot                = run_of(place_slot);
    slot_next           = run_of(place_slot_next);
    bank                = place_slot[SlotW-1];

    run_write_o         = 1'b0;
    run_write_channel_o = place_target;
    run_write_word_o    = place_word;
    for (int unsigned r = 0; r < NumRuns; r++) begin
      run_valid_write_o[r] = run_valid_i[place_target][r];
    end
    for (int unsigned k = 0; k < 2; k++) begin
      link_push_o[k]    = 1'b0;
      link_address_o[k] = '0;
      link_next_o[k]    = '0;
    end
    append_valid_o    = 1'b0;
    append_channel_o  = place_target;
    append_bank_o     = bank;
    append_chain_o    = place_item;
    append_position_o = place_position;
    append_skip_o     = '0;
    append_epoch_o    = place_epoch;
    discard_valid_o   = 1'b0;
    discard_chain_o   = place_item;
    discard_channel_o = place_target;

    if (place_valid) begin
      case (place)
        PLACE_DRAIN: begin
          append_valid_o = 1'b1;
          if (place_link_first && list_valid_i[place_target][bank]) begin
            link_push_o[0]    = 1'b1;
            link_address_o[0] = list_tail_i[place_target][bank];
            link_next_o[0]    = place_item.head;
          end
        end
        PLACE_APPEND: begin
          run_write_o = 1'b1;
          if (run_valid_i[place_target][slot]) begin
            run_write_word_o[slot].tail = place_item.tail;
            if (place_link_first) begin
              link_push_o[0]    = 1'b1;
              link_address_o[0] = place_word[slot].tail;
              link_next_o[0]    = place_item.head;
            end
          end else begin
            run_write_word_o[slot] = place_item;
          end
          run_valid_write_o[slot] = 1'b1;
        end
        PLACE_PREPEND: begin
          run_write_o = 1'b1;
          if (run_valid_i[place_target][slot]) begin
            run_write_word_o[slot].head = place_item.head;
            link_push_o[1]              = 1'b1;
            link_address_o[1]           = place_item.tail;
            link_next_o[1]              = place_word[slot].head;
          end else begin
            run_write_word_o[slot] = place_item;
          end
          run_valid_write_o[slot] = 1'b1;
        end
        PLACE_NEW_RUN: begin
          run_write_o                  = 1'b1;
          run_write_word_o[slot_next]  = place_word[slot];
          run_valid_write_o[slot_next] = run_valid_i[place_target][slot];
          run_write_word_o[slot]       = place_item;
          run_valid_write_o[slot]      = 1'b1;
        end
        PLACE_JOIN: begin
          run_write_o = 1'b1;
          if (run_valid_i[place_target][slot]) begin
            if (place_link_first) begin
              link_push_o[0]    = 1'b1;
              link_address_o[0] = place_word[slot].tail;
              link_next_o[0]    = place_item.head;
            end
          end else begin
            run_write_word_o[slot].head = place_item.head;
          end
          if (run_valid_i[place_target][slot_next]) begin
            link_push_o[1]              = 1'b1;
            link_address_o[1]           = place_item.tail;
            link_next_o[1]              = place_word[slot_next].head;
            run_write_word_o[slot].tail = place_word[slot_next].tail;
          end else begin
            run_write_word_o[slot].tail = place_item.tail;
          end
          run_valid_write_o[slot]      = 1'b1;
          run_valid_write_o[slot_next] = 1'b0;
        end
        PLACE_PROVISIONAL: begin
        end
        default: begin
          discard_valid_o = 1'b1;
        end
      endcase
    end

    // commands other than commits
    if (cmd_valid_i && !place_valid) begin
      case (cmd_i.op)
        GAP_DRAIN: begin
          run_write_channel_o = cmd_channel_i;
          run_write_word_o    = cmd_word_i;
          if (run_valid_i[cmd_channel_i][run_of(cmd_i.slot)]) begin
            append_valid_o    = 1'b1;
            append_channel_o  = cmd_channel_i;
            append_bank_o     = cmd_i.slot[SlotW-1];
            append_chain_o    = cmd_word_i[run_of(cmd_i.slot)];
            append_position_o = cmd_i.position;
            append_skip_o     = cmd_i.skip;
            append_epoch_o    = cmd_i.epoch;
            if (list_valid_i[cmd_channel_i][cmd_i.slot[SlotW-1]]) begin
              link_push_o[0]    = 1'b1;
              link_address_o[0] = list_tail_i[cmd_channel_i][cmd_i.slot[SlotW-1]];
              link_next_o[0]    = cmd_word_i[run_of(cmd_i.slot)].head;
            end
            for (int unsigned r = 0; r < NumRuns; r++) begin
              run_valid_write_o[r] = run_valid_i[cmd_channel_i][r];
            end
            run_valid_write_o[run_of(cmd_i.slot)] = 1'b0;
            run_write_o = 1'b1;
          end
        end
        GAP_DISCARD: begin
          run_write_channel_o = cmd_channel_i;
          run_write_word_o    = cmd_word_i;
          for (int unsigned r = 0; r < NumRuns; r++) begin
            run_valid_write_o[r] = run_valid_i[cmd_channel_i][r];
          end
          discard_channel_o = cmd_channel_i;
          if (cmd_i.all) begin
            // every chain of the channel goes to the flush queue
            for (int unsigned r = 0; r < NumRuns; r++) begin
              run_valid_write_o[r] = 1'b0;
            end
            run_write_o = 1'b1;
          end else if (cmd_i.place == PLACE_PROVISIONAL) begin
            discard_valid_o = prov_valid_i[cmd_source];
            discard_chain_o = prov_i[cmd_source];
          end else begin
            discard_valid_o = run_valid_i[cmd_channel_i][run_of(cmd_i.slot)];
            discard_chain_o = cmd_word_i[run_of(cmd_i.slot)];
            run_valid_write_o[run_of(cmd_i.slot)] = 1'b0;
            run_write_o = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule
