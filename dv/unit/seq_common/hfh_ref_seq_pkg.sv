package hfh_ref_seq_pkg;

  // codes of hfh_ref.h, sequencing section
  localparam int RefLineA = 0;
  localparam int RefLineB = 1;
  localparam int RefLineR = 2;
  localparam int RefLineBlock = 3;
  localparam int RefAbort = 0;
  localparam int RefMessage = 1;
  localparam int RefHeartbeat = 2;
  localparam int RefGap = 3;
  localparam int RefSession = 4;
  localparam int RefAb = 0;
  localparam int RefAOnly = 1;
  localparam int RefBOnly = 2;
  localparam int RefRequest = 0;
  localparam int RefSnapshot = 1;
  localparam int RefNone = 2;
  localparam int RefMessages = 0;
  localparam int RefDupA = 1;
  localparam int RefDupB = 2;
  localparam int RefDupR = 3;
  localparam int RefStale = 4;
  localparam int RefRefused = 5;
  localparam int RefGaps = 6;
  localparam int RefRecovered = 7;
  localparam int RefLost = 8;
  localparam int RefLineDown = 9;
  localparam int RefTies = 10;
  localparam int RefCounters = 11;
  localparam int RefSynced = 0;
  localparam int RefLineAUp = 1;
  localparam int RefLineBUp = 2;
  localparam int RefOpenGaps = 3;
  localparam int RefEpoch = 4;
  localparam int RefExpected = 5;
  localparam int RefExpectedIndex = 6;
  localparam int RefHigh = 7;
  localparam int RefSessionHold = 8;
  localparam int RefHeld = 9;
  localparam int RefCells = 10;
  localparam int RefEnabled = 11;
  localparam int RefRecoveryPort = 4;

  import "DPI-C" function void hfh_ref_seq_reset(
    input int channels,
    input int cells
  );
  import "DPI-C" function void hfh_ref_seq_profile(
    input int slot,
    input int sequence_bytes,
    input int packet_sequencing,
    input longint first_sequence
  );
  import "DPI-C" function void hfh_ref_seq_commit(
    input int channel,
    input int enable,
    input int profile,
    input int arbitration,
    input int recovery,
    input int gap_window,
    input int line_timeout,
    input int reserve_cells,
    input int cap_cells
  );
  import "DPI-C" function void hfh_ref_seq_tie_window(input int cycles);
  import "DPI-C" function void hfh_ref_seq_tick();
  import "DPI-C" function void hfh_ref_seq_quiet();
  import "DPI-C" function void hfh_ref_seq_message(
    input int channel,
    input int port,
    input int line,
    input int kind,
    input longint position,
    input int index,
    input int length,
    input int first,
    input int last,
    input longint session_low,
    input int session_high,
    input longint timestamp,
    input longint arrival,
    input longint tag
  );
  import "DPI-C" function void hfh_ref_seq_packet_bound(
    input int port,
    input int flits
  );
  import "DPI-C" function int hfh_ref_seq_items(input int channel);
  import "DPI-C" function int hfh_ref_seq_item_kind(
    input int channel,
    input int item
  );
  import "DPI-C" function int hfh_ref_seq_item_line(
    input int channel,
    input int item
  );
  import "DPI-C" function longint hfh_ref_seq_item_position(
    input int channel,
    input int item
  );
  import "DPI-C" function longint hfh_ref_seq_item_position_last(
    input int channel,
    input int item
  );
  import "DPI-C" function int hfh_ref_seq_item_index(
    input int channel,
    input int item
  );
  import "DPI-C" function int hfh_ref_seq_item_epoch(
    input int channel,
    input int item
  );
  import "DPI-C" function int hfh_ref_seq_item_length(
    input int channel,
    input int item
  );
  import "DPI-C" function int hfh_ref_seq_item_first(
    input int channel,
    input int item
  );
  import "DPI-C" function int hfh_ref_seq_item_last(
    input int channel,
    input int item
  );
  import "DPI-C" function int hfh_ref_seq_item_packet_mode(
    input int channel,
    input int item
  );
  import "DPI-C" function longint hfh_ref_seq_item_timestamp(
    input int channel,
    input int item
  );
  import "DPI-C" function longint hfh_ref_seq_item_tag(
    input int channel,
    input int item
  );
  import "DPI-C" function longint hfh_ref_seq_item_session_low(
    input int channel,
    input int item
  );
  import "DPI-C" function int hfh_ref_seq_item_session_high(
    input int channel,
    input int item
  );
  import "DPI-C" function int hfh_ref_seq_item_optional(
    input int channel,
    input int item
  );
  import "DPI-C" function int hfh_ref_seq_item_alt_line(
    input int channel,
    input int item
  );
  import "DPI-C" function longint hfh_ref_seq_item_alt_tag(
    input int channel,
    input int item
  );
  import "DPI-C" function longint hfh_ref_seq_item_alt_timestamp(
    input int channel,
    input int item
  );
  import "DPI-C" function longint hfh_ref_seq_counter(
    input int channel,
    input int counter
  );
  import "DPI-C" function longint hfh_ref_seq_state(
    input int channel,
    input int field
  );
  import "DPI-C" function int hfh_ref_seq_gap_count(input int channel);
  import "DPI-C" function longint hfh_ref_seq_gap_first(
    input int channel,
    input int gap
  );
  import "DPI-C" function longint hfh_ref_seq_gap_last(
    input int channel,
    input int gap
  );
  import "DPI-C" function int hfh_ref_seq_gap_state(
    input int channel,
    input int gap
  );
  import "DPI-C" function int hfh_ref_seq_gap_lose(
    input int channel,
    input longint first,
    input longint last
  );

endpackage
