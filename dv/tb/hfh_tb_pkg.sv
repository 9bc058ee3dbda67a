package hfh_tb_pkg;
  import hfh_pkg::*;
  import hfh_tb_ref_pkg::*;

  localparam int Ports = 4;
  localparam int HostRings = 17;
  localparam int MaxIds = 32;
  localparam int BurstLimit = 256;
  localparam int BeatLimit = 512;
  localparam logic [63:0] MarkerWord = 64'h0000_0000_000f_0008;
  localparam longint TimeBase = 64'd1_000_000_000;

  // 25 Gb/s in 1/64-byte units per 3.125 ns cycle
  localparam longint WireUnitsPerCycle = 625;
  localparam longint WireUnitsPerByte = 64;
  localparam int WireOverheadBytes = 24;

  // statistics selectors of hfh_top_stat
  localparam int StatMessages = 0;
  localparam int StatDupA = 1;
  localparam int StatDupB = 2;
  localparam int StatGaps = 3;
  localparam int StatRecovered = 4;
  localparam int StatLost = 5;
  localparam int StatLineDown = 6;
  localparam int StatRefused = 7;
  localparam int StatStale = 8;
  localparam int StatDupR = 9;

  localparam int FrameNormal = 0;
  localparam int FrameDiscarded = 1;

  // byte states in a ring image
  localparam byte unsigned Free = 0;
  localparam byte unsigned Written = 1;
  localparam byte unsigned Acked = 2;

  function automatic longint time_of(input longint cycle);
    return TimeBase + (cycle * 3125) / 1000;
  endfunction

  function automatic void fail(input string message);
    $display("TEST FAILED: %s", message);
    $fatal(1);
  endfunction

  // customer figures measured and missed, named in the last line of a test that has no failure
  string missed_figures[$];

  function automatic void miss(input string figure, input string message);
    $display("MISSED %s: %s", figure, message);
    foreach (missed_figures[i]) if (missed_figures[i] == figure) return;
    missed_figures.push_back(figure);
  endfunction

  function automatic string outcome();
    string line = missed_figures.size() > 0 ? "TEST MISSED" : "TEST PASSED";
    foreach (missed_figures[i]) line = {line, " ", missed_figures[i]};
    return line;
  endfunction

  // stats(ch) as the customer reads it
  typedef struct {
    logic [31:0] dup_a;
    logic [31:0] dup_b;
    logic [31:0] gaps;
    logic [31:0] recovered;
    logic [31:0] lost;
    logic [31:0] line_down;
  } stats_t;

  // hooks for a test's own recovery source and record checker
  virtual class hfh_tb_stream_source;
    pure virtual function void step(input bit tready, input longint cycle, output hfh_axis_t next);
  endclass

  virtual class hfh_tb_record_tap;
    pure virtual function void record(input int ring, input int unsigned offset,
                                      input longint aw_cycle, input logic [63:0] words[$]);
  endclass

  // MAC model, one per port
  typedef struct {
    int frame;
    int length;
    bit mac_error;
    int idle_bytes;
    bit junk;
  } mac_entry_t;

  class hfh_tb_mac;
    int port;
    bit back_to_back = 0;
    mac_entry_t queue[$];
    mac_entry_t current;
    bit active = 0;
    int beat;
    int beats;
    longint wire_start;
    longint wire_free = 0;
    bit discard_next = 1;
    hfh_axis_t driven = '0;
    longint frames_sent = 0;
    longint frames_discarded = 0;

    function new(input int port_index);
      port = port_index;
    endfunction

    function automatic void push(input int frame, input int idle_bytes = 0,
                                 input bit mac_error = 0);
      mac_entry_t entry;
      entry.frame = frame;
      entry.length = hfh_top_frame_length(frame);
      entry.mac_error = mac_error;
      entry.idle_bytes = idle_bytes;
      entry.junk = 0;
      queue.push_back(entry);
    endfunction

    // a frame of zeros that only ends the discard after reset
    function automatic void push_junk();
      mac_entry_t entry;
      entry.frame = -1;
      entry.length = 64;
      entry.mac_error = 0;
      entry.idle_bytes = 0;
      entry.junk = 1;
      queue.push_back(entry);
    endfunction

    function automatic bit idle();
      return !active && queue.size() == 0;
    endfunction

    function automatic logic [StreamW-1:0] beat_data(input int index);
      logic [StreamW-1:0] data;
      if (current.junk) return '0;
      data[63:0]   = hfh_top_frame_word(current.frame, 2 * index);
      data[127:64] = hfh_top_frame_word(current.frame, 2 * index + 1);
      return data;
    endfunction

    function automatic longint ready_units(input int index);
      int last_byte = 16 * index + 16;
      if (last_byte > current.length) last_byte = current.length;
      return wire_start + WireUnitsPerByte * longint'(last_byte);
    endfunction

    // block reset: the beat on offer waits, and the next frame to end is discarded
    function automatic void block_reset();
      discard_next = 1;
    endfunction

    function automatic void step(input bit tready, input longint cycle, output hfh_axis_t next);
      longint now_units = (cycle + 1) * WireUnitsPerCycle;
      if (driven.tvalid && tready) begin
        if (!current.junk) hfh_top_frame_beat(current.frame, beat, cycle, time_of(cycle));
        if (driven.tlast) begin
          if (!current.junk)
            hfh_top_frame_end(current.frame, int'(current.mac_error),
                              discard_next ? FrameDiscarded : FrameNormal);
          if (discard_next) frames_discarded++;
          else if (current.junk) fail($sformatf("port %0d: junk frame was not discarded", port));
          discard_next = 0;
          frames_sent++;
          active = 0;
        end else begin
          beat++;
        end
      end

      if (!active && queue.size() > 0) begin
        int wire_bytes;
        current = queue.pop_front();
        active = 1;
        beat = 0;
        beats = (current.length + StreamBytes - 1) / StreamBytes;
        wire_start = wire_free > now_units - WireUnitsPerCycle ?
            wire_free : now_units - WireUnitsPerCycle;
        wire_bytes = (current.length < 60 ? 60 : current.length) + WireOverheadBytes +
            current.idle_bytes;
        wire_free = wire_start + WireUnitsPerByte * longint'(wire_bytes);
      end

      // a beat on offer waits for tready
      if (driven.tvalid && !tready) begin
        next = driven;
        return;
      end
      next = '0;
      if (active && (back_to_back || ready_units(beat) <= now_units)) begin
        next.tvalid = 1;
        next.tdata  = beat_data(beat);
        next.tlast  = beat == beats - 1;
        if (next.tlast) begin
          int rest = current.length - 16 * beat;
          next.tkeep = StreamBytes'((32'd1 << rest) - 1);
          next.tuser = current.mac_error;
        end else begin
          next.tkeep = '1;
        end
      end
      driven = next;
    endfunction

  endclass

  // AXI4-Lite master with random gaps between AW and W
  typedef struct {
    bit write;
    logic [LiteAddrW-1:0] addr;
    logic [31:0] data;
    int id;
    bit must_be_okay;
  } lite_op_t;

  class hfh_tb_lite;
    lite_op_t queue[$];
    lite_op_t op;
    bit busy = 0;
    bit aw_done;
    bit w_done;
    bit ar_done;
    longint aw_at;
    longint w_at;
    longint ready_at;
    int max_gap = 3;
    int next_id = 0;
    hfh_lite_req_t req = '0;
    logic [31:0] result_data[int];
    logic [1:0] result_resp[int];
    longint aw_cycle;
    longint w_cycle;
    int performed[$];
    bit no_gap = 0;

    function automatic int push(input bit write, input logic [LiteAddrW-1:0] addr,
                                input logic [31:0] data, input bit must_be_okay = 0);
      lite_op_t entry;
      entry.write = write;
      entry.addr = addr;
      entry.data = data;
      entry.id = next_id++;
      entry.must_be_okay = must_be_okay;
      queue.push_back(entry);
      return entry.id;
    endfunction

    function automatic bit done(input int id);
      return result_resp.exists(id);
    endfunction

    function automatic bit idle();
      return !busy && queue.size() == 0;
    endfunction

    // the slave is reset with the block, so an access in flight is cut
    function automatic void block_reset();
      if (busy) begin
        result_resp[op.id] = 2'b11;
        result_data[op.id] = '0;
      end
      busy = 0;
      req  = '0;
    endfunction

    function automatic void finish(input logic [31:0] data, input logic [1:0] resp);
      if (op.must_be_okay && resp != RespOkay)
        fail($sformatf("register write %h of %h answered %0d", op.addr, op.data, resp));
      result_data[op.id] = data;
      result_resp[op.id] = resp;
      busy = 0;
    endfunction

    function automatic void step(input hfh_lite_rsp_t rsp, input longint cycle,
                                 output hfh_lite_req_t next);
      if (rsp.b_valid && !(busy && op.write && aw_done && w_done))
        fail($sformatf("AXI4-Lite b_valid without a complete write at cycle %0d", cycle));
      if (rsp.r_valid && !(busy && !op.write && ar_done))
        fail($sformatf("AXI4-Lite r_valid without a read at cycle %0d", cycle));
      if (req.aw_valid && rsp.aw_ready) begin
        aw_done  = 1;
        aw_cycle = cycle;
      end
      if (req.w_valid && rsp.w_ready) begin
        w_done  = 1;
        w_cycle = cycle;
      end
      if (req.ar_valid && rsp.ar_ready) ar_done = 1;
      if (busy && op.write && aw_done && w_done && (req.aw_valid || req.w_valid))
        performed.push_back(op.id);
      if (req.b_ready && rsp.b_valid) finish('0, rsp.b_resp);
      else if (req.r_ready && rsp.r_valid) finish(rsp.r_valid ? rsp.r_data : '0, rsp.r_resp);

      if (!busy && queue.size() > 0) begin
        op = queue.pop_front();
        busy = 1;
        aw_done = 0;
        w_done = 0;
        ar_done = 0;
        aw_at = cycle + 1 + (no_gap ? 0 : $urandom_range(max_gap));
        w_at = cycle + 1 + (no_gap ? 0 : $urandom_range(max_gap));
        ready_at = cycle + 1 + (no_gap ? 0 : $urandom_range(max_gap));
      end

      next = '0;
      if (busy) begin
        if (op.write) begin
          next.aw_valid = !aw_done && cycle + 1 >= aw_at;
          next.aw_addr  = op.addr;
          next.aw_prot  = 3'b000;
          next.w_valid  = !w_done && cycle + 1 >= w_at;
          next.w_data   = op.data;
          next.w_strb   = 4'hf;
          next.b_ready  = aw_done && w_done && cycle + 1 >= ready_at;
        end else begin
          next.ar_valid = !ar_done && cycle + 1 >= aw_at;
          next.ar_addr  = op.addr;
          next.ar_prot  = 3'b000;
          next.r_ready  = ar_done && cycle + 1 >= ready_at;
        end
      end
      req = next;
    endfunction
  endclass

  // host memory: AXI4 write slave, ring images, writebacks and a consumer per ring
  typedef struct {
    int id;
    int ring;
    bit writeback;
    logic [63:0] addr;
    int beats;
    int beats_seen;
    longint aw_cycle;
    longint due;
    logic [1:0] resp;
    logic [BeatW-1:0] data[4];
    logic [BeatBytes-1:0] strb[4];
    int epoch;
  } burst_t;

  typedef struct {
    longint aw_cycle;
    longint b_cycle;
    bit has_data;
    logic [31:0] pointer;
    logic [31:0] count;
    logic [1:0] resp;
  } writeback_t;

  class hfh_tb_host;
    int latency = 320;
    int jitter = 16;
    int aw_ready_percent = 100;
    // an interconnect that takes at most this many bursts, 0 for no limit
    int aw_hold_bursts = 0;
    int w_ready_percent = 100;
    int early_w_limit = 8;
    int consumer_delay = 0;
    bit consumer_stopped[HostRings];
    int fail_data[HostRings];
    int fail_writeback[HostRings];
    hfh_tb_record_tap tap = null;

    // rings
    bit configured[HostRings];
    logic [63:0] base[HostRings];
    int size_log2[HostRings];
    int unsigned size[HostRings];
    logic [63:0] writeback_addr[HostRings];
    int epoch[HostRings];
    byte unsigned image[HostRings][];
    byte unsigned state[HostRings][];
    longint ack_cycle[HostRings][];
    longint aw_word_cycle[HostRings][];
    int unsigned pointer_at_write[HostRings][];

    // host side of each ring
    logic [31:0] read_pointer[HostRings];
    logic [31:0] block_pointer[HostRings];
    logic [31:0] published[HostRings];
    logic [31:0] publish_count[HostRings];
    writeback_t writebacks[HostRings][$];
    int writebacks_read[HostRings];
    longint consume_at[HostRings];
    bit pointer_due[HostRings];
    longint records_read[HostRings];
    longint markers_read[HostRings];
    longint exact_ends[HostRings];
    longint record_bytes_read[HostRings];
    bit after_marker[HostRings];
    longint writeback_responses[HostRings];
    int marker_offset[HostRings];

    // AXI state
    burst_t aw_queue[$];
    hfh_axi_w_t w_queue[$];
    burst_t responses[MaxIds][$];
    int outstanding_bursts;
    int outstanding_beats;
    int max_bursts;
    int max_beats;
    longint outstanding_sum;
    longint bursts_issued;
    longint beats_issued;
    longint errors_given;
    hfh_axi_rsp_t rsp;
    hfh_axi_req_t last_req;
    hfh_axi_rsp_t last_rsp;
    bit last_valid;

    function new();
      for (int r = 0; r < HostRings; r++) begin
        configured[r] = 0;
        epoch[r] = 0;
        fail_data[r] = 0;
        fail_writeback[r] = 0;
        consumer_stopped[r] = 0;
      end
      reset();
    endfunction

    // ARESETn of the slave is the block reset
    function automatic void reset();
      aw_queue.delete();
      w_queue.delete();
      for (int i = 0; i < MaxIds; i++) responses[i].delete();
      outstanding_bursts = 0;
      outstanding_beats = 0;
      rsp = '0;
      last_valid = 0;
      for (int r = 0; r < HostRings; r++) begin
        configured[r] = 0;
        records_read[r] = 0;
        record_bytes_read[r] = 0;
        markers_read[r] = 0;
        exact_ends[r] = 0;
      end
    endfunction

    function automatic void configure(input int ring, input logic [63:0] ring_base,
                                      input int ring_size_log2, input logic [63:0] writeback);
      base[ring] = ring_base;
      size_log2[ring] = ring_size_log2;
      size[ring] = 1 << ring_size_log2;
      writeback_addr[ring] = writeback;
      configured[ring] = 1;
      image[ring] = new[size[ring]];
      state[ring] = new[size[ring]];
      ack_cycle[ring] = new[size[ring] / 8];
      aw_word_cycle[ring] = new[size[ring] / 8];
      pointer_at_write[ring] = new[size[ring] / 8];
      enable_ring(ring);
    endfunction

    // an enable starts the ring at offset 0 with publish count 0
    function automatic void enable_ring(input int ring);
      epoch[ring]++;
      foreach (state[ring][i]) begin
        state[ring][i] = Free;
        image[ring][i] = 8'ha5;
      end
      read_pointer[ring] = 0;
      block_pointer[ring] = 0;
      writeback_responses[ring] = 0;
      published[ring] = 0;
      publish_count[ring] = 0;
      writebacks[ring].delete();
      writebacks_read[ring] = 0;
      consume_at[ring] = -1;
      pointer_due[ring] = 0;
      after_marker[ring] = 0;
    endfunction

    function automatic int ring_of_addr(input logic [63:0] addr);
      for (int r = 0; r < HostRings; r++)
      if (configured[r] && addr >= base[r] && addr < base[r] + 64'(size[r])) return r;
      return -1;
    endfunction

    function automatic bit quiet();
      return outstanding_bursts == 0 && aw_queue.size() == 0 && w_queue.size() == 0;
    endfunction

    // one clock edge, with the handshakes of the cycle now ending
    function automatic void step(input hfh_axi_req_t req, input longint cycle,
                                 input bit out_of_reset, output hfh_axi_rsp_t next);
      if (out_of_reset && req.b_ready !== 1'b1)
        fail($sformatf("b_ready is %b at cycle %0d, out of reset", req.b_ready, cycle));
      check_stable(req);
      if (req.aw_valid && rsp.aw_ready) accept_aw(req.aw, cycle);
      if (req.w_valid && rsp.w_ready) w_queue.push_back(req.w);
      match_beats(cycle);
      if (rsp.b_valid) take_response(cycle);

      next = '0;
      next.aw_ready = $urandom_range(99) < aw_ready_percent &&
          (aw_hold_bursts == 0 || outstanding_bursts < aw_hold_bursts);
      next.w_ready = w_queue.size() < early_w_limit + 4 * aw_queue.size() &&
          $urandom_range(99) < w_ready_percent;
      pick_response(cycle, next);
      last_rsp = rsp;
      last_req = req;
      last_valid = 1;
      rsp = next;
    endfunction

    function automatic void check_stable(input hfh_axi_req_t req);
      if (!last_valid) return;
      if (last_req.aw_valid && !last_rsp.aw_ready) begin
        if (!req.aw_valid) fail("aw_valid dropped before aw_ready");
        if (req.aw !== last_req.aw) fail("AW changed while waiting for aw_ready");
      end
      if (last_req.w_valid && !last_rsp.w_ready) begin
        if (!req.w_valid) fail("w_valid dropped before w_ready");
        if (req.w !== last_req.w) fail("W changed while waiting for w_ready");
      end
    endfunction

    function automatic void accept_aw(input hfh_axi_aw_t aw, input longint cycle);
      burst_t burst;
      int ring;
      logic [63:0] last_byte;
      if (aw.size != 3'd6) fail($sformatf("AW size %0d", aw.size));
      if (aw.burst != 2'd1) fail($sformatf("AW burst %0d", aw.burst));
      if (aw.len > 8'd3) fail($sformatf("AW len %0d", aw.len));
      if (aw.addr[5:0] != 0) fail($sformatf("AW address %h is not 64-byte aligned", aw.addr));
      if (aw.cache != 4'b0010) fail($sformatf("AW cache %b", aw.cache));
      if (aw.prot != 3'b010) fail($sformatf("AW prot %b", aw.prot));
      if (aw.id > 5'd16) fail($sformatf("AW id %0d", aw.id));
      burst.id = int'(aw.id);
      burst.addr = aw.addr;
      burst.beats = int'(aw.len) + 1;
      burst.beats_seen = 0;
      burst.aw_cycle = cycle;
      burst.resp = RespOkay;
      burst.writeback = 0;
      ring = ring_of_addr(aw.addr);
      if (ring >= 0) begin
        last_byte = aw.addr + 64'(64 * burst.beats - 1);
        if (last_byte[63:8] != aw.addr[63:8])
          fail($sformatf("burst at %h of %0d beats crosses 256 bytes", aw.addr, burst.beats));
        if (last_byte >= base[ring] + 64'(size[ring]))
          fail($sformatf("burst at %h runs past the end of ring %0d", aw.addr, ring));
        if (int'(aw.id) != ring)
          fail($sformatf("burst at %h of ring %0d has id %0d", aw.addr, ring, aw.id));
      end else begin
        ring = int'(aw.id);
        if (!configured[ring] || aw.addr != {writeback_addr[ring][63:6], 6'd0})
          fail($sformatf("AW address %h id %0d hits no ring and no writeback", aw.addr, aw.id));
        if (burst.beats != 1)
          fail($sformatf("writeback of ring %0d has %0d beats", ring, burst.beats));
        burst.writeback = 1;
      end
      burst.ring  = ring;
      burst.epoch = epoch[ring];
      if (!burst.writeback && fail_data[ring] > 0) begin
        burst.resp = RespSlvErr;
        fail_data[ring]--;
        errors_given++;
      end
      if (burst.writeback && fail_writeback[ring] > 0) begin
        burst.resp = 2'b11;
        fail_writeback[ring]--;
        errors_given++;
      end
      outstanding_bursts++;
      outstanding_beats += burst.beats;
      outstanding_sum += outstanding_bursts;
      if (outstanding_bursts > BurstLimit)
        fail($sformatf("%0d bursts outstanding", outstanding_bursts));
      if (outstanding_beats > BeatLimit)
        fail($sformatf("%0d beats outstanding", outstanding_beats));
      if (outstanding_bursts > max_bursts) max_bursts = outstanding_bursts;
      if (outstanding_beats > max_beats) max_beats = outstanding_beats;
      bursts_issued++;
      beats_issued += burst.beats;
      if (burst.writeback) begin
        writeback_t entry;
        entry.aw_cycle = cycle;
        entry.b_cycle  = -1;
        entry.has_data = 0;
        writebacks[ring].push_back(entry);
      end else begin
        // the read pointer the block may hold when it issues the burst
        for (int beat = 0; beat < burst.beats; beat++)
        for (int w = 0; w < 8; w++) begin
          int unsigned word = (int'(aw.addr - base[ring]) + 64 * beat) / 8 + w;
          aw_word_cycle[ring][word] = cycle;
          pointer_at_write[ring][word] = block_pointer[ring];
        end
      end
      aw_queue.push_back(burst);
    endfunction

    // W beats follow AW order
    function automatic void match_beats(input longint cycle);
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        hfh_axi_w_t beat;
        int filled;
        beat = w_queue.pop_front();
        filled = aw_queue[0].beats_seen;
        aw_queue[0].data[filled] = beat.data;
        aw_queue[0].strb[filled] = beat.strb;
        aw_queue[0].beats_seen = filled + 1;
        if (beat.last != (filled + 1 == aw_queue[0].beats))
          fail($sformatf(
               "w_last %0d on beat %0d of a %0d-beat burst at %h",
               beat.last,
               filled,
               aw_queue[0].beats,
               aw_queue[0].addr
               ));
        if (filled + 1 == aw_queue[0].beats) begin
          burst_t burst;
          burst = aw_queue.pop_front();
          apply_burst(burst);
          burst.due = burst.aw_cycle + latency + (jitter > 0 ? $urandom_range(jitter) : 0);
          if (burst.due <= cycle) burst.due = cycle + 1;
          responses[burst.id].push_back(burst);
        end
      end
    endfunction

    function automatic void apply_burst(input burst_t burst);
      int ring = burst.ring;
      if (burst.epoch != epoch[ring]) return;
      if (burst.writeback) begin
        int offset = int'(writeback_addr[ring][5:0]);
        logic [63:0] value;
        int index = -1;
        if (burst.strb[0] != (64'hff << offset))
          fail($sformatf("writeback of ring %0d has strobes %h", ring, burst.strb[0]));
        value = burst.data[0][8*offset+:64];
        for (int i = 0; i < writebacks[ring].size(); i++)
        if (!writebacks[ring][i].has_data) begin
          index = i;
          break;
        end
        if (index < 0) fail($sformatf("writeback data of ring %0d without its AW", ring));
        writebacks[ring][index].has_data = 1;
        writebacks[ring][index].pointer = value[31:0];
        writebacks[ring][index].count = value[63:32];
        return;
      end
      for (int beat = 0; beat < burst.beats; beat++) begin
        int unsigned line = int'(burst.addr - base[ring]) + 64 * beat;
        for (int i = 0; i < BeatBytes; i++) begin
          int unsigned offset = line + i;
          if (!burst.strb[beat][i]) continue;
          if (state[ring][offset] != Free)
            fail($sformatf("ring %0d byte %0d written again before the host read it", ring, offset
                 ));
          state[ring][offset] = Written;
          image[ring][offset] = burst.data[beat][8*i+:8];
        end
      end
    endfunction

    function automatic void take_response(input longint cycle);
      burst_t burst;
      int id = int'(rsp.b.id);
      burst = responses[id].pop_front();
      outstanding_bursts--;
      outstanding_beats -= burst.beats;
      if (burst.epoch != epoch[burst.ring]) return;
      if (burst.writeback && burst.resp == RespOkay) writeback_responses[burst.ring]++;
      if (burst.writeback) begin
        for (int i = 0; i < writebacks[burst.ring].size(); i++)
        if (writebacks[burst.ring][i].b_cycle < 0) begin
          writebacks[burst.ring][i].b_cycle = cycle;
          writebacks[burst.ring][i].resp = burst.resp;
          break;
        end
        return;
      end
      if (burst.resp != RespOkay) return;
      for (int beat = 0; beat < burst.beats; beat++) begin
        int unsigned line = int'(burst.addr - base[burst.ring]) + 64 * beat;
        for (int i = 0; i < BeatBytes; i++) begin
          if (!burst.strb[beat][i]) continue;
          state[burst.ring][line+i] = Acked;
          ack_cycle[burst.ring][(line+i)/8] = cycle;
        end
      end
    endfunction

    // responses in order within an ID and in any order across IDs
    function automatic void pick_response(input longint cycle, inout hfh_axi_rsp_t next);
      int ready[$];
      for (int id = 0; id < MaxIds; id++)
      if (responses[id].size() > 0 && responses[id][0].due <= cycle + 1) ready.push_back(id);
      if (ready.size() == 0) return;
      next.b_valid = 1;
      next.b.id = AxiIdW'(ready[$urandom_range(ready.size()-1)]);
      next.b.resp = responses[next.b.id][0].resp;
    endfunction

    function automatic logic [63:0] word_at(input int ring, input int unsigned offset);
      logic [63:0] value;
      for (int i = 0; i < 8; i++) value[8*i+:8] = image[ring][offset+i];
      return value;
    endfunction

    // host side: the newest writeback with its response, read after the consumer delay
    function automatic void consume(input int ring, input longint cycle);
      int latest = -1;
      if (!configured[ring] || consumer_stopped[ring]) return;
      for (int i = writebacks_read[ring]; i < writebacks[ring].size(); i++)
      if (writebacks[ring][i].b_cycle >= 0) latest = i;
      else break;
      if (latest < 0) return;
      if (consume_at[ring] < 0) consume_at[ring] = cycle + consumer_delay;
      if (cycle < consume_at[ring]) return;
      consume_at[ring] = -1;
      for (int i = writebacks_read[ring]; i <= latest; i++) read_writeback(ring, i, cycle);
      writebacks_read[ring] = latest + 1;
    endfunction

    function automatic void read_writeback(input int ring, input int index, input longint cycle);
      writeback_t wb = writebacks[ring][index];
      int guard = 0;
      if (wb.resp != RespOkay) return;
      if (!wb.has_data) fail($sformatf("ring %0d writeback response before its data", ring));
      if (wb.count != publish_count[ring] + 1)
        fail($sformatf("ring %0d writeback count %0d after %0d", ring, wb.count, publish_count[ring]
             ));
      publish_count[ring] = wb.count;
      if (wb.pointer >= size[ring] || wb.pointer[2:0] != 0)
        fail($sformatf("ring %0d publishes pointer %0d", ring, wb.pointer));
      while (read_pointer[ring] != wb.pointer) begin
        int unsigned offset = read_pointer[ring];
        logic [63:0] header;
        check_published(ring, offset, 8, wb.aw_cycle);
        header = word_at(ring, offset);
        if (header == MarkerWord) read_marker(ring, offset, wb.aw_cycle);
        else read_record(ring, offset, header, wb.aw_cycle);
        guard++;
        if (guard > int'(size[ring] / 8))
          fail($sformatf("ring %0d pointer %0d is not on a record boundary", ring, wb.pointer));
      end
      published[ring]   = wb.pointer;
      pointer_due[ring] = 1;
    endfunction

    // a published byte has been written and its response came before the writeback's AW
    function automatic void check_published(input int ring, input int unsigned offset,
                                            input int bytes, input longint writeback_aw);
      for (int unsigned i = offset; i < offset + bytes; i++) begin
        if (state[ring][i] != Acked)
          fail($sformatf(
               "ring %0d publish (AW at cycle %0d) covers byte %0d %s",
               ring,
               writeback_aw,
               i,
               state[ring][i] == Written ? "whose burst has no response" : "never written"
               ));
        if (ack_cycle[ring][i/8] >= writeback_aw)
          fail($sformatf(
               "ring %0d writeback AW at cycle %0d before the response of byte %0d at %0d",
               ring,
               writeback_aw,
               i,
               ack_cycle[ring][i/8]
               ));
      end
    endfunction

    function automatic void check_fit(input int ring, input int unsigned offset, input int bytes,
                                      input string what);
      int unsigned read = pointer_at_write[ring][offset/8];
      int unsigned used = (offset - read) & (size[ring] - 1);
      if (longint'(used) + longint'(bytes) > longint'(size[ring]) - 64)
        fail($sformatf(
             "ring %0d %s of %0d bytes at %0d written with the read pointer at %0d",
             ring,
             what,
             bytes,
             offset,
             read
             ));
    endfunction

    function automatic void read_marker(input int ring, input int unsigned offset,
                                        input longint writeback_aw);
      if (offset == 0) fail($sformatf("ring %0d wrap marker at offset 0", ring));
      check_fit(ring, offset, int'(size[ring] - offset), "wrap marker");
      for (int unsigned i = offset + 8; i < size[ring]; i++)
      if (state[ring][i] != Free)
        fail($sformatf("ring %0d byte %0d after the wrap marker was written", ring, i));
      for (int unsigned i = offset; i < offset + 8; i++) state[ring][i] = Free;
      after_marker[ring]  = 1;
      marker_offset[ring] = int'(offset);
      markers_read[ring]++;
      read_pointer[ring] = 0;
    endfunction

    function automatic void read_record(input int ring, input int unsigned offset,
                                        input logic [63:0] header, input longint writeback_aw);
      int length = int'(header[15:0]);
      int bytes = (length + 7) & ~7;
      int status;
      if (length < RecordHeaderBytes || header[19:16] == 4'h0 || header[19:16] == 4'hf)
        fail($sformatf("ring %0d record at %0d has length word %h", ring, offset, header));
      if (offset + bytes > size[ring])
        fail($sformatf(
             "ring %0d record of %0d bytes at %0d crosses the ring end", ring, bytes, offset));
      if (after_marker[ring] && offset == 0 && marker_offset[ring] + bytes <= int'(size[ring]))
        fail($sformatf(
             "ring %0d wrap marker at %0d before a record of %0d bytes that fitted",
             ring,
             marker_offset[ring],
             bytes
             ));
      after_marker[ring] = 0;
      check_published(ring, offset, bytes, writeback_aw);
      check_fit(ring, offset, bytes, "record");
      for (int i = length; i < bytes; i++)
      if (image[ring][offset+i] != 0)
        fail($sformatf("ring %0d record at %0d has padding byte %0d set", ring, offset, i));
      if (tap != null) begin
        logic [63:0] words[$];
        for (int w = 0; w < bytes / 8; w++) words.push_back(word_at(ring, offset + 8 * w));
        tap.record(ring, offset, aw_word_cycle[ring][offset/8], words);
      end
      // a test with its own checker keeps the records from the reference model, which holds
      // data rings only
      if (tap == null && ring != RequestRing) begin
        hfh_top_record_begin(ring, offset, aw_word_cycle[ring][offset/8], time_of(
                             aw_word_cycle[ring][offset/8]));
        for (int w = 0; w < bytes / 8; w++) hfh_top_record_word(word_at(ring, offset + 8 * w));
        status = hfh_top_record_end();
        if (status != 0)
          fail($sformatf("ring %0d record at %0d names channel %0d", ring, offset, header[39:32]));
      end
      for (int unsigned i = offset; i < offset + bytes; i++) state[ring][i] = Free;
      records_read[ring]++;
      record_bytes_read[ring] += bytes;
      if (offset + bytes == size[ring]) exact_ends[ring]++;
      read_pointer[ring] = (offset + bytes) & (size[ring] - 1);
    endfunction
  endclass

endpackage
