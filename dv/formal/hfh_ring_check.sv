module hfh_ring_check #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter int unsigned PUBLISH_BOUND = 16,
    localparam int unsigned NumRings = CFG.num_rings + 1
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input hfh_pkg::hfh_ring_cfg_t                      ring_cfg_i      [NumRings],
    input logic                                        quiesce_i,
    input logic                                        pop_valid_i,
    input logic                   [hfh_pkg::RingW-1:0] pop_ring_i,
    input logic                                        pop_flit_valid_i,
    input hfh_pkg::hfh_flit_t                          pop_flit_i,
    input logic                                        request_valid_i,
    input hfh_pkg::hfh_flit_t                          request_flit_i,
    input logic                                        request_ready_o,
    input hfh_pkg::hfh_axi_req_t                       m_axi_o,
    input hfh_pkg::hfh_axi_rsp_t                       m_axi_i,
    input logic                   [              31:0] write_pointer_o [NumRings],
    input logic                                        error_o         [NumRings]
);

  import hfh_pkg::*;

  localparam int unsigned Depth = CFG.write_slots;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned CountW = IndexW + 1;
  localparam int unsigned RingIndexW = $clog2(NumRings + 1);
  // ring offsets unwrapped over the laps since the ring was enabled
  localparam int unsigned LinW = 40;
  localparam int unsigned WaitW = $clog2(PUBLISH_BOUND + 2) + 1;

  function automatic logic [RingIndexW-1:0] ring_of_id(input logic [AxiIdW-1:0] id);
    return (32'(id) == RequestRing) ? RingIndexW'(NumRings - 1) : RingIndexW'(id);
  endfunction

  function automatic logic [AxiIdW-1:0] id_of_ring(input int unsigned ring);
    return (ring == NumRings - 1) ? AxiIdW'(RequestRing) : AxiIdW'(ring);
  endfunction

  function automatic logic [31:0] size_of(input hfh_ring_cfg_t cfg);
    return 32'd1 << cfg.size_log2;
  endfunction

  // the smallest unwrapped offset at or above floor that lies at offset in the ring
  function automatic logic [LinW-1:0] unwrap(input logic [LinW-1:0] floor,
                                             input logic [31:0] offset, input logic [31:0] size);
    logic [LinW-1:0] mask;
    logic [LinW-1:0] value;
    mask  = LinW'(size) - 1'b1;
    value = (floor & ~mask) | (LinW'(offset) & mask);
    if (value < floor) begin
      value = value + LinW'(size);
    end
    return value;
  endfunction

  // bursts awaiting their W beats, in AW order
  typedef struct packed {
    logic [RingIndexW-1:0] ring;
    logic                  writeback;
    logic [31:0]           offset;
    logic [IndexW-1:0]     slot;
    logic [7:0]            epoch;
    logic [LinW-1:0]       covered;
    logic                  clear;
  } aw_entry_t;

  // data bursts of a ring without a response, in issue order
  typedef struct packed {
    logic            filled;
    logic [LinW-1:0] start;
  } data_entry_t;

  aw_entry_t                aw_queue_q    [   Depth];
  logic        [CountW-1:0] aw_count_q;
  logic        [       7:0] beat_q;
  logic                     seen_strobe_q;
  logic        [      15:0] first_byte_q;
  logic        [      15:0] end_byte_q;
  logic        [      31:0] pointer_q;
  logic        [      31:0] count_word_q;

  data_entry_t              data_q        [NumRings] [Depth];
  logic        [IndexW-1:0] data_head_q   [NumRings];
  logic        [IndexW-1:0] data_tail_q   [NumRings];
  logic        [CountW-1:0] data_count_q  [NumRings];
  logic        [ Depth-1:0] kind_q        [NumRings];
  logic        [IndexW-1:0] kind_head_q   [NumRings];
  logic        [IndexW-1:0] kind_tail_q   [NumRings];
  logic        [CountW-1:0] kind_count_q  [NumRings];
  logic        [CountW-1:0] stale_q       [NumRings];
  logic        [       7:0] epoch_q       [NumRings];
  logic                     enable_q      [NumRings];
  logic        [  LinW-1:0] issued_q      [NumRings];
  logic                     error_seen_q  [NumRings];
  logic        [  LinW-1:0] error_start_q [NumRings];
  logic        [  LinW-1:0] published_q   [NumRings];
  logic        [      31:0] publishes_q   [NumRings];
  logic        [CountW-1:0] outstanding_q;

  // bytes below this point of a ring have an OKAY response
  logic        [  LinW-1:0] covered       [NumRings];
  logic                     clear         [NumRings];

  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      covered[r] = issued_q[r];
      clear[r]   = data_count_q[r] == '0 && !error_seen_q[r];
      if (data_count_q[r] != '0 && data_q[r][data_head_q[r]].filled &&
          data_q[r][data_head_q[r]].start < covered[r]) begin
        covered[r] = data_q[r][data_head_q[r]].start;
      end
      if (error_seen_q[r] && error_start_q[r] < covered[r]) begin
        covered[r] = error_start_q[r];
      end
    end
  end

  // strobes of the current W beat
  logic        beat_strobe;
  logic [15:0] beat_first;
  logic [15:0] beat_end;

  always_comb begin
    beat_strobe = 1'b0;
    beat_first  = '0;
    beat_end    = '0;
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      if (m_axi_o.w.strb[i]) begin
        if (!beat_strobe) begin
          beat_first = 16'(beat_q) * 16'(BeatBytes) + 16'(i);
        end
        beat_strobe = 1'b1;
        beat_end = 16'(beat_q) * 16'(BeatBytes) + 16'(i) + 16'd1;
      end
    end
  end

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = m_axi_o.aw_valid && m_axi_i.aw_ready;
  assign w_fire  = m_axi_o.w_valid && m_axi_i.w_ready;
  assign b_fire  = m_axi_i.b_valid && m_axi_o.b_ready;

  // the burst that the current W beat belongs to, and the writeback it may complete
  aw_entry_t            aw_new;
  aw_entry_t            w_head;
  logic      [    31:0] beat_pointer;
  logic      [    31:0] beat_count;
  logic                 w_early;
  logic                 publish_check;
  logic      [LinW-1:0] publish_target;
  logic                 publish_bad;
  logic                 count_bad;

  always_comb begin
    logic [RingIndexW-1:0] ring;
    ring = ring_of_id(m_axi_o.aw.id);
    aw_new = '{
        ring: ring,
        writeback: m_axi_o.aw.addr[63:6] == ring_cfg_i[ring].writeback[63:6],
        offset: 32'(m_axi_o.aw.addr - ring_cfg_i[ring].base),
        slot: data_tail_q[ring],
        epoch: epoch_q[ring],
        covered: covered[ring],
        clear: clear[ring]
    };
    w_head = (aw_count_q != '0) ? aw_queue_q[0] : aw_new;
    w_early = w_fire && aw_count_q == '0 && !aw_fire;
    beat_pointer = (beat_q == '0) ?
        m_axi_o.w.data[64*ring_cfg_i[w_head.ring].writeback[5:3]+:32] : pointer_q;
    beat_count = (beat_q == '0) ?
        m_axi_o.w.data[64*ring_cfg_i[w_head.ring].writeback[5:3]+32+:32] : count_word_q;
    publish_check = w_fire && m_axi_o.w.last && !w_early && w_head.writeback &&
        w_head.epoch == epoch_q[w_head.ring];
    publish_target =
        unwrap(published_q[w_head.ring], beat_pointer, size_of(ring_cfg_i[w_head.ring]));
    publish_bad = publish_target > w_head.covered && !(beat_pointer == '0 && w_head.clear);
    count_bad = beat_count != publishes_q[w_head.ring] + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q    <= '0;
      beat_q        <= '0;
      seen_strobe_q <= 1'b0;
      first_byte_q  <= '0;
      end_byte_q    <= '0;
      pointer_q     <= '0;
      count_word_q  <= '0;
      outstanding_q <= '0;
      for (int unsigned r = 0; r < NumRings; r++) begin
        data_head_q[r]   <= '0;
        data_tail_q[r]   <= '0;
        data_count_q[r]  <= '0;
        kind_head_q[r]   <= '0;
        kind_tail_q[r]   <= '0;
        kind_count_q[r]  <= '0;
        stale_q[r]       <= '0;
        epoch_q[r]       <= '0;
        enable_q[r]      <= 1'b0;
        issued_q[r]      <= '0;
        error_seen_q[r]  <= 1'b0;
        error_start_q[r] <= '0;
        published_q[r]   <= '0;
        publishes_q[r]   <= '0;
      end
    end else begin
      aw_entry_t                  queue       [   Depth];
      logic      [    CountW-1:0] queue_count;
      logic      [RingIndexW-1:0] ring;
      logic      [    CountW-1:0] outstanding;
      logic                       seen_strobe;
      logic      [          15:0] first_byte;
      logic      [          15:0] end_byte;
      logic      [          31:0] pointer;
      logic      [          31:0] count_word;
      // a response and an address handshake of one ring can fall in one cycle
      logic      [    CountW-1:0] data_count  [NumRings];
      logic      [    CountW-1:0] kind_count  [NumRings];

      data_count  = data_count_q;
      kind_count  = kind_count_q;
      queue       = aw_queue_q;
      queue_count = aw_count_q;
      outstanding = outstanding_q;

      // responses, in issue order per ID
      if (b_fire) begin
        ring = ring_of_id(m_axi_i.b.id);
        outstanding = outstanding - 1'b1;
        if (stale_q[ring] != '0) begin
          stale_q[ring] <= stale_q[ring] - 1'b1;
        end else if (kind_count_q[ring] != '0) begin
          kind_head_q[ring] <= kind_head_q[ring] + 1'b1;
          kind_count[ring] = kind_count[ring] - 1'b1;
          if (!kind_q[ring][kind_head_q[ring]]) begin
            data_head_q[ring] <= data_head_q[ring] + 1'b1;
            data_count[ring] = data_count[ring] - 1'b1;
            if (m_axi_i.b.resp[1] && !error_seen_q[ring]) begin
              error_seen_q[ring] <= 1'b1;
              error_start_q[ring] <= data_q[ring][data_head_q[ring]].filled ?
                  data_q[ring][data_head_q[ring]].start : issued_q[ring];
            end
          end
        end
      end

      // a ring enable starts the ring afresh, and bursts still outstanding belong to the old start
      for (int unsigned r = 0; r < NumRings; r++) begin
        enable_q[r] <= ring_cfg_i[r].enable;
        if (ring_cfg_i[r].enable && !enable_q[r]) begin
          epoch_q[r] <= epoch_q[r] + 1'b1;
          stale_q[r] <= kind_count_q[r] + stale_q[r] - CountW'(b_fire && ring_of_id(
              m_axi_i.b.id
          ) == RingIndexW'(r));
          data_head_q[r] <= '0;
          data_tail_q[r] <= '0;
          data_count[r] = '0;
          kind_head_q[r] <= '0;
          kind_tail_q[r] <= '0;
          kind_count[r] = '0;
          issued_q[r] <= '0;
          error_seen_q[r] <= 1'b0;
          published_q[r] <= '0;
          publishes_q[r] <= '0;
        end
      end

      // address handshakes
      if (aw_fire) begin
        ring = ring_of_id(m_axi_o.aw.id);
        outstanding = outstanding + 1'b1;
        queue[queue_count[IndexW-1:0]] = aw_new;
        queue_count = queue_count + 1'b1;
        kind_q[ring][kind_tail_q[ring]] <=
            m_axi_o.aw.addr[63:6] == ring_cfg_i[ring].writeback[63:6];
        kind_tail_q[ring] <= kind_tail_q[ring] + 1'b1;
        kind_count[ring] = kind_count[ring] + 1'b1;
        if (m_axi_o.aw.addr[63:6] != ring_cfg_i[ring].writeback[63:6]) begin
          data_q[ring][data_tail_q[ring]] <= '{filled: 1'b0, start: '0};
          data_tail_q[ring] <= data_tail_q[ring] + 1'b1;
          data_count[ring] = data_count[ring] + 1'b1;
        end
      end

      // data beats, which follow the AW order
      if (w_fire) begin
        seen_strobe = seen_strobe_q || beat_strobe;
        first_byte  = seen_strobe_q ? first_byte_q : beat_first;
        end_byte    = beat_strobe ? beat_end : end_byte_q;
        pointer     = beat_pointer;
        count_word  = beat_count;
        if (m_axi_o.w.last && queue_count != '0) begin
          ring = queue[0].ring;
          if (queue[0].epoch == epoch_q[ring]) begin
            if (queue[0].writeback) begin
              published_q[ring] <= publish_target;
              publishes_q[ring] <= count_word;
            end else if (seen_strobe) begin
              logic [LinW-1:0] start;
              start = unwrap(issued_q[ring], queue[0].offset + 32'(first_byte),
                             size_of(ring_cfg_i[ring]));
              issued_q[ring] <= start + LinW'(end_byte - first_byte);
              data_q[ring][queue[0].slot] <= '{filled: 1'b1, start: start};
            end
          end
          for (int unsigned i = 0; i + 1 < Depth; i++) begin
            queue[i] = queue[i+1];
          end
          queue_count = queue_count - 1'b1;
        end
        beat_q        <= m_axi_o.w.last ? '0 : beat_q + 1'b1;
        seen_strobe_q <= m_axi_o.w.last ? 1'b0 : seen_strobe;
        first_byte_q  <= first_byte;
        end_byte_q    <= end_byte;
        pointer_q     <= pointer;
        count_word_q  <= count_word;
      end

      data_count_q  <= data_count;
      kind_count_q  <= kind_count;
      aw_queue_q    <= queue;
      aw_count_q    <= queue_count;
      outstanding_q <= outstanding;
    end
  end


  // due writebacks: an urgent record has been written, and every byte up to the write pointer has
  // its response
  logic [RingIndexW-1:0] flit_ring_q    [       2];
  logic                  owed_q         [NumRings];
  logic [     WaitW-1:0] wait_q         [NumRings];
  logic                  due            [NumRings];
  logic                  writeback_valid[NumRings];

  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      writeback_valid[r] = m_axi_o.aw_valid && m_axi_o.aw.id == id_of_ring(r) &&
          m_axi_o.aw.addr[63:6] == ring_cfg_i[r].writeback[63:6];
      due[r] = owed_q[r] && ring_cfg_i[r].enable && !error_o[r] && !error_seen_q[r] &&
          !quiesce_i && stale_q[r] == '0 && 32'(outstanding_q) < 2 &&
          unwrap(published_q[r], write_pointer_o[r], size_of(ring_cfg_i[r])) <= covered[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_ring_q[0] <= '0;
      flit_ring_q[1] <= '0;
      for (int unsigned r = 0; r < NumRings; r++) begin
        owed_q[r] <= 1'b0;
        wait_q[r] <= '0;
      end
    end else begin
      flit_ring_q[0] <= RingIndexW'(pop_ring_i);
      flit_ring_q[1] <= flit_ring_q[0];
      for (int unsigned r = 0; r < NumRings; r++) begin
        if (writeback_valid[r] || !ring_cfg_i[r].enable) begin
          owed_q[r] <= 1'b0;
        end else if (pop_flit_valid_i && pop_flit_i.sop && pop_flit_i.urgent &&
                     flit_ring_q[1] == RingIndexW'(r)) begin
          owed_q[r] <= 1'b1;
        end else if (r == NumRings - 1 && request_valid_i && request_ready_o &&
                     request_flit_i.sop) begin
          owed_q[r] <= 1'b1;
        end
        if (due[r] && !writeback_valid[r]) begin
          wait_q[r] <= (32'(wait_q[r]) > PUBLISH_BOUND) ? wait_q[r] : wait_q[r] + 1'b1;
        end else begin
          wait_q[r] <= '0;
        end
      end
    end
  end

  // publish
  ring_w_follows_aw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_early);

  ring_publish_covers_answered_bursts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(publish_check && publish_bad));

  ring_publish_count_steps_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(publish_check && count_bad));

  for (genvar r = 0; r < NumRings; r++) begin : gen_ring
    ring_due_publish_issued_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q[r]) <= PUBLISH_BOUND);
  end

endmodule
