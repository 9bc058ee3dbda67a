package hfh_tb_host_pkg;
  import hfh_pkg::*;
  import hfh_ref_ring_pkg::*;

  localparam int HostRings = 17;
  localparam int MaxIds = 32;
  localparam int SlotLimit = 256;
  localparam int BeatLimit = 512;
  localparam logic [63:0] MarkerWord = 64'h0000_0000_000f_0008;

  // byte states in a ring image
  localparam byte unsigned Free = 0;
  localparam byte unsigned Written = 1;
  localparam byte unsigned Acked = 2;

  // how a consumer returns the space of the records it read
  typedef enum int {
    ConsumeAtOnce,
    ConsumeSlowly,
    ConsumeNever
  } consume_e;

  typedef enum int {
    CheckRingModel,
    CheckStore,
    CheckNext
  } check_mode_e;

  typedef struct {
    int serial;
    int id;
    int ring;
    bit writeback;
    logic [63:0] addr;
    int beats;
    int beats_seen;
    int start_cycle;
    int aw_cycle;
    int done_cycle;
    int due;
    logic [1:0] resp;
    logic [BeatW-1:0] data[4];
    logic [BeatBytes-1:0] strb[4];
    int epoch;
  } burst_t;

  typedef struct {
    int start_cycle;
    int aw_cycle;
    int w_cycle;
    int b_cycle;
    logic [31:0] pointer;
    logic [31:0] count;
    logic [1:0] resp;
  } writeback_t;

  // a record or marker as the host found it
  typedef struct {
    bit marker;
    int start;
    longint unsigned end_abs;
    int bytes;
    bit urgent;
    int channel;
    int kind;
    int epoch;
    int index;
    int flags;
    longint position;
    longint tag;
  } found_t;

  class host_memory;
    // timing of the slave
    int latency = 320;
    int jitter = 0;
    int aw_ready_percent = 100;
    int w_ready_percent = 100;
    int early_w_limit = 8;
    int accept_limit = 0;
    int burst_limit = SlotLimit;
    int beat_limit = BeatLimit;
    check_mode_e mode = CheckRingModel;

    // rings
    logic [63:0] base[HostRings];
    int size_log2[HostRings];
    int unsigned size[HostRings];
    logic [63:0] writeback_addr[HostRings];
    bit configured[HostRings];
    int epoch[HostRings];
    byte unsigned image[HostRings][];
    byte unsigned visible[HostRings][];
    byte unsigned state[HostRings][];
    int unsigned ack_cycle[HostRings][];
    int unsigned aw_word_cycle[HostRings][];
    logic [31:0] pointer_at_write[HostRings][];
    int lane_of_channel[64];

    // host read side
    logic [31:0] read_pointer[HostRings];
    longint unsigned read_abs[HostRings];
    logic [31:0] published[HostRings];
    longint unsigned published_abs[HostRings];
    writeback_t writebacks[HostRings][$];
    int writebacks_seen[HostRings];
    found_t found[HostRings][$];
    longint records_read[HostRings];
    longint record_bytes_read[HostRings];
    longint messages_read[HostRings];
    longint delivery_gaps_read[HostRings];
    logic [31:0] host_pointer[HostRings];
    bit keep_found = 1;
    bit first_step = 1;
    string late_failure = "";
    int fail_data[HostRings];
    int fail_writeback[HostRings];
    int error_cycle[HostRings];
    int writeback_ack[HostRings];

    // AXI state
    burst_t aw_queue[$];
    hfh_axi_w_t w_queue[$];
    burst_t responses[MaxIds][$];
    int outstanding_bursts;
    int outstanding_beats;
    int ring_outstanding[HostRings];
    int max_bursts;
    int max_beats;
    int serial;
    hfh_axi_rsp_t rsp;
    hfh_axi_rsp_t last_rsp;
    hfh_axi_req_t last_req;
    bit last_valid;
    longint data_bytes;
    longint ring_data_bytes[HostRings];
    longint bursts_issued;
    longint beats_issued;
    longint writeback_count;
    longint error_count;
    int last_aw_cycle[HostRings];
    int aw_start;
    int accepted_ring;
    int accepted_start;
    bit accepted_writeback;
    int accepted_serial;

    function new();
      for (int r = 0; r < HostRings; r++) begin
        configured[r] = 0;
        epoch[r] = 0;
        fail_data[r] = 0;
        fail_writeback[r] = 0;
        error_cycle[r] = -1;
        ring_data_bytes[r] = 0;
      end
      foreach (lane_of_channel[c]) lane_of_channel[c] = c % 2;
      reset();
    endfunction

    function automatic void fail(input string message);
      $display("TEST FAILED: host memory: %s", message);
      $fatal(1);
    endfunction

    // the block reset is the slave's ARESETn as well
    function automatic void reset();
      aw_queue.delete();
      w_queue.delete();
      for (int i = 0; i < MaxIds; i++) responses[i].delete();
      outstanding_bursts = 0;
      outstanding_beats  = 0;
      foreach (ring_outstanding[r]) ring_outstanding[r] = 0;
      rsp = '0;
      last_valid = 0;
      first_step = 1;
      aw_start = -1;
      accepted_ring = -1;
      for (int r = 0; r < HostRings; r++) begin
        epoch[r]++;
        last_aw_cycle[r] = -1;
        if (configured[r]) clear_ring(r);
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
      visible[ring] = new[size[ring]];
      state[ring] = new[size[ring]];
      ack_cycle[ring] = new[size[ring] / 8];
      aw_word_cycle[ring] = new[size[ring] / 8];
      pointer_at_write[ring] = new[size[ring] / 8];
      clear_ring(ring);
    endfunction

    // an enable starts the ring afresh at offset 0
    function automatic void clear_ring(input int ring);
      epoch[ring]++;
      foreach (state[ring][i]) state[ring][i] = Free;
      foreach (image[ring][i]) begin
        image[ring][i]   = 8'ha5;
        visible[ring][i] = 8'ha5;
      end
      foreach (ack_cycle[ring][i]) ack_cycle[ring][i] = 0;
      read_pointer[ring] = 0;
      host_pointer[ring] = 0;
      read_abs[ring] = 0;
      published[ring] = 0;
      published_abs[ring] = 0;
      writebacks[ring].delete();
      writebacks_seen[ring] = 0;
      found[ring].delete();
      records_read[ring] = 0;
      record_bytes_read[ring] = 0;
      messages_read[ring] = 0;
      delivery_gaps_read[ring] = 0;
      error_cycle[ring] = -1;
      writeback_ack[ring] = -1;
    endfunction

    function automatic int ring_of_addr(input logic [63:0] addr);
      for (int r = 0; r < HostRings; r++)
      if (configured[r] && addr >= base[r] && addr < base[r] + 64'(size[r])) return r;
      return -1;
    endfunction

    // one clock edge: handshakes seen with the response driven in the cycle now ending
    function automatic void step(input hfh_axi_req_t req, input int cycle,
                                 input bit [31:0] random_word, output hfh_axi_rsp_t next);
      // b_ready must be high from the first cycle after rst_ni rises, and the first step samples
      // the cycle in which it rose
      if (!first_step && req.b_ready !== 1'b1 && late_failure == "")
        late_failure = $sformatf("b_ready was %b at cycle %0d, out of reset", req.b_ready, cycle);
      first_step = 0;
      check_stable(req);

      accepted_ring = -1;
      // a response and an AW in one cycle leave the count unchanged
      if (rsp.b_valid) take_response(cycle);
      if (req.aw_valid && aw_start < 0) aw_start = cycle;
      if (req.aw_valid && rsp.aw_ready) begin
        accept_aw(req.aw, cycle);
        aw_start = -1;
      end
      if (req.w_valid && rsp.w_ready) w_queue.push_back(req.w);
      match_beats(cycle);

      next = rsp;
      next.b_valid = 0;
      pick_response(cycle, next);
      // an interconnect that accepts accept_limit bursts takes a new AW in the cycle of a
      // write response that frees a place
      next.aw_ready = ($urandom_range(99) < aw_ready_percent) &&
          (accept_limit == 0 || outstanding_bursts - int'(next.b_valid) < accept_limit);
      next.w_ready = (w_queue.size() < early_w_limit + 4 * aw_queue.size()) &&
          ($urandom_range(99) < w_ready_percent);
      last_rsp = rsp;
      rsp = next;
      last_req = req;
      last_valid = 1;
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

    function automatic void accept_aw(input hfh_axi_aw_t aw, input int cycle);
      burst_t burst;
      int ring;
      logic [63:0] last_byte;

      if (aw.size != 3'd6) fail($sformatf("AW size %0d", aw.size));
      if (aw.burst != 2'd1) fail($sformatf("AW burst %0d", aw.burst));
      if (aw.len > 8'd3) fail($sformatf("AW len %0d", aw.len));
      if (aw.addr[5:0] != 0) fail($sformatf("AW address %h not 64-byte aligned", aw.addr));
      if (aw.cache != 4'b0010) fail($sformatf("AW cache %b", aw.cache));
      if (aw.prot != 3'b010) fail($sformatf("AW prot %b", aw.prot));
      if (aw.id > 5'd16) fail($sformatf("AW id %0d", aw.id));

      burst.serial = serial++;
      burst.id = aw.id;
      burst.addr = aw.addr;
      burst.beats = int'(aw.len) + 1;
      burst.beats_seen = 0;
      burst.start_cycle = aw_start;
      burst.aw_cycle = cycle;
      burst.resp = RespOkay;
      burst.writeback = 0;
      ring = ring_of_addr(aw.addr);
      if (ring >= 0) begin
        last_byte = aw.addr + 64'(64 * burst.beats - 1);
        if (last_byte[63:8] != aw.addr[63:8])
          fail($sformatf(
               "burst at %h of %0d beats crosses a 256-byte boundary", aw.addr, burst.beats));
        if (last_byte >= base[ring] + 64'(size[ring]))
          fail($sformatf("burst at %h runs past the end of ring %0d", aw.addr, ring));
        if (int'(aw.id) != ring)
          fail($sformatf("burst at %h of ring %0d carries id %0d", aw.addr, ring, aw.id));
      end else begin
        ring = int'(aw.id);
        if (!configured[ring] || aw.addr != {writeback_addr[ring][63:6], 6'd0})
          fail($sformatf(
               "AW address %h id %0d is neither in a ring nor its writeback", aw.addr, aw.id));
        if (burst.beats != 1)
          fail($sformatf("writeback of ring %0d has %0d beats", ring, burst.beats));
        burst.writeback = 1;
      end
      burst.ring  = ring;
      burst.epoch = epoch[ring];
      if (!burst.writeback && fail_data[ring] > 0) begin
        burst.resp = RespSlvErr;
        fail_data[ring]--;
      end
      if (burst.writeback && fail_writeback[ring] > 0) begin
        burst.resp = 2'b11;
        fail_writeback[ring]--;
      end
      accepted_ring = ring;
      accepted_start = burst.start_cycle;
      accepted_writeback = burst.writeback;
      accepted_serial = burst.serial;

      outstanding_bursts++;
      outstanding_beats += burst.beats;
      ring_outstanding[ring]++;
      if (outstanding_bursts > burst_limit)
        fail($sformatf("%0d bursts outstanding", outstanding_bursts));
      if (outstanding_beats > beat_limit)
        fail($sformatf("%0d beats outstanding", outstanding_beats));
      if (outstanding_bursts > max_bursts) max_bursts = outstanding_bursts;
      if (outstanding_beats > max_beats) max_beats = outstanding_beats;
      bursts_issued++;
      beats_issued += burst.beats;
      last_aw_cycle[ring] = cycle;
      if (burst.writeback) begin
        writeback_t entry;
        entry.start_cycle = burst.start_cycle;
        entry.aw_cycle = cycle;
        entry.w_cycle = -1;
        entry.b_cycle = -1;
        entry.pointer = 'x;
        entry.count = 'x;
        writebacks[ring].push_back(entry);
      end
      aw_queue.push_back(burst);
    endfunction

    // W beats follow AW order, so each beat goes to the oldest burst short of data
    function automatic void match_beats(input int cycle);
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
          burst.done_cycle = cycle;
          apply_burst(burst, cycle);
          burst.due = burst.aw_cycle + latency + (jitter > 0 ? $urandom_range(jitter) : 0);
          if (burst.due <= cycle) burst.due = cycle + 1;
          responses[burst.id].push_back(burst);
        end
      end
    endfunction

    function automatic void apply_burst(input burst_t burst, input int cycle);
      int ring = burst.ring;
      if (burst.epoch != epoch[ring]) return;
      if (burst.writeback) begin
        apply_writeback(burst, cycle);
        return;
      end
      for (int beat = 0; beat < burst.beats; beat++) begin
        int unsigned line = int'(burst.addr - base[ring]) + 64 * beat;
        for (int i = 0; i < BeatBytes; i++) begin
          int unsigned offset = line + i;
          int unsigned distance;
          if (!burst.strb[beat][i]) continue;
          if (state[ring][offset] != Free)
            fail($sformatf("ring %0d byte %0d written again before the host read it", ring, offset
                 ));
          distance = (host_pointer[ring] - offset) & (size[ring] - 1);
          if (distance == 0) distance = size[ring];
          if (distance <= 64)
            fail($sformatf(
                 "ring %0d byte %0d written %0d bytes before read pointer %0d",
                 ring,
                 offset,
                 distance,
                 host_pointer[ring]
                 ));
          state[ring][offset] = Written;
          image[ring][offset] = burst.data[beat][8*i+:8];
          aw_word_cycle[ring][offset/8] = burst.aw_cycle;
          pointer_at_write[ring][offset/8] = host_pointer[ring];
          data_bytes++;
          ring_data_bytes[ring]++;
        end
      end
    endfunction

    function automatic void apply_writeback(input burst_t burst, input int cycle);
      int ring = burst.ring;
      int offset = int'(writeback_addr[ring][5:0]);
      logic [63:0] value;
      int index;
      if (burst.strb[0] != (64'hff << offset))
        fail($sformatf("writeback of ring %0d has strobes %h", ring, burst.strb[0]));
      value = burst.data[0][8*offset+:64];
      index = -1;
      for (int i = 0; i < writebacks[ring].size(); i++)
      if (writebacks[ring][i].w_cycle < 0) begin
        index = i;
        break;
      end
      if (index < 0) fail($sformatf("writeback data of ring %0d without its AW", ring));
      writebacks[ring][index].w_cycle = cycle;
      writebacks[ring][index].pointer = value[31:0];
      writebacks[ring][index].count   = value[63:32];
      writeback_count++;
      check_coverage(ring, index);
    endfunction

    // every byte below the new pointer must have had its response before the writeback
    function automatic void check_coverage(input int ring, input int index);
      writeback_t wb = writebacks[ring][index];
      logic [31:0] offset = index > 0 ? writebacks[ring][index-1].pointer : 32'd0;
      int walked = 0;
      if (wb.pointer >= size[ring] || wb.pointer[2:0] != 0)
        fail($sformatf("ring %0d publishes pointer %0d", ring, wb.pointer));
      while (offset != wb.pointer) begin
        logic [63:0] header;
        int bytes;
        header = word_at(ring, offset, 1);
        check_acked(ring, offset, 8, wb.aw_cycle, "length word");
        if (header == MarkerWord) begin
          for (int i = offset + 8; i < size[ring]; i++)
          if (state[ring][i] != Free)
            fail($sformatf("ring %0d byte %0d after a wrap marker was written", ring, i));
          walked += size[ring] - offset;
          offset = 0;
        end else begin
          bytes = (int'(header[15:0]) + 7) & ~7;
          if (bytes < RecordHeaderBytes || offset + bytes > size[ring])
            fail($sformatf("ring %0d record at %0d has length %0d", ring, offset, header[15:0]));
          check_acked(ring, offset, bytes, wb.aw_cycle, "record");
          walked += bytes;
          offset = (offset + bytes) & (size[ring] - 1);
        end
        if (walked > size[ring])
          fail($sformatf("ring %0d pointer %0d is not on a record boundary", ring, wb.pointer));
      end
    endfunction

    function automatic void check_acked(input int ring, input int offset, input int bytes,
                                        input int aw_cycle, input string what);
      for (int i = offset; i < offset + bytes; i++) begin
        if (state[ring][i] != Acked)
          fail($sformatf(
               "ring %0d publish at cycle %0d covers %s byte %0d %s",
               ring,
               aw_cycle,
               what,
               i,
               state[ring][i] == Written ? "whose burst has no response" : "never written"
               ));
        if (int'(ack_cycle[ring][i/8]) >= aw_cycle)
          fail($sformatf(
               "ring %0d publish issued at cycle %0d before the response of byte %0d (cycle %0d)",
               ring,
               aw_cycle,
               i,
               ack_cycle[ring][i/8]
               ));
      end
    endfunction

    // the cycle of the last response among the bursts that wrote a range
    function automatic int last_ack(input int ring, input int offset, input int bytes);
      int latest = 0;
      for (int w = offset / 8; w < (offset + bytes) / 8; w++)
      if (int'(ack_cycle[ring][w]) > latest) latest = int'(ack_cycle[ring][w]);
      return latest;
    endfunction

    function automatic logic [63:0] word_at(input int ring, input int offset, input bit seen);
      logic [63:0] value;
      for (int i = 0; i < 8; i++)
      value[8*i+:8] = seen ? visible[ring][offset+i] : image[ring][offset+i];
      return value;
    endfunction

    function automatic void take_response(input int cycle);
      burst_t burst;
      int id = int'(rsp.b.id);
      burst = responses[id].pop_front();
      outstanding_bursts--;
      outstanding_beats -= burst.beats;
      ring_outstanding[burst.ring]--;
      if (burst.resp != RespOkay) begin
        error_count++;
        error_cycle[burst.ring] = cycle;
      end
      if (burst.epoch != epoch[burst.ring]) return;
      if (burst.writeback) begin
        for (int i = 0; i < writebacks[burst.ring].size(); i++)
        if (writebacks[burst.ring][i].b_cycle < 0) begin
          writebacks[burst.ring][i].b_cycle = cycle;
          writebacks[burst.ring][i].resp = burst.resp;
          if (burst.resp == RespOkay) writeback_ack[burst.ring] = cycle;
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
          visible[burst.ring][line+i] = image[burst.ring][line+i];
          ack_cycle[burst.ring][(line+i)/8] = cycle;
        end
      end
    endfunction

    // responses are in order within an ID and in any order across IDs
    function automatic void pick_response(input int cycle, inout hfh_axi_rsp_t next);
      int ready[$];
      for (int id = 0; id < MaxIds; id++)
      if (responses[id].size() > 0 && responses[id][0].due <= cycle + 1) ready.push_back(id);
      if (ready.size() == 0) return;
      next.b_valid = 1;
      next.b.id = AxiIdW'(ready[$urandom_range(ready.size()-1)]);
      next.b.resp = responses[next.b.id][0].resp;
    endfunction

    // the read pointer the block sees
    function automatic void drive_pointer(input int ring);
      host_pointer[ring] = read_pointer[ring];
    endfunction

    // host side: reads what a ring has published
    function automatic int latest_writeback(input int ring);
      int latest = -1;
      for (int i = 0; i < writebacks[ring].size(); i++)
      if (writebacks[ring][i].b_cycle >= 0 && writebacks[ring][i].resp == RespOkay) latest = i;
      return latest;
    endfunction

    function automatic bit has_news(input int ring);
      int latest = latest_writeback(ring);
      return latest >= 0 && latest >= writebacks_seen[ring];
    endfunction

    // reads records up to the last published pointer and checks them
    function automatic void consume(input int ring);
      int latest = latest_writeback(ring);
      logic [31:0] target;
      int guard = 0;
      if (latest < 0 || latest < writebacks_seen[ring]) return;
      writebacks_seen[ring] = latest + 1;
      target = writebacks[ring][latest].pointer;
      while (read_pointer[ring] != target) begin
        logic [63:0] header;
        int offset = int'(read_pointer[ring]);
        header = word_at(ring, offset, 1);
        if (header == MarkerWord) read_marker(ring, offset);
        else read_record(ring, offset, header);
        if (++guard > size[ring]) fail($sformatf("ring %0d read past pointer %0d", ring, target));
      end
      published[ring] = target;
    endfunction

    // the free-space rule with the newest read pointer the block can have used
    function automatic void check_fit(input int ring, input int offset, input int bytes,
                                      input string what);
      logic [31:0] read = pointer_at_write[ring][offset/8];
      if (hfh_ref_ring_fits(size_log2[ring], offset, read, bytes) == 0)
        fail($sformatf(
             "ring %0d %s of %0d bytes at %0d written with the read pointer at %0d",
             ring,
             what,
             bytes,
             offset,
             read
             ));
    endfunction

    function automatic void read_marker(input int ring, input int offset);
      found_t entry;
      int status;
      check_fit(ring, offset, size[ring] - offset, "wrap marker");
      for (int i = offset; i < offset + 8; i++) state[ring][i] = Free;
      for (int i = offset + 8; i < size[ring]; i++)
      if (state[ring][i] != Free)
        fail($sformatf("ring %0d byte %0d after the wrap marker was written", ring, i));
      if (mode == CheckRingModel) begin
        status = hfh_ref_ring_marker(ring, offset);
        if (status != 0)
          fail($sformatf(
               "ring %0d wrap marker at %0d not expected (%0d), writer at %0d",
               ring,
               offset,
               status,
               hfh_ref_ring_write_pointer(
                   ring
               )
               ));
      end
      read_abs[ring] += longint'(size[ring] - offset);
      read_pointer[ring] = 0;
      entry.marker = 1;
      entry.start = offset;
      entry.end_abs = read_abs[ring];
      entry.bytes = 8;
      if (keep_found) found[ring].push_back(entry);
    endfunction

    function automatic void read_record(input int ring, input int offset,
                                        input logic [63:0] header);
      int bytes;
      int channel = int'(header[39:32]);
      found_t entry;
      if (mode == CheckRingModel) begin
        int lane = ring == RequestRing ? 0 : lane_of_channel[channel%64];
        bytes = hfh_ref_ring_record(ring, lane, offset);
        if (bytes < 0)
          fail($sformatf(
               "ring %0d record at %0d (length word %h) not expected: %s, writer at %0d",
               ring,
               offset,
               header,
               bytes == -1 ? "no item queued on its lane" : bytes == -2 ?
                   "offset differs" : bytes == -3 ? "record crosses the ring end" :
                   "a wrap marker preceded a record that fitted",
               hfh_ref_ring_write_pointer(
                   ring
               )
               ));
        for (int w = 0; w < bytes / 8; w++) begin
          logic [63:0] expected = hfh_ref_ring_word(ring, w);
          logic [63:0] seen = word_at(ring, offset + 8 * w, 1);
          if (seen !== expected)
            fail($sformatf(
                 "ring %0d record at %0d word %0d: expected %h, read %h",
                 ring,
                 offset,
                 w,
                 expected,
                 seen
                 ));
        end
      end else begin
        logic [63:0] position = word_at(ring, offset + 16, 1);
        logic [63:0] position_last = word_at(ring, offset + 24, 1);
        if (mode == CheckNext) bytes = hfh_ref_store_next(ring, header, position, position_last);
        else bytes = hfh_ref_store_record(ring, header, position, position_last);
        if (bytes < 0)
          fail($sformatf(
               "ring %0d record at %0d (channel %0d position %0d kind %0d): %s",
               ring,
               offset,
               channel,
               position,
               header[19:16],
               bytes == -1 ?
                             "no such message was sent" : bytes == -2 ?
                             "position out of order without a GAP record" : bytes == -3 ?
                             "GAP record does not name the missed range" : bytes == -4 ?
                             "unexpected kind" : "part of a packet"
               ));
        for (int w = 0; w < bytes / 8; w++) begin
          logic [63:0] expected = hfh_ref_store_word(w);
          logic [63:0] seen = word_at(ring, offset + 8 * w, 1);
          // the timestamp of a GAP record made by delivery is not known here
          if (header[19:16] == KIND_GAP && header[28] && w == 1) continue;
          if (seen !== expected)
            fail($sformatf(
                 "ring %0d record at %0d word %0d: expected %h, read %h",
                 ring,
                 offset,
                 w,
                 expected,
                 seen
                 ));
        end
        if (header[19:16] == KIND_MESSAGE) begin
          messages_read[ring]++;
          entry.tag = hfh_ref_store_tag();
        end
        entry.position = longint'(position);
      end
      check_fit(ring, offset, bytes, "record");
      for (int i = offset; i < offset + bytes; i++) state[ring][i] = Free;
      read_abs[ring] += longint'(bytes);
      read_pointer[ring] = (read_pointer[ring] + 32'(bytes)) & (size[ring] - 1);
      records_read[ring]++;
      record_bytes_read[ring] += bytes;
      if (header[19:16] == KIND_GAP && header[28]) delivery_gaps_read[ring]++;
      entry.marker = 0;
      entry.start = offset;
      entry.end_abs = read_abs[ring];
      entry.bytes = bytes;
      entry.urgent = header[24];
      entry.channel = channel;
      entry.kind = int'(header[19:16]);
      entry.epoch = int'(header[47:40]);
      entry.index = int'(header[63:48]);
      entry.flags = int'(header[31:24]);
      if (keep_found) found[ring].push_back(entry);
    endfunction

  endclass

endpackage
