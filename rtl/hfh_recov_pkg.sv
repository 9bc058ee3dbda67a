package hfh_recov_pkg;

  // response header
  localparam logic [7:0] ResponseMagic = 8'hA1;
  localparam int unsigned ResponseHeaderBytes = 16;
  localparam int unsigned FlagLast = 0;
  localparam int unsigned FlagSnapBegin = 1;
  localparam int unsigned FlagSnapEnd = 2;

  // response buffer of each lane, in descriptors and beats
  localparam int unsigned BufferDepth = 1024;
  localparam int unsigned UnitW = $clog2(BufferDepth) + 1;

  // Units that can still be on their way from the recovery stream to a lane buffer after the
  // frame that carries them has ended. The credit of new requests leaves them out.
  localparam int unsigned TransitUnits = 32;

  // credit of one request, in units of 24 bytes
  localparam int unsigned UnitBytes = 24;
  localparam int unsigned MinimumCredit = 2048;
  localparam int unsigned MinimumUnits = (MinimumCredit + UnitBytes - 1) / UnitBytes;
  localparam int unsigned ChunkFloor = MinimumUnits + 2;
  localparam int unsigned ChunkUnits = 224;
  localparam int unsigned PositionUnits = 5;
  localparam int unsigned FrameUnits = 4;
  localparam int unsigned SmallestUnits = 24;
  localparam int unsigned ReserveW = 8;
  localparam int unsigned CreditW = 16;

  // positions of an answered range, saturated where the range rule reaches the chunk
  localparam int unsigned SpanW = 6;

  // response packets of one request between the stream and the lane
  localparam int unsigned FlightW = 5;

  // queries awaiting an answer per lane, and the depth of the answer queue
  localparam int unsigned QueryLimit = 4;
  localparam int unsigned RangeDepth = 8;

  // request kinds, host visible in byte 34 of the request payload
  typedef enum logic [1:0] {
    REQUEST_RETRANSMIT        = 2'd0,
    REQUEST_SNAPSHOT          = 2'd1,
    REQUEST_SNAPSHOT_CONTINUE = 2'd2
  } request_kind_e;

  typedef enum logic [2:0] {
    CTX_FREE        = 3'd0,
    CTX_QUERY       = 3'd1,
    CTX_RANGE_WAIT  = 3'd2,
    CTX_ISSUE       = 3'd3,
    CTX_ISSUING     = 3'd4,
    CTX_OUTSTANDING = 3'd5,
    CTX_LOST_WAIT   = 3'd6,
    CTX_LOST_QUERY  = 3'd7
  } ctx_state_e;

  // per-channel settings loaded at RECOV_COMMIT
  typedef struct packed {
    hfh_pkg::hfh_recover_e     recovery;
    logic [hfh_pkg::TickW-1:0] request_timeout;
    logic [3:0]                retries;
  } channel_settings_t;

  // an answer to a query, queued per lane
  typedef struct packed {
    logic [hfh_pkg::ContextW-1:0]  request_context;
    logic [hfh_pkg::ChannelW-1:0]  channel;
    logic [hfh_pkg::GapW-1:0]      slot;
    logic                          open;
    logic                          head;
    logic [hfh_pkg::PositionW-1:0] first;
    logic [hfh_pkg::PositionW-1:0] last;
    logic [SpanW-1:0]              span;
    logic [hfh_pkg::EpochW-1:0]    epoch;
    logic [hfh_pkg::SessionW-1:0]  session;
  } range_answer_t;

  // what the context RAMs hold
  typedef struct packed {
    logic [hfh_pkg::PositionW-1:0] first;
    logic [hfh_pkg::PositionW-1:0] last;
    logic [3:0]                    retries;
  } range_t;

  typedef struct packed {
    logic [hfh_pkg::PositionW-1:0] first;
    logic [hfh_pkg::PositionW-1:0] last;
    logic [hfh_pkg::EpochW-1:0]    epoch;
    logic [hfh_pkg::SessionW-1:0]  session;
  } request_entry_t;

  // beats that follow a routed descriptor
  typedef struct packed {
    logic                          lane;
    logic                          drop;
    logic [hfh_pkg::LengthW-6-1:0] beats;
  } beat_job_t;

  // meta.port of a response packet carries its LAST and SNAP_END flags through frame 4
  localparam int unsigned PortLast = 0;
  localparam int unsigned PortSnapEnd = 1;

  // units a retransmission of span positions asks for
  function automatic logic [ReserveW-1:0] range_units(input logic [SpanW-1:0] span);
    int unsigned total;
    total = PositionUnits * int'(span) + FrameUnits;
    if (total < SmallestUnits) total = SmallestUnits;
    if (total > ChunkUnits) total = ChunkUnits;
    return ReserveW'(total);
  endfunction

  // request payload, record offset 24 onward
  function automatic logic [hfh_pkg::BeatW-1:0] request_payload(
      input logic [hfh_pkg::PositionW-1:0] last,
      input logic [hfh_pkg::ContextW-1:0] request_context, input logic [7:0] generation,
      input request_kind_e kind, input logic [31:0] credit,
      input logic [hfh_pkg::SessionW-1:0] session);
    logic [hfh_pkg::BeatW-1:0] data;
    data          = '0;
    data[63:0]    = last;
    data[71:64]   = 8'(request_context);
    data[79:72]   = generation;
    data[87:80]   = 8'(kind);
    data[127:96]  = credit;
    data[207:128] = session;
    return data;
  endfunction

endpackage
