module hfh_regs_global
  import hfh_pkg::*;
  import hfh_regs_pkg::*;
#(
    parameter hfh_cfg_t CFG = HFH_CFG
) (
    input  logic                             clk_i,
    // the assertions sample the reset to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  hfh_regs_access_t                 access_i,
    input  logic                             exec_i,
    input  logic                             refuse_i,
    input  hfh_regs_cause_t                  refuse_cause_i,
    output logic             [LiteDataW-1:0] read_data_o,
    output hfh_regs_cause_t                  cause_o,
    output logic                             tick_o,
    output logic                             enable_o,
    output logic                             quiesce_o,
    output logic             [         15:0] quantum_o,
    output logic             [         15:0] urgent_rate_o,
    output hfh_ring_cfg_t                    ring_cfg_o         [CFG.num_rings+1],
    output logic             [         31:0] read_pointer_o     [CFG.num_rings+1],
    output logic                             irq_clear_o        [CFG.num_rings+1],
    input  logic                             idle_i,
    input  logic             [      CellW:0] committed_cells_i,
    input  logic                             irq_status_i       [CFG.num_rings+1],
    input  logic             [         31:0] write_pointer_i    [CFG.num_rings+1],
    input  logic             [         31:0] published_pointer_i[CFG.num_rings+1],
    input  logic             [          1:0] ring_error_i       [CFG.num_rings+1],
    input  logic                             ring_active_i      [CFG.num_rings+1]
);

  localparam int unsigned Rings = CFG.num_rings + 1;
  localparam int unsigned Groups = (Rings + 3) / 4;
  localparam int unsigned PartW = 18;
  localparam int unsigned LimitW = 26;

  // The held access is registered once more inside the unit, so that the core's copy drives only a
  // few loads. Every check and read below starts one cycle later, well within the settle time.
  /* verilator lint_off UNUSEDSIGNAL */
  hfh_regs_access_t access_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
    end else begin
      access_q <= access_i;
    end
  end

  // global registers
  logic                            enable_q;
  logic                            quiesce_q;
  logic            [         15:0] tick_period_q;
  logic            [         15:0] quantum_q;
  logic            [         15:0] urgent_rate_q;
  hfh_regs_cause_t                 error_status_q;
  logic            [LiteAddrW-1:0] error_address_q;
  logic            [         15:0] tick_count_q;
  logic            [          8:0] write_bursts_q;
  logic            [          9:0] write_beats_q;

  // ring registers
  hfh_ring_cfg_t                   ring_q            [Rings];
  logic            [         31:0] read_pointer_q    [Rings];
  logic            [          1:0] ring_error_q      [Rings];
  logic            [          1:0] ring_error_prev_q [Rings];
  logic            [          1:0] ring_error_rise   [Rings];

  logic                            global_access;
  logic                            ring_access;
  logic            [    Rings-1:0] ring_hit_q;
  logic            [         31:0] read_pointer_data;
  logic            [         15:0] data16;

  assign global_access = access_q.block == BLOCK_GLOBAL;
  assign ring_access = access_q.block == BLOCK_RING && 32'(access_q.index) < Rings;
  assign data16 = access_q.data[15:0];

  // The addressed ring is decoded one cycle after the access, and its settings are selected and
  // checked in the cycles after that, because the compare and the wide ring mux do not fit into
  // one cycle. The access is held for longer than these stages take.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_hit_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Rings; r++) begin
        ring_hit_q[r] <= ring_access && 32'(access_q.index) == r;
      end
    end
  end

  logic write_global;
  logic write_ring;

  assign write_global = exec_i && access_q.write && global_access;
  assign write_ring   = exec_i && access_q.write && ring_access;

  // tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= TickPeriodReset - 16'd1;
      tick_o       <= 1'b0;
    end else begin
      tick_o <= tick_count_q == '0;
      if (tick_count_q == '0) begin
        tick_count_q <= tick_period_q - 16'd1;
      end else begin
        tick_count_q <= tick_count_q - 16'd1;
      end
    end
  end

  // global control, error status and address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q        <= 1'b0;
      quiesce_q       <= 1'b0;
      tick_period_q   <= TickPeriodReset;
      quantum_q       <= QuantumReset;
      urgent_rate_q   <= '0;
      error_status_q  <= '0;
      error_address_q <= '0;
      write_bursts_q  <= WriteBurstsReset;
      write_beats_q   <= WriteBeatsReset;
    end else begin
      if (write_global) begin
        case (access_q.offset)
          GlobalControl: begin
            enable_q  <= access_q.data[0];
            quiesce_q <= access_q.data[1];
          end
          GlobalTickPeriod: tick_period_q <= data16;
          GlobalQuantum:    quantum_q <= data16;
          GlobalUrgentRate: urgent_rate_q <= data16;
          GlobalErrorStatus: error_status_q <= error_status_q & ~access_q.data[NumErrors-1:0];
          GlobalWriteLimit: begin
            write_bursts_q <= access_q.data[8:0];
            write_beats_q  <= access_q.data[25:16];
          end
          default: ;
        endcase
      end
      if (refuse_i) begin
        error_status_q  <= error_status_q | refuse_cause_i;
        error_address_q <= {access_q.address[LiteAddrW-1:2], 2'b00};
      end
    end
  end

  // ring settings
  always_comb begin
    for (int unsigned r = 0; r < Rings; r++) begin
      ring_error_rise[r] = ring_error_i[r] & ~ring_error_prev_q[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < Rings; r++) begin
        ring_q[r]               <= '0;
        ring_q[r].size_log2     <= SizeLog2Min;
        ring_q[r].weight        <= 4'd1;
        ring_q[r].min_rate      <= (r == CFG.num_rings) ? RequestMinRateReset : 16'd0;
        ring_q[r].publish_timer <= TickW'(1);
        ring_q[r].combine_timer <= TickW'(1);
        read_pointer_q[r]       <= '0;
        ring_error_q[r]         <= '0;
        ring_error_prev_q[r]    <= '0;
        irq_clear_o[r]          <= 1'b0;
      end
    end else begin
      for (int unsigned r = 0; r < Rings; r++) begin
        irq_clear_o[r] <= 1'b0;
        ring_error_prev_q[r] <= ring_error_i[r];
        // bits below the register fields stay 0
        ring_q[r].base[11:0] <= '0;
        ring_q[r].writeback[2:0] <= '0;
        ring_q[r].write_bursts <= '0;
        ring_q[r].write_beats <= '0;
        if (write_ring && ring_hit_q[r]) begin
          case (access_q.offset)
            RingControl: begin
              ring_q[r].enable     <= access_q.data[0];
              ring_q[r].mode       <= hfh_ring_mode_e'(access_q.data[1]);
              ring_q[r].irq_enable <= access_q.data[2];
              if (access_q.data[0] && !ring_q[r].enable) begin
                read_pointer_q[r] <= '0;
              end
            end
            RingBaseLo:       ring_q[r].base[31:12] <= access_q.data[31:12];
            RingBaseHi:       ring_q[r].base[63:32] <= access_q.data;
            RingSizeLog2:     ring_q[r].size_log2 <= access_q.data[4:0];
            RingWeight:       ring_q[r].weight <= access_q.data[3:0];
            RingMinRate:      ring_q[r].min_rate <= data16;
            RingPublishTimer: ring_q[r].publish_timer <= data16;
            RingCombineTimer: ring_q[r].combine_timer <= data16;
            RingThreshold:    ring_q[r].threshold <= access_q.data;
            RingWritebackLo:  ring_q[r].writeback[31:3] <= access_q.data[31:3];
            RingWritebackHi:  ring_q[r].writeback[63:32] <= access_q.data;
            RingReadPointer: begin
              read_pointer_q[r] <= read_pointer_data;
            end
            RingIrqStatus:    irq_clear_o[r] <= access_q.data[0];
            RingErrorStatus:  ring_error_q[r] <= ring_error_q[r] & ~access_q.data[1:0];
            default:          ;
          endcase
        end

        // a write error stops the ring, and the error wins over a clear
        if (ring_error_rise[r] != 2'b00) begin
          ring_q[r].enable <= 1'b0;
          ring_error_q[r]  <= ring_error_q[r] | ring_error_rise[r];
          if (write_ring && ring_hit_q[r] && access_q.offset == RingErrorStatus) begin
            ring_error_q[r] <= (ring_error_q[r] & ~access_q.data[1:0]) | ring_error_rise[r];
          end
        end
      end
    end
  end

  // rate sum, three stages
  logic [   PartW-1:0] rate_part_q   [Groups];
  logic [         4:0] enabled_q;
  logic [RateSumW-1:0] rate_half_q   [     3];
  logic [RateSumW-1:0] urgent_sum_q;
  logic [RateSumW-1:0] min_sum_q;
  logic [RateSumW-1:0] rate_sum_q;
  logic [         4:0] enabled_count;

  logic [   PartW-1:0] rate_part     [Groups];
  logic [RateSumW-1:0] rate_half     [     3];

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      rate_part[g] = '0;
      for (int unsigned k = 0; k < 4; k++) begin
        if (4 * g + k < Rings) begin
          if (ring_q[4*g+k].enable) begin
            rate_part[g] = rate_part[g] + PartW'(ring_q[4*g+k].min_rate);
          end
        end
      end
    end
    for (int unsigned h = 0; h < 3; h++) begin
      rate_half[h] = '0;
      for (int unsigned g = 0; g < Groups; g++) begin
        if (g % 3 == h) begin
          rate_half[h] = rate_half[h] + RateSumW'(rate_part_q[g]);
        end
      end
    end
  end

  always_comb begin
    enabled_count = '0;
    for (int unsigned r = 0; r < Rings; r++) begin
      enabled_count = enabled_count + 5'(ring_q[r].enable);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        rate_part_q[g] <= '0;
      end
      enabled_q <= '0;
      for (int unsigned h = 0; h < 3; h++) begin
        rate_half_q[h] <= '0;
      end
      urgent_sum_q <= '0;
      min_sum_q    <= '0;
      rate_sum_q   <= '0;
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        rate_part_q[g] <= rate_part[g];
      end
      enabled_q <= enabled_count;

      for (int unsigned h = 0; h < 3; h++) begin
        rate_half_q[h] <= rate_half[h];
      end
      urgent_sum_q <= RateSumW'(enabled_q) * RateSumW'(urgent_rate_q);

      min_sum_q <= rate_half_q[0] + rate_half_q[1] + rate_half_q[2];
      rate_sum_q <= rate_half_q[0] + rate_half_q[1] + rate_half_q[2] + urgent_sum_q;
    end
  end

  // the selected ring, an AND-OR over the decoded ring because the slot count is not a power of two
  hfh_ring_cfg_t        ring_sel;
  logic          [31:0] read_pointer_sel;
  logic          [31:0] write_pointer_sel;
  logic          [31:0] published_sel;
  logic                 irq_status_sel;
  logic          [ 1:0] ring_error_sel;
  logic                 active_sel;

  always_comb begin
    ring_sel          = '0;
    read_pointer_sel  = '0;
    write_pointer_sel = '0;
    published_sel     = '0;
    irq_status_sel    = 1'b0;
    ring_error_sel    = '0;
    active_sel        = 1'b0;
    for (int unsigned r = 0; r < Rings; r++) begin
      if (ring_hit_q[r]) begin
        ring_sel          = ring_sel | ring_q[r];
        read_pointer_sel  = read_pointer_sel | read_pointer_q[r];
        write_pointer_sel = write_pointer_sel | write_pointer_i[r];
        published_sel     = published_sel | published_pointer_i[r];
        irq_status_sel    = irq_status_sel | irq_status_i[r];
        ring_error_sel    = ring_error_sel | ring_error_q[r];
        active_sel        = active_sel | ring_active_i[r];
      end
    end
  end

  // the write limits are read from the global block, so their fields stay unread here
  /* verilator lint_off UNUSEDSIGNAL */
  hfh_ring_cfg_t        ring_sel_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [31:0] read_pointer_sel_q;
  logic          [31:0] write_pointer_sel_q;
  logic          [31:0] published_sel_q;
  logic                 irq_status_sel_q;
  logic          [ 1:0] ring_error_sel_q;
  logic                 active_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_sel_q          <= '0;
      read_pointer_sel_q  <= '0;
      write_pointer_sel_q <= '0;
      published_sel_q     <= '0;
      irq_status_sel_q    <= 1'b0;
      ring_error_sel_q    <= '0;
      active_sel_q        <= 1'b0;
    end else begin
      ring_sel_q          <= ring_sel;
      read_pointer_sel_q  <= read_pointer_sel;
      write_pointer_sel_q <= write_pointer_sel;
      published_sel_q     <= published_sel;
      irq_status_sel_q    <= irq_status_sel;
      ring_error_sel_q    <= ring_error_sel;
      active_sel_q        <= active_sel;
    end
  end

  // a written READ_POINTER is masked with the size of the addressed ring
  assign read_pointer_data = access_q.data & ~32'd7 & 32'((33'd1 << ring_sel_q.size_log2) - 33'd1);

  // checks, stage 1
  logic ring_busy;

  assign ring_busy = ring_sel_q.enable || active_sel_q;

  hfh_regs_cause_t              cause_q;
  logic                         rate_check_q;
  logic            [RateSumW:0] rate_candidate_q;
  logic            [LimitW-1:0] rate_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q          <= '0;
      rate_check_q     <= 1'b0;
      rate_candidate_q <= '0;
      rate_limit_q     <= '0;
    end else begin
      cause_q <= '0;
      rate_check_q <= 1'b0;
      rate_candidate_q <= (RateSumW + 1)'(rate_sum_q);
      rate_limit_q <= LimitW'(tick_period_q) * LimitW'(RateDen);
      if (access_q.write && global_access) begin
        case (access_q.offset)
          GlobalTickPeriod: begin
            cause_q[ErrValue] <= 32'(data16) < TickPeriodMin;
            rate_check_q      <= 1'b1;
            rate_limit_q      <= LimitW'(data16) * LimitW'(RateDen);
          end
          GlobalQuantum: cause_q[ErrValue] <= data16 == '0;
          GlobalWriteLimit: begin
            cause_q[ErrValue] <= access_q.data[8:0] == '0 || access_q.data[8:0] > WriteBurstsReset ||
                access_q.data[25:16] < WriteBeatsMin || access_q.data[25:16] > WriteBeatsReset;
          end
          GlobalUrgentRate: begin
            rate_check_q <= 1'b1;
            rate_candidate_q <= (RateSumW + 1)'(min_sum_q) +
                (RateSumW + 1)'(enabled_q) * (RateSumW + 1)'(data16);
          end
          default: ;
        endcase
      end
      if (access_q.write && ring_access) begin
        case (access_q.offset)
          RingControl: begin
            if (access_q.data[0] && !ring_sel_q.enable) begin
              cause_q[ErrBusy] <= active_sel_q;
              rate_check_q <= 1'b1;
              rate_candidate_q <= (RateSumW + 1)'(rate_sum_q) +
                  (RateSumW + 1)'(ring_sel_q.min_rate) + (RateSumW + 1)'(urgent_rate_q);
            end
            cause_q[ErrRingState] <= ring_busy && access_q.data[1] != ring_sel_q.mode;
          end
          RingBaseLo, RingBaseHi, RingWritebackLo, RingWritebackHi: begin
            cause_q[ErrRingState] <= ring_busy;
          end
          RingSizeLog2: begin
            cause_q[ErrRingState] <= ring_busy;
            cause_q[ErrValue] <= access_q.data[4:0] < SizeLog2Min ||
                access_q.data[4:0] > SizeLog2Max || access_q.data[31:5] != '0 ||
                (ring_sel_q.threshold != '0 && ring_sel_q.threshold < threshold_floor(
                access_q.data[4:0]
            ));
          end
          RingMinRate: begin
            if (ring_sel_q.enable) begin
              rate_check_q <= 1'b1;
              rate_candidate_q <= (RateSumW + 1)'(rate_sum_q) -
                  (RateSumW + 1)'(ring_sel_q.min_rate) + (RateSumW + 1)'(data16);
            end
          end
          RingReadPointer: cause_q[ErrRingState] <= !ring_sel_q.enable;
          RingThreshold: begin
            cause_q[ErrValue] <= access_q.data != '0 &&
                access_q.data < threshold_floor(ring_sel_q.size_log2);
          end
          default: ;
        endcase
      end
    end
  end

  // checks, stage 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_o <= '0;
    end else begin
      cause_o <= cause_q;
      cause_o[ErrRate] <= rate_check_q &&
          LimitW'(rate_candidate_q) * LimitW'(RateNum) > rate_limit_q;
    end
  end

  // read data, ring fields first, then the register
  logic [31:0] global_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_word_q <= '0;
    end else begin
      global_word_q <= '0;
      case (access_q.offset)
        GlobalId:             global_word_q <= BlockId;
        GlobalConfig: begin
          global_word_q[7:0]   <= 8'(CFG.num_channels);
          global_word_q[15:8]  <= 8'(CFG.num_rings);
          global_word_q[23:16] <= 8'(CFG.num_contexts);
          global_word_q[27:24] <= 4'(CFG.num_profiles);
        end
        GlobalCells:          global_word_q[16:0] <= 17'(CFG.num_cells);
        GlobalControl:        global_word_q[1:0] <= {quiesce_q, enable_q};
        GlobalStatus:         global_word_q[0] <= quiesce_q && idle_i;
        GlobalTickPeriod:     global_word_q[15:0] <= tick_period_q;
        GlobalQuantum:        global_word_q[15:0] <= quantum_q;
        GlobalUrgentRate:     global_word_q[15:0] <= urgent_rate_q;
        GlobalRateSum:        global_word_q[RateSumW-1:0] <= rate_sum_q;
        GlobalCommittedCells: global_word_q[CellW:0] <= committed_cells_i;
        GlobalErrorStatus:    global_word_q[NumErrors-1:0] <= error_status_q;
        GlobalErrorAddress:   global_word_q[LiteAddrW-1:0] <= error_address_q;
        GlobalWriteLimit: begin
          global_word_q[8:0]   <= write_bursts_q;
          global_word_q[25:16] <= write_beats_q;
        end
        default:              ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_o <= '0;
    end else begin
      read_data_o <= '0;
      if (global_access) begin
        read_data_o <= global_word_q;
      end else if (ring_access) begin
        case (access_q.offset)
          RingControl: begin
            read_data_o[2:0] <= {ring_sel_q.irq_enable, ring_sel_q.mode, ring_sel_q.enable};
          end
          RingStatus:           read_data_o[0] <= active_sel_q;
          RingBaseLo:           read_data_o[31:12] <= ring_sel_q.base[31:12];
          RingBaseHi:           read_data_o <= ring_sel_q.base[63:32];
          RingSizeLog2:         read_data_o[4:0] <= ring_sel_q.size_log2;
          RingWeight:           read_data_o[3:0] <= ring_sel_q.weight;
          RingMinRate:          read_data_o[15:0] <= ring_sel_q.min_rate;
          RingPublishTimer:     read_data_o[15:0] <= ring_sel_q.publish_timer;
          RingCombineTimer:     read_data_o[15:0] <= ring_sel_q.combine_timer;
          RingThreshold:        read_data_o <= ring_sel_q.threshold;
          RingWritebackLo:      read_data_o[31:3] <= ring_sel_q.writeback[31:3];
          RingWritebackHi:      read_data_o <= ring_sel_q.writeback[63:32];
          RingReadPointer:      read_data_o <= read_pointer_sel_q;
          RingWritePointer:     read_data_o <= write_pointer_sel_q;
          RingPublishedPointer: read_data_o <= published_sel_q;
          RingIrqStatus:        read_data_o[0] <= irq_status_sel_q;
          RingErrorStatus:      read_data_o[1:0] <= ring_error_sel_q;
          default:              ;
        endcase
      end
    end
  end

  // outputs
  assign enable_o = enable_q;
  assign quiesce_o = quiesce_q;
  assign quantum_o = quantum_q;
  assign urgent_rate_o = urgent_rate_q;

  always_comb begin
    for (int unsigned r = 0; r < Rings; r++) begin
      ring_cfg_o[r]              = ring_q[r];
      // the write limits of hfh_ring travel in the request ring's entry
      ring_cfg_o[r].write_bursts = (r == CFG.num_rings) ? write_bursts_q : '0;
      ring_cfg_o[r].write_beats  = (r == CFG.num_rings) ? write_beats_q : '0;
      read_pointer_o[r]          = read_pointer_q[r];
    end
  end

  // assertions
`ifndef SYNTHESIS
  tick_period_floor_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(tick_period_q) >= TickPeriodMin);

  size_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ring_q[0].size_log2 >= SizeLog2Min && ring_q[0].size_log2 <= SizeLog2Max);

  rate_rule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (RateSumW + 2)'(rate_sum_q) * (RateSumW + 2)'(RateNum) <=
                   (RateSumW + 2)'(tick_period_q) * (RateSumW + 2)'(RateDen));

  tick_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_o |=> !tick_o);
`endif

endmodule
