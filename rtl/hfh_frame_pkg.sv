package hfh_frame_pkg;

  // byte positions within one payload
  localparam int unsigned PosW = hfh_pkg::LengthW;
  localparam int unsigned FarW = PosW + 1;
  localparam int unsigned Lanes = hfh_pkg::StreamBytes;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned BeatIndexW = PosW - LaneW;
  localparam int unsigned SumW = PosW + 3;
  localparam int unsigned OffsetW = 9;
  localparam int unsigned SlotW = $clog2(hfh_pkg::BeatBytes);
  localparam int unsigned ShiftW = 4;
  localparam int unsigned BeatShift = $clog2(hfh_pkg::BeatBytes);
  localparam int unsigned PayloadFlitsW = PosW + 1 - BeatShift;

  // header bytes captured per packet
  localparam int unsigned SessionBytes = hfh_pkg::SessionW / 8;
  localparam int unsigned SequenceBytes = hfh_pkg::PositionW / 8;
  localparam int unsigned CountBytes = 2;
  localparam int unsigned CaptureBytes = SessionBytes + SequenceBytes + CountBytes;
  localparam int unsigned SessionFirst = 0;
  localparam int unsigned SequenceFirst = SessionBytes;
  localparam int unsigned CountFirst = SessionBytes + SequenceBytes;

  typedef struct packed {
    logic [hfh_pkg::StampW-1:0] stamp;
    hfh_pkg::hfh_payload_beat_t beat;
  } input_beat_t;

  // profile of a packet, reduced to what framing uses
  typedef struct packed {
    logic                                 length_wide;
    logic                                 length_big_endian;
    logic [SumW-1:0]                      end_offset;
    logic [SumW-1:0]                      next_offset;
    logic [SumW-1:0]                      length_floor;
    logic [PosW-1:0]                      header_bytes;
    logic [PosW-1:0]                      first_field;
    logic                                 has_count;
    logic                                 packet_mode;
    logic [3:0]                           sequence_bytes;
    logic [ShiftW-1:0]                    message_shift;
    logic [CaptureBytes-1:0]              capture_enable;
    logic [CaptureBytes-1:0][OffsetW-1:0] capture_position;
  } settings_t;

  typedef struct packed {
    input_beat_t           entry;
    logic [BeatIndexW-1:0] index;
    settings_t             settings;
  } staged_beat_t;

  // the message whose length field ends at a lane
  typedef struct packed {
    logic [FarW-1:0] last;
    logic [FarW-1:0] next;
    logic            valid;
  } candidate_t;

  typedef enum logic [2:0] {
    CLOSE_DONE      = 3'd0,
    CLOSE_HEARTBEAT = 3'd1,
    CLOSE_SPLIT     = 3'd2,
    CLOSE_COUNT     = 3'd3,
    CLOSE_OVERRUN   = 3'd4,
    CLOSE_ERROR     = 3'd5
  } close_e;

  typedef struct packed {
    logic                       release_message;
    logic                       first_in_packet;
    logic                       last_in_packet;
    logic [hfh_pkg::IndexW-1:0] index;
    logic [PosW-1:0]            first_byte;
    logic [PosW-1:0]            last_byte;
    logic                       close;
    close_e                     outcome;
    logic                       aborted;
    logic [hfh_pkg::StampW-1:0] stamp;
  } split_event_t;

  // bytes of one input beat for the gearbox
  typedef struct packed {
    logic [hfh_pkg::StreamW-1:0] data;
    logic                        current_valid;
    logic                        current_first;
    logic                        current_last;
    logic [LaneW-1:0]            current_low;
    logic [LaneW-1:0]            current_high;
    logic [SlotW-1:0]            current_rotate;
    logic                        next_valid;
    logic [LaneW-1:0]            next_low;
  } split_slice_t;

  // per-packet values held for descriptor assembly
  typedef struct packed {
    hfh_pkg::hfh_payload_meta_t    meta;
    logic                          packet_mode;
    logic [3:0]                    sequence_bytes;
    logic [hfh_pkg::SessionW-1:0]  session;
    logic [hfh_pkg::PositionW-1:0] sequence_number;
    logic [PayloadFlitsW-1:0]      payload_flits;
    logic [PosW-1:0]               message_bound;
  } packet_info_t;

endpackage
