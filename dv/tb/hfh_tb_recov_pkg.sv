package hfh_tb_recov_pkg;
  import hfh_pkg::*;
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  // the example profile laid out like MoldUDP64, with its first sequence of 1
  localparam int FeedProfile = 2;
  localparam int FeedHeaderBytes = 20;
  localparam longint FirstSequence = 1;
  localparam int PayloadOffset = 42;
  localparam int ResponseHeaderBytes = 16;
  localparam int MaxChannels = 64;
  localparam int MaxSessions = 4;
  localparam int MaxContexts = 64;
  localparam int BeatSlots = 1024;

  localparam int LineA = 0;
  localparam int LineB = 1;
  localparam int LineR = 2;
  localparam int LineBlock = 3;

  localparam int KindMessage = 1;
  localparam int KindHeartbeat = 2;
  localparam int KindGap = 3;
  localparam int KindSession = 4;
  localparam int KindSnapBegin = 5;
  localparam int KindSnapMessage = 6;
  localparam int KindSnapEnd = 7;
  localparam int KindRequest = 8;

  localparam int RequestRetransmit = 0;
  localparam int RequestSnapshot = 1;
  localparam int RequestContinue = 2;

  localparam int FlagLast = 1;
  localparam int FlagSnapBegin = 2;
  localparam int FlagSnapEnd = 4;

  // bounds of a request's credit (interface specification, Request ring)
  localparam int CreditFloor = 576;
  localparam int SnapshotCreditFloor = 2064;
  localparam int CreditCeiling = 5376;

  function automatic longint history_key(input int channel, input int session,
                                         input longint position);
    return (longint'(channel) << 56) | (longint'(session) << 48) | (position & 48'hffff_ffff_ffff);
  endfunction

  // the recovery counters of the global block, and a channel's counters
  typedef struct {
    logic [31:0] requests;
    logic [31:0] timeouts;
    logic [31:0] responses;
    logic [31:0] format;
    logic [31:0] context_id;
    logic [31:0] generation;
    logic [31:0] session;
    logic [31:0] credit;
  } recovery_counts_t;

  typedef struct {
    logic [31:0] messages;
    logic [31:0] dup_a;
    logic [31:0] dup_b;
    logic [31:0] dup_r;
    logic [31:0] stale;
    logic [31:0] refused;
    logic [31:0] gaps;
    logic [31:0] recovered;
    logic [31:0] lost;
    logic [31:0] line_down;
  } channel_counts_t;

  // one copy of a message as it was sent on a line
  typedef struct {
    int line;
    int frame;
    int index;
    bit first;
    bit last;
    int next;
  } copy_t;

  // a request record as read from ring 16
  typedef struct {
    int channel;
    int epoch;
    longint first;
    longint last;
    int context_id;
    int generation;
    int kind;
    int credit;
    int session;
    longint made;
    longint read_cycle;
  } request_t;

  // the publisher: sessions, message lengths and every copy sent, by channel and position
  class hfh_tb_feed;
    longint session_low[MaxChannels][MaxSessions];
    int session_high[MaxChannels][MaxSessions];
    int sessions[MaxChannels];
    int current[MaxChannels];
    int ref_frame[longint];
    int ref_start[longint];
    int copy_head[longint];
    copy_t copies[$];
    longint sof_time[int];
    longint second_time[int];
    longint beat_cycle[longint];
    longint published[MaxChannels];

    function new();
      for (int c = 0; c < MaxChannels; c++) begin
        sessions[c]  = 0;
        current[c]   = -1;
        published[c] = 0;
      end
    endfunction

    function automatic int open_session(input int channel, input longint low, input int high);
      int index = sessions[channel];
      if (index >= MaxSessions) fail($sformatf("channel %0d has too many sessions", channel));
      session_low[channel][index]  = low;
      session_high[channel][index] = high;
      sessions[channel]++;
      current[channel] = index;
      return index;
    endfunction

    function automatic int session_of(input int channel, input logic [63:0] low,
                                      input logic [15:0] high);
      for (int s = 0; s < sessions[channel]; s++)
      if (session_low[channel][s] == low && session_high[channel][s][15:0] == high) return s;
      return -1;
    endfunction

    // the same lengths on every line and in every answer
    function automatic int length_at(input int channel, input longint position);
      longint mix = (position * 40503 + longint'(channel) * 977) & 32'h7fff_ffff;
      if (mix % 11 == 0) return 100 + int'(mix % 201);
      return 24 + int'((mix / 11) % 41);
    endfunction

    // builds a packet of count messages from first, or a heartbeat at first with count 0
    function automatic int build(input int channel, input int session, input int line,
                                 input longint first, input int count, input int port,
                                 input int unsigned address, input int udp_port);
      int frame;
      int start = FeedHeaderBytes;
      hfh_top_session(channel, session_low[channel][session], session_high[channel][session]);
      hfh_top_build_begin(port, channel, line, FeedProfile, first);
      for (int i = 0; i < count; i++)
      if (hfh_top_build_message(length_at(channel, first + i)) == 0)
        fail($sformatf("channel %0d position %0d does not fit the profile", channel, first + i));
      frame = hfh_top_build_end(address, udp_port, 0);
      for (int i = 0; i < count; i++) begin
        longint key = history_key(channel, session, first + i);
        copy_t  entry;
        if (!ref_frame.exists(key)) begin
          ref_frame[key] = frame;
          ref_start[key] = PayloadOffset + start;
        end
        entry.line  = line;
        entry.frame = frame;
        entry.index = i;
        entry.first = i == 0;
        entry.last  = i == count - 1;
        entry.next  = copy_head.exists(key) ? copy_head[key] : -1;
        copies.push_back(entry);
        copy_head[key] = copies.size() - 1;
        start += length_at(channel, first + i);
      end
      if (session == current[channel] && first + count > published[channel])
        published[channel] = first + count;
      return frame;
    endfunction

    function automatic byte unsigned frame_byte(input int frame, input int offset);
      logic [63:0] word = hfh_top_frame_word(frame, offset / 8);
      return word[8*(offset%8)+:8];
    endfunction

    function automatic byte unsigned message_byte(input int channel, input int session,
                                                  input longint position, input int offset);
      longint key = history_key(channel, session, position);
      return frame_byte(ref_frame[key], ref_start[key] + offset);
    endfunction

    function automatic bit known(input int channel, input int session, input longint position);
      return ref_frame.exists(history_key(channel, session, position));
    endfunction

    // a copy that could have made a record: its line, place in the packet and start of frame
    function automatic int find_copy(input int channel, input int session, input longint position,
                                     input int line, input int index, input bit first,
                                     input bit last, input longint sof, input bit any_time = 0);
      longint key = history_key(channel, session, position);
      int at = copy_head.exists(key) ? copy_head[key] : -1;
      while (at >= 0) begin
        copy_t entry = copies[at];
        if (entry.line == line && entry.index == index && entry.first == first &&
            entry.last == last && sof_time.exists(
                entry.frame
            ) && (any_time || sof_time[entry.frame] == sof))
          return at;
        at = entry.next;
      end
      return -1;
    endfunction

    function automatic string describe_copies(input int channel, input int session,
                                              input longint position);
      longint key = history_key(channel, session, position);
      int at = copy_head.exists(key) ? copy_head[key] : -1;
      string text = "";
      while (at >= 0) begin
        copy_t entry = copies[at];
        text = {
          text,
          $sformatf(
              " (line %0d index %0d first %0d last %0d time %0d)",
              entry.line,
              entry.index,
              entry.first,
              entry.last,
              sof_time.exists(
                  entry.frame
              ) ? sof_time[entry.frame] : -1
          )
        };
        at = entry.next;
      end
      return text;
    endfunction

    function automatic void beat_taken(input int frame, input int beat, input longint cycle);
      if (frame < 0) return;
      if (beat == 0) sof_time[frame] = time_of(cycle);
      if (beat == 1) second_time[frame] = time_of(cycle);
      beat_cycle[longint'(frame)*BeatSlots+beat] = cycle;
    endfunction

    // the cycle the beat holding a message's last byte was accepted
    function automatic longint arrival(input int frame, input int channel, input int session,
                                       input longint position);
      longint key = history_key(channel, session, position);
      int end_byte = -1;
      int at = copy_head[key];
      while (at >= 0) begin
        if (copies[at].frame == frame) begin
          int start = FeedHeaderBytes;
          longint first = position - copies[at].index;
          for (int i = 0; i <= copies[at].index; i++) start += length_at(channel, first + i);
          end_byte = PayloadOffset + start - 1;
          break;
        end
        at = copies[at].next;
      end
      if (end_byte < 0 || !beat_cycle.exists(longint'(frame) * BeatSlots + end_byte / 16))
        return -1;
      return beat_cycle[longint'(frame)*BeatSlots+end_byte/16];
    endfunction
  endclass

  // a response frame on its way, the 16-byte header and one packet
  class hfh_tb_response;
    longint due;
    int frame;
    int request;
    int messages;
    bit error = 0;
    byte unsigned bytes[$];
  endclass

  // the retransmission server: answers request records on the recovery stream
  class hfh_tb_recov_server extends hfh_tb_stream_source;
    hfh_tb_feed feed;
    request_t requests[$];
    int generation[MaxContexts];
    bit hold = 0;
    int delay_min = 200;
    int delay_max = 800;
    int drop_percent = 0;
    int late_percent = 0;
    int late_cycles = 0;
    int duplicate_percent = 0;
    int extend_below = 0;
    int extend_above = 0;
    int messages_per_frame = 12;
    int answer_limit = 0;
    int snapshot_extra = 0;
    bit cut_snapshot = 0;
    // the reference model also takes the response frames
    bit model = 0;
    hfh_tb_response queue[$];
    hfh_tb_response active;
    bit busy = 0;
    int beat;
    hfh_axis_t driven = '0;
    longint frames_sent = 0;
    longint answers = 0;
    longint dropped = 0;
    longint late = 0;
    longint duplicated = 0;
    longint answers_ended = 0;
    int most_outstanding = 0;
    longint channel_requests[MaxChannels];
    longint snapshot_requests[MaxChannels];
    longint snapshot_of[MaxChannels];
    longint messages_sent[MaxChannels];
    int last_answer[$];
    string fate[int];

    function new(input hfh_tb_feed feed_model);
      feed = feed_model;
      for (int c = 0; c < MaxContexts; c++) generation[c] = 0;
      for (int c = 0; c < MaxChannels; c++) begin
        channel_requests[c] = 0;
        snapshot_requests[c] = 0;
        snapshot_of[c] = 0;
        messages_sent[c] = 0;
      end
    endfunction

    // the block discards the first frame after reset, so one frame of zeros goes first
    function automatic void flush(input longint cycle);
      hfh_tb_response junk = new();
      junk.due = cycle;
      junk.frame = -1;
      junk.request = -1;
      junk.messages = 0;
      for (int i = 0; i < 16; i++) junk.bytes.push_back(8'h00);
      queue.push_front(junk);
    endfunction

    function automatic void reset_contexts();
      for (int c = 0; c < MaxContexts; c++) generation[c] = 0;
    endfunction

    // a request record read from ring 16, checked against the interface specification
    function automatic void take(input logic [63:0] words[$], input longint cycle);
      request_t request;
      logic [63:0] header = words[0];
      logic [63:0] info;
      int index;
      if (words.size() != 7)
        fail($sformatf("request record of %0d words at cycle %0d", words.size(), cycle));
      if (header[15:0] != 16'd56 || header[19:16] != 4'(KindRequest) ||
          header[23:20] != 4'(LineBlock) || header[31:24] != 8'h01 || header[63:48] != 16'd0)
        fail($sformatf("request record length word %h at cycle %0d", header, cycle));
      info = words[4];
      request.channel = int'(header[39:32]);
      request.epoch = int'(header[47:40]);
      request.made = longint'(words[1]);
      request.first = longint'(words[2]);
      request.last = longint'(words[3]);
      request.context_id = int'(info[7:0]);
      request.generation = int'(info[15:8]);
      request.kind = int'(info[23:16]);
      request.credit = int'(info[63:32]);
      request.read_cycle = cycle;
      request.session = feed.session_of(request.channel, words[5], words[6][15:0]);
      if (request.channel >= MaxChannels)
        fail($sformatf("request record names channel %0d", request.channel));
      if (info[31:24] != 0 || words[6][63:16] != 0)
        fail($sformatf("request record of channel %0d has nonzero reserved bytes", request.channel
             ));
      if (request.context_id >= MaxContexts)
        fail($sformatf("request record names context %0d", request.context_id));
      if (request.kind > RequestContinue)
        fail($sformatf("request record of kind %0d", request.kind));
      if (request.session < 0)
        fail($sformatf(
             "request of channel %0d names session %h%h", request.channel, words[6][15:0], words[5]
             ));
      if (request.last < request.first)
        fail($sformatf(
             "request of channel %0d names [%0d, %0d]", request.channel, request.first, request.last
             ));
      if (request.credit < (request.kind == RequestRetransmit ? CreditFloor : SnapshotCreditFloor) ||
          request.credit > CreditCeiling)
        fail($sformatf("request of channel %0d with credit %0d", request.channel, request.credit));
      if (request.generation != ((generation[request.context_id] + 1) & 255))
        fail($sformatf(
             "context %0d request with generation %0d after %0d",
             request.context_id,
             request.generation,
             generation[request.context_id]
             ));
      generation[request.context_id] = request.generation;
      requests.push_back(request);
      index = requests.size() - 1;
      channel_requests[request.channel]++;
      if (request.kind != RequestRetransmit) snapshot_requests[request.channel]++;
      if (requests.size() - answers_ended - dropped > most_outstanding)
        most_outstanding = int'(requests.size() - answers_ended - dropped);
      if (!hold) answer_random(index, cycle);
    endfunction

    function automatic void answer_random(input int index, input longint cycle);
      longint due = cycle + longint'($urandom_range(delay_max, delay_min));
      longint again;
      if ($urandom_range(99) < drop_percent) begin
        dropped++;
        fate[index] = "dropped";
        return;
      end
      if ($urandom_range(99) < late_percent) begin
        due += late_cycles;
        late++;
      end
      fate[index] = $sformatf("due at %0d", due);
      answer(index, due, extend_below, extend_above);
      if ($urandom_range(99) < duplicate_percent) begin
        again = due + longint'($urandom_range(2000));
        answer(index, again, extend_below, extend_above);
        duplicated++;
        fate[index] = $sformatf("due at %0d and again at %0d", due, again);
      end
    endfunction

    function automatic void show_requests(input int channel);
      foreach (requests[i])
      if (requests[i].channel == channel)
        $display(
            "request %0d read at %0d: [%0d, %0d] kind %0d context %0d generation %0d credit %0d, %s",
            i,
            requests[i].read_cycle,
            requests[i].first,
            requests[i].last,
            requests[i].kind,
            requests[i].context_id,
            requests[i].generation,
            requests[i].credit,
            fate.exists(
                i
            ) ? fate[i] : "answered by the test"
        );
    endfunction

    // queues the frames that answer a request; below and above widen a retransmission
    function automatic void answer(input int index, input longint due, input int below = 0,
                                   input int above = 0);
      request_t request = requests[index];
      int used = 0;
      longint position;
      longint stop;
      bit snapshot = request.kind != RequestRetransmit;
      longint snap_sequence;
      int frames = 0;
      int answered_messages = 0;
      hfh_tb_response pending[$];
      answers++;
      if (request.kind == RequestSnapshot)
        snapshot_of[request.channel] = request.last + longint'(snapshot_extra);
      snap_sequence = snapshot_of[request.channel];
      position = request.first - below;
      if (position < FirstSequence) position = FirstSequence;
      stop = snapshot ? snap_sequence : request.last + above;
      while (position <= stop) begin
        int count = 0;
        int packet_bytes = FeedHeaderBytes;
        hfh_tb_response frame;
        while (count < messages_per_frame && (answer_limit == 0 || answered_messages + count <
                                              answer_limit) && position + count <= stop && feed.known(
            request.channel, request.session, position + count
        )) begin
          int length = feed.length_at(request.channel, position + count);
          if (used + ResponseHeaderBytes + packet_bytes + length > request.credit) break;
          packet_bytes += length;
          count++;
        end
        if (count == 0) break;
        frame = make_frame(
            request,
            position,
            count,
            request.kind == RequestSnapshot && frames == 0,
            0,
            snap_sequence
        );
        frame.due = due;
        frame.request = index;
        frame.messages = count;
        used += frame.bytes.size();
        messages_sent[request.channel] += count;
        answered_messages += count;
        pending.push_back(frame);
        position += count;
        frames++;
      end
      if (pending.size() == 0) return;
      if (snapshot && cut_snapshot && pending.size() > 1) begin
        hfh_tb_response cut = pending.pop_back();
        messages_sent[request.channel] -= cut.messages;
      end else if (snapshot) pending[$].bytes[3] = pending[$].bytes[3] | 8'(FlagSnapEnd);
      last_answer.delete();
      foreach (pending[i]) last_answer.push_back(pending[i].messages);
      pending[$].bytes[3] = pending[$].bytes[3] | 8'(FlagLast);
      foreach (pending[i]) insert(pending[i]);
    endfunction

    // a heartbeat at the first requested position, alone in a frame flagged LAST
    function automatic void answer_empty(input int index, input longint due);
      hfh_tb_response frame = make_frame(requests[index], requests[index].first, 0, 0, 1, 0);
      answers++;
      frame.due = due;
      frame.request = index;
      frame.messages = 0;
      fate[index] = $sformatf("empty answer due at %0d", due);
      insert(frame);
    endfunction

    function automatic hfh_tb_response make_frame(input request_t request, input longint first,
                                                  input int count, input bit snap_begin,
                                                  input bit last, input longint snap_sequence);
      hfh_tb_response frame = new();
      int source;
      int length = FeedHeaderBytes;
      logic [63:0] q = request.kind != RequestRetransmit ? snap_sequence : 64'd0;
      source =
          feed.build(request.channel, request.session, LineR, first, count, 0, 32'hef00_0000, 1);
      for (int i = 0; i < count; i++) length += feed.length_at(request.channel, first + i);
      frame.frame = source;
      frame.bytes.push_back(8'ha1);
      frame.bytes.push_back(8'(request.context_id));
      frame.bytes.push_back(8'(request.generation));
      frame.bytes.push_back(8'((last ? FlagLast : 0) | (snap_begin ? FlagSnapBegin : 0)));
      frame.bytes.push_back(8'(length));
      frame.bytes.push_back(8'(length >> 8));
      frame.bytes.push_back(8'h00);
      frame.bytes.push_back(8'h00);
      for (int i = 0; i < 8; i++) frame.bytes.push_back(q[8*i+:8]);
      for (int i = 0; i < length; i++)
      frame.bytes.push_back(feed.frame_byte(source, PayloadOffset + i));
      return frame;
    endfunction

    // a packet built on the feed's profile, sent as a response frame to a request
    function automatic hfh_tb_response wrap(input int index, input int source, input bit last,
                                            input longint due);
      hfh_tb_response frame = new();
      int length = hfh_top_frame_length(source) - PayloadOffset;
      frame.frame = source;
      frame.due = due;
      frame.request = index;
      frame.messages = hfh_top_frame_messages(source);
      frame.bytes.push_back(8'ha1);
      frame.bytes.push_back(8'(requests[index].context_id));
      frame.bytes.push_back(8'(requests[index].generation));
      frame.bytes.push_back(8'(last ? FlagLast : 0));
      frame.bytes.push_back(8'(length));
      frame.bytes.push_back(8'(length >> 8));
      for (int i = 0; i < 10; i++) frame.bytes.push_back(8'h00);
      for (int i = 0; i < length; i++)
      frame.bytes.push_back(feed.frame_byte(source, PayloadOffset + i));
      return frame;
    endfunction

    // frames leave in order of their due cycle, and the frames of one answer stay together
    function automatic void insert(input hfh_tb_response frame);
      int at = queue.size();
      while (at > 0 && queue[at-1].due > frame.due) at--;
      queue.insert(at, frame);
    endfunction

    function automatic void step(input bit tready, input longint cycle, output hfh_axis_t next);
      if (driven.tvalid && tready) begin
        if (active.frame >= 0) feed.beat_taken(active.frame, beat, cycle);
        if (model && active.frame >= 0)
          hfh_top_frame_beat(active.frame, beat, cycle, time_of(cycle));
        if (driven.tlast) begin
          if (model && active.frame >= 0)
            void'(hfh_top_recovery_end(active.frame, active.bytes.size() - 16, int'(active.error)));
          busy = 0;
          frames_sent++;
          if (active.request >= 0 && (active.bytes[3] & FlagLast) != 0) answers_ended++;
        end else begin
          beat++;
        end
      end
      if (driven.tvalid && !tready) begin
        next = driven;
        return;
      end
      if (!busy && queue.size() > 0 && queue[0].due <= cycle + 1) begin
        active = queue.pop_front();
        busy   = 1;
        beat   = 0;
      end
      next = '0;
      if (busy) begin
        int total = active.bytes.size();
        int rest = total - 16 * beat;
        next.tvalid = 1;
        for (int i = 0; i < 16; i++)
        next.tdata[8*i+:8] = 16 * beat + i < total ? active.bytes[16*beat+i] : 8'h00;
        next.tlast = rest <= 16;
        next.tkeep = next.tlast ? StreamBytes'((32'd1 << rest) - 1) : '1;
        next.tuser = next.tlast && active.error;
      end
      driven = next;
    endfunction

    function automatic bit idle();
      return !busy && queue.size() == 0;
    endfunction
  endclass

  // a data record as the host read it
  typedef struct {
    int ring;
    int channel;
    int kind;
    int line;
    int index;
    bit first;
    bit last;
    longint stamp;
    longint position;
    longint last_position;
  } seen_record_t;

  // Data records go to the reference model and are kept for a test's own checks, and request
  // records go to the server.
  class hfh_tb_model_tap extends hfh_tb_record_tap;
    hfh_tb_recov_server server;
    longint cycle = 0;
    seen_record_t seen[$];

    function new(input hfh_tb_recov_server server_model);
      server = server_model;
    endfunction

    function void record(input int ring, input int unsigned offset, input longint aw_cycle,
                         input logic [63:0] words[$]);
      logic [63:0] header = words[0];
      seen_record_t entry;
      if (ring == RequestRing) begin
        server.take(words, cycle);
        return;
      end
      hfh_top_record_begin(ring, offset, aw_cycle, time_of(aw_cycle));
      foreach (words[w]) hfh_top_record_word(words[w]);
      if (hfh_top_record_end() != 0)
        fail($sformatf("ring %0d record at %0d names channel %0d", ring, offset, header[39:32]));
      entry.ring = ring;
      entry.channel = int'(header[39:32]);
      entry.kind = int'(header[19:16]);
      entry.line = int'(header[23:20]);
      entry.index = int'(header[63:48]);
      entry.first = header[25];
      entry.last = header[26];
      entry.stamp = longint'(words[1]);
      entry.position = longint'(words[2]);
      entry.last_position = entry.kind == KindGap ? longint'(words[3]) : entry.position;
      seen.push_back(entry);
    endfunction
  endclass

  // what the host reads: request records go to the server, data records are checked against
  // the publisher's history
  class hfh_tb_recov_checker extends hfh_tb_record_tap;
    hfh_tb_feed feed;
    hfh_tb_recov_server server;
    longint cycle = 0;
    bit watched[HostRings][MaxChannels];
    bit gaps_allowed[MaxChannels];
    bit measured[HostRings][MaxChannels];
    int urgent_kinds[HostRings][MaxChannels];
    bit synced[HostRings][MaxChannels];
    int epoch[HostRings][MaxChannels];
    int session[HostRings][MaxChannels];
    longint next_position[HostRings][MaxChannels];
    bit in_snapshot[HostRings][MaxChannels];
    longint snapshot_sequence[HostRings][MaxChannels];
    longint messages[HostRings][MaxChannels];
    longint recovered[HostRings][MaxChannels];
    longint session_records[HostRings][MaxChannels];
    longint gap_records[HostRings][MaxChannels];
    longint drop_records[HostRings][MaxChannels];
    longint snapshot_messages[HostRings][MaxChannels];
    longint snapshot_ends[HostRings][MaxChannels];
    longint gap_first[$];
    longint gap_last[$];
    int gap_channel[$];
    int gap_ring[$];
    longint latency[$];
    longint records = 0;
    longint time_mismatches = 0;
    string first_time_mismatch;

    function new(input hfh_tb_feed feed_model, input hfh_tb_recov_server server_model);
      feed   = feed_model;
      server = server_model;
      for (int r = 0; r < HostRings; r++)
        for (int c = 0; c < MaxChannels; c++) begin
          watched[r][c] = 0;
          measured[r][c] = 0;
          urgent_kinds[r][c] = 0;
        end
      for (int c = 0; c < MaxChannels; c++) gaps_allowed[c] = 0;
      restart();
    endfunction

    // the block was reset: every channel starts unsynchronized again
    function automatic void restart();
      for (int r = 0; r < HostRings; r++)
      for (int c = 0; c < MaxChannels; c++) begin
        synced[r][c] = 0;
        epoch[r][c] = 0;
        session[r][c] = -1;
        next_position[r][c] = 0;
        in_snapshot[r][c] = 0;
        messages[r][c] = 0;
        recovered[r][c] = 0;
        session_records[r][c] = 0;
        gap_records[r][c] = 0;
        drop_records[r][c] = 0;
        snapshot_messages[r][c] = 0;
        snapshot_ends[r][c] = 0;
      end
      latency.delete();
    endfunction

    function automatic void watch(input int ring, input int channel, input int urgent,
                                  input bit measure = 0);
      watched[ring][channel] = 1;
      urgent_kinds[ring][channel] = urgent;
      measured[ring][channel] = measure;
    endfunction

    function automatic void record(input int ring, input int unsigned offset,
                                   input longint aw_cycle, input logic [63:0] words[$]);
      logic [63:0] header = words[0];
      int length = int'(header[15:0]);
      int kind = int'(header[19:16]);
      int line = int'(header[23:20]);
      logic [7:0] flags = header[31:24];
      int channel = int'(header[39:32]);
      int record_epoch = int'(header[47:40]);
      int index = int'(header[63:48]);
      longint position = longint'(words[2]);
      string where;
      records++;
      if (ring == RequestRing) begin
        server.take(words, cycle);
        return;
      end
      if (channel >= MaxChannels)
        fail($sformatf("ring %0d record at %0d names channel %0d", ring, offset, channel));
      if (!watched[ring][channel]) return;
      where = $sformatf(
          "ring %0d channel %0d record at %0d (kind %0d position %0d)",
          ring,
          channel,
          offset,
          kind,
          position
      );
      if (flags[0] != urgent_kinds[ring][channel][kind])
        fail($sformatf("%s has urgent flag %0d", where, flags[0]));
      if (flags[7:5] != 0 || flags[3] != 0) fail($sformatf("%s has flags %h", where, flags));

      if (kind == KindGap && flags[4]) begin
        drop_records[ring][channel]++;
        fail($sformatf("%s: delivery drop [%0d, %0d]", where, position, words[3]));
      end
      if (flags[4]) fail($sformatf("%s has the delivery drop flag", where));

      if (kind == KindSession) begin
        int found = feed.session_of(channel, words[3], words[4][15:0]);
        if (length != 34 || line != LineBlock || index != 0 || flags[2:1] != 0 ||
            words[4][63:16] != 0)
          fail($sformatf("%s: SESSION length word %h", where, header));
        if (found < 0) fail($sformatf("%s names no session of the feed", where));
        if (synced[ring][channel] && record_epoch != ((epoch[ring][channel] + 1) & 255))
          fail($sformatf("%s: epoch %0d after %0d", where, record_epoch, epoch[ring][channel]));
        if (found != session[ring][channel] && position != FirstSequence &&
            session[ring][channel] >= 0)
          fail($sformatf("%s: a new session starts at %0d", where, position));
        if (session[ring][channel] < 0 && position != FirstSequence)
          fail($sformatf(
               "%s: the first session starts at %0d, not at %0d", where, position, FirstSequence));
        if (in_snapshot[ring][channel]) fail($sformatf("%s inside a snapshot", where));
        synced[ring][channel] = 1;
        epoch[ring][channel] = record_epoch;
        session[ring][channel] = found;
        next_position[ring][channel] = position;
        session_records[ring][channel]++;
        return;
      end

      if (!synced[ring][channel]) fail($sformatf("%s earlier any SESSION record", where));
      if (record_epoch != epoch[ring][channel])
        fail($sformatf("%s: epoch %0d, expected %0d", where, record_epoch, epoch[ring][channel]));
      if (in_snapshot[ring][channel] && kind != KindSnapMessage && kind != KindSnapEnd)
        fail($sformatf("%s inside a snapshot", where));

      case (kind)
        KindMessage, KindSnapMessage: check_message(ring, channel, words, aw_cycle, where);
        KindHeartbeat: begin
          if (length != 24 || line > LineB || index != 0 || flags[2:1] != 2'b11)
            fail($sformatf("%s: HEARTBEAT length word %h", where, header));
          if (position != next_position[ring][channel])
            fail($sformatf(
                 "%s: heartbeat at %0d, E is %0d", where, position, next_position[ring][channel]));
        end
        KindGap: begin
          longint last = longint'(words[3]);
          if (length != 32 || line != LineBlock || index != 0 || flags[2:1] != 0)
            fail($sformatf("%s: GAP length word %h", where, header));
          if (!gaps_allowed[channel])
            fail($sformatf("%s: GAP record for [%0d, %0d]", where, position, last));
          if (position != next_position[ring][channel] || last < position)
            fail($sformatf(
                 "%s: GAP [%0d, %0d] with E at %0d",
                 where,
                 position,
                 last,
                 next_position[ring][channel]
                 ));
          gap_first.push_back(position);
          gap_last.push_back(last);
          gap_channel.push_back(channel);
          gap_ring.push_back(ring);
          gap_records[ring][channel]++;
          next_position[ring][channel] = last + 1;
        end
        KindSnapBegin: begin
          if (length != 32 || line != LineR || index != 0 || flags[2:1] != 0)
            fail($sformatf("%s: SNAP_BEGIN length word %h", where, header));
          if (position != next_position[ring][channel])
            fail(
                $sformatf(
                "%s: SNAP_BEGIN at %0d with E at %0d", where, position, next_position[ring][channel]
                ));
          in_snapshot[ring][channel] = 1;
          snapshot_sequence[ring][channel] = longint'(words[3]);
        end
        KindSnapEnd: begin
          if (length != 24 || line != LineR || index != 0 || flags[2:1] != 0)
            fail($sformatf("%s: SNAP_END length word %h", where, header));
          if (!in_snapshot[ring][channel] || position != snapshot_sequence[ring][channel])
            fail($sformatf("%s: SNAP_END without its SNAP_BEGIN", where));
          in_snapshot[ring][channel] = 0;
          if (position + 1 > next_position[ring][channel])
            next_position[ring][channel] = position + 1;
          snapshot_ends[ring][channel]++;
        end
        default: fail($sformatf("%s: kind %0d in a data ring", where, kind));
      endcase
    endfunction

    function automatic void check_message(input int ring, input int channel,
                                          input logic [63:0] words[$], input longint aw_cycle,
                                          input string where);
      logic [63:0] header = words[0];
      int kind = int'(header[19:16]);
      int line = int'(header[23:20]);
      logic [7:0] flags = header[31:24];
      int index = int'(header[63:48]);
      longint position = longint'(words[2]);
      int sess = session[ring][channel];
      int length;
      int at;
      if (kind == KindSnapMessage) begin
        if (!in_snapshot[ring][channel]) fail($sformatf("%s outside a snapshot", where));
        if (line != LineR) fail($sformatf("%s on line %0d", where, line));
      end else begin
        if (line > LineR) fail($sformatf("%s on line %0d", where, line));
        if (position != next_position[ring][channel])
          fail($sformatf(
               "%s: position %0d, expected %0d", where, position, next_position[ring][channel]));
      end
      if (!feed.known(channel, sess, position))
        fail($sformatf("%s: the publisher never sent position %0d", where, position));
      length = feed.length_at(channel, position);
      if (int'(header[15:0]) != 24 + length)
        fail($sformatf("%s: length %0d, expected %0d", where, header[15:0], 24 + length));
      if (words.size() != (24 + length + 7) / 8)
        fail($sformatf("%s: %0d words", where, words.size()));
      for (int i = 0; i < length; i++) begin
        byte unsigned seen = words[3+i/8][8*(i%8)+:8];
        byte unsigned want = feed.message_byte(channel, sess, position, i);
        if (seen != want)
          fail($sformatf("%s: message byte %0d is %h, expected %h", where, i, seen, want));
      end
      at = feed.find_copy(channel, sess, position, line, index, flags[1], flags[2],
                          longint'(words[1]));

      // A line R record whose timestamp is not the time its response's header beat was taken
      // fails at the end of the test, so that one run also shows the checks behind it.
      if (at < 0 && line == LineR) begin
        at = feed.find_copy(channel, sess, position, line, index, flags[1], flags[2],
                            longint'(words[1]), 1);
        if (at >= 0) begin
          int frame = feed.copies[at].frame;
          if (time_mismatches == 0)
            first_time_mismatch = $sformatf(
                "%s: line R timestamp %0d, the response frame's beats were taken at %0d and %0d",
                where,
                words[1],
                feed.sof_time[frame],
                feed.second_time.exists(
                    frame
                ) ? feed.second_time[frame] : -1
            );
          time_mismatches++;
        end
      end
      if (at < 0)
        fail($sformatf(
             "%s: no copy on line %0d with index %0d, flags %h and time %0d, copies:%s",
             where,
             line,
             index,
             flags,
             words[1],
             feed.describe_copies(
                 channel, sess, position
             )
             ));
      if (kind == KindSnapMessage) begin
        snapshot_messages[ring][channel]++;
        return;
      end
      if (line == LineR) recovered[ring][channel]++;
      messages[ring][channel]++;
      next_position[ring][channel] = position + 1;
      if (measured[ring][channel] && line != LineR) begin
        longint arrived = feed.arrival(feed.copies[at].frame, channel, sess, position);
        if (arrived < 0) fail($sformatf("%s: arrival of its last byte is unknown", where));
        latency.push_back(aw_cycle - arrived);
        hfh_tb_stage_pkg::record(ring, channel, line, position, arrived, aw_cycle);
      end
    endfunction

    function automatic longint percentile(input int permille);
      longint sorted[$] = latency;
      int index;
      if (sorted.size() == 0) return -1;
      sorted.sort();
      index = (sorted.size() * permille) / 1000;
      if (index >= sorted.size()) index = sorted.size() - 1;
      return sorted[index];
    endfunction
  endclass

endpackage
