package hfh_tb_ref_pkg;

  // configuration
  import "DPI-C" hfh_top_reset = function void hfh_top_reset_model(input int cells);

  // the model's buffer has the cell count of the configuration under test
  function automatic void hfh_top_reset();
    hfh_top_reset_model(int'(hfh_pkg::HFH_CFG.num_cells));
  endfunction

  import "DPI-C" function void hfh_top_profile(
    input int slot,
    input int header_bytes,
    input int session_offset,
    input int session_bytes,
    input int session_big_endian,
    input int sequence_offset,
    input int sequence_bytes,
    input int sequence_big_endian,
    input int count_offset,
    input int count_bytes,
    input int count_big_endian,
    input int length_offset,
    input int length_bytes,
    input int length_big_endian,
    input int length_adjust,
    input int packet_sequencing,
    input longint first_sequence
  );
  import "DPI-C" function void hfh_top_enable(input int global_enable);
  import "DPI-C" function void hfh_top_port_enable(
    input int port,
    input int enable
  );
  import "DPI-C" function void hfh_top_tick_period(input int cycles);
  import "DPI-C" function void hfh_top_origin(input longint cycle);
  import "DPI-C" function void hfh_top_shadow(input int on);
  import "DPI-C" function int hfh_top_group_insert(
    input int port,
    input int unsigned address,
    input int udp_port,
    input int channel,
    input int line
  );
  import "DPI-C" function void hfh_top_channel(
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
  import "DPI-C" function void hfh_top_subscribe(
    input int ring,
    input int channel,
    input int urgent_kinds
  );
  import "DPI-C" function void hfh_top_ring_mask(
    input int channel,
    input int mask
  );
  import "DPI-C" function void hfh_top_ring(
    input int ring,
    input int enable
  );
  import "DPI-C" function void hfh_top_relaxed(
    input int ring,
    input int relaxed
  );

  // feeds
  import "DPI-C" function void hfh_top_session(
    input int channel,
    input longint low,
    input int high
  );
  import "DPI-C" function void hfh_top_build_begin(
    input int port,
    input int channel,
    input int line,
    input int profile,
    input longint sequence_value
  );
  import "DPI-C" function int hfh_top_build_message(input int length);
  import "DPI-C" function void hfh_top_build_split(
    input int message,
    input int bytes
  );
  import "DPI-C" function int hfh_top_build_end(
    input int unsigned address,
    input int udp_port,
    input int vlan
  );
  import "DPI-C" function int hfh_top_frame_length(input int frame);
  import "DPI-C" function longint hfh_top_frame_word(
    input int frame,
    input int word
  );
  import "DPI-C" function int hfh_top_frame_messages(input int frame);
  import "DPI-C" function longint hfh_top_frame_position(
    input int frame,
    input int message
  );
  import "DPI-C" function void hfh_top_frame_beat(
    input int frame,
    input int beat,
    input longint cycle,
    input longint time_ns
  );
  import "DPI-C" function void hfh_top_frame_end(
    input int frame,
    input int mac_error,
    input int status
  );
  import "DPI-C" function int hfh_top_recovery_end(
    input int frame,
    input int delivered,
    input int error
  );
  import "DPI-C" function int hfh_top_gap_lose(
    input int channel,
    input longint first,
    input longint last,
    input longint now
  );
  import "DPI-C" function longint hfh_top_port_frames(input int port);
  import "DPI-C" function longint hfh_top_port_drops(
    input int port,
    input int reason
  );

  // records
  import "DPI-C" function void hfh_top_record_begin(
    input int ring,
    input int unsigned offset,
    input longint aw_cycle,
    input longint aw_time
  );
  import "DPI-C" function void hfh_top_record_word(input longint value);
  import "DPI-C" function int hfh_top_record_end();
  import "DPI-C" function int hfh_top_check(
    input longint now,
    input int final_check
  );

  // results
  import "DPI-C" function longint hfh_top_stat(
    input int channel,
    input int which
  );
  import "DPI-C" function longint hfh_top_rule_stat(
    input int channel,
    input int which
  );
  import "DPI-C" function int hfh_top_synced(input int channel);
  import "DPI-C" function int hfh_top_epoch(input int channel);
  import "DPI-C" function longint hfh_top_expected_position(input int channel);
  import "DPI-C" function longint hfh_top_records_matched(input int ring);
  import "DPI-C" function int hfh_top_unread(
    input int ring,
    input int channel
  );
  import "DPI-C" function longint hfh_top_delivery_gaps(input int ring);
  import "DPI-C" function longint hfh_top_swaps();
  import "DPI-C" function void hfh_top_warmup(input longint cycle);
  import "DPI-C" function int hfh_top_latency_count();
  import "DPI-C" function void hfh_top_measured(
    input int index,
    output int ring,
    output int channel,
    output int line,
    output longint position,
    output longint arrival,
    output longint aw_cycle
  );
  import "DPI-C" function longint hfh_top_latency_at(input int permille);
  import "DPI-C" function longint hfh_top_latency_above(input longint limit);

endpackage
