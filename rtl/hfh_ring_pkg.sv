package hfh_ring_pkg;

  // staging blocks of 256 bytes per ring
  localparam int unsigned StageBlocks = 8;
  localparam int unsigned StageSlotW = $clog2(StageBlocks);

  // one group of record words, from hfh_ring_pop to hfh_ring_format
  typedef struct packed {
    logic                      marker;
    logic                      request;
    logic [hfh_pkg::RingW-1:0] ring;
    logic                      sop;
    logic                      eop;
    logic [3:0]                words;
    logic [31:0]               position;
    logic [31:0]               end_position;
    logic [StageSlotW-1:0]     slot;
    logic                      straddle;
    logic [31:0]               jump;
    logic [16:0]               bytes;
  } hfh_ring_ctx_t;

  // placement of a group, from hfh_ring_format to burst assembly and the tracker
  typedef struct packed {
    logic                      marker;
    logic                      eop;
    logic [hfh_pkg::RingW-1:0] ring;
    logic [31:0]               position;
    logic [31:0]               end_position;
    logic [StageSlotW-1:0]     slot;
    logic                      straddle;
    logic [31:0]               jump;
  } hfh_ring_event_t;

endpackage
