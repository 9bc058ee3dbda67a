package hfh_ref_pkg;

  localparam int RefAccept = -1;

  // group table
  import "DPI-C" function void hfh_ref_group_config(
    input int port,
    input int sets,
    input int ways,
    input int stash
  );
  import "DPI-C" function void hfh_ref_group_reset(input int port);
  import "DPI-C" function int hfh_ref_group_set_of(
    input int unsigned address,
    input int udp_port,
    input int sets
  );
  import "DPI-C" function int hfh_ref_group_command(
    input int port,
    input int op,
    input int unsigned address,
    input int udp_port,
    input int channel,
    input int line
  );
  import "DPI-C" function int hfh_ref_group_rsp_channel(input int port);
  import "DPI-C" function int hfh_ref_group_rsp_line(input int port);
  import "DPI-C" function int hfh_ref_group_find(
    input int port,
    input int unsigned address,
    input int udp_port
  );
  import "DPI-C" function void hfh_ref_group_save(input int port);
  import "DPI-C" function void hfh_ref_group_restore(input int port);

  // pcap files
  import "DPI-C" function int hfh_ref_pcap_open(input string path);
  import "DPI-C" function int hfh_ref_pcap_frames(input int source);
  import "DPI-C" function int hfh_ref_pcap_length(
    input int source,
    input int frame
  );
  import "DPI-C" function int hfh_ref_pcap_byte(
    input int source,
    input int frame,
    input int offset
  );

  // frame checks
  import "DPI-C" function longint hfh_ref_rx_key(
    input int source,
    input int frame
  );
  import "DPI-C" function int hfh_ref_rx_frame(
    input int port,
    input int source,
    input int frame,
    input int mac_error,
    input int enabled
  );
  import "DPI-C" function int hfh_ref_rx_forwarded(input int port);
  import "DPI-C" function int hfh_ref_rx_payload_bytes(input int port);
  import "DPI-C" function int hfh_ref_rx_error(input int port);
  import "DPI-C" function int hfh_ref_rx_channel(input int port);
  import "DPI-C" function int hfh_ref_rx_line(input int port);
  import "DPI-C" function int hfh_ref_rx_payload_offset(input int port);

  // framing
  import "DPI-C" function void hfh_ref_profile_set(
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
  import "DPI-C" function void hfh_ref_packet_begin(
    input int port,
    input int slot,
    input int seed
  );
  import "DPI-C" function void hfh_ref_packet_header(
    input int port,
    input longint sequence_value,
    input int count
  );
  import "DPI-C" function int hfh_ref_packet_message(
    input int port,
    input int length,
    input int body_bytes
  );
  import "DPI-C" function void hfh_ref_packet_raw(
    input int port,
    input int bytes
  );
  import "DPI-C" function int hfh_ref_packet_bytes(input int port);
  import "DPI-C" function void hfh_ref_packet_save(
    input int port,
    input int serial
  );
  import "DPI-C" function int hfh_ref_packet_saved_byte(
    input int serial,
    input int offset
  );
  import "DPI-C" function int hfh_ref_frame_packet(
    input int port,
    input int slot,
    input int declared,
    input int delivered,
    input int error
  );
  import "DPI-C" function int hfh_ref_frame_drop(input int port);
  import "DPI-C" function int hfh_ref_frame_drop_optional(input int port);
  import "DPI-C" function int hfh_ref_frame_kind(
    input int port,
    input int descriptor
  );
  import "DPI-C" function longint hfh_ref_frame_position(
    input int port,
    input int descriptor
  );
  import "DPI-C" function int hfh_ref_frame_index(
    input int port,
    input int descriptor
  );
  import "DPI-C" function int hfh_ref_frame_length(
    input int port,
    input int descriptor
  );
  import "DPI-C" function int hfh_ref_frame_start(
    input int port,
    input int descriptor
  );
  import "DPI-C" function int hfh_ref_frame_end(
    input int port,
    input int descriptor
  );
  import "DPI-C" function int hfh_ref_frame_first(
    input int port,
    input int descriptor
  );
  import "DPI-C" function int hfh_ref_frame_last(
    input int port,
    input int descriptor
  );
  import "DPI-C" function int hfh_ref_frame_aborted(
    input int port,
    input int descriptor
  );
  import "DPI-C" function longint hfh_ref_frame_session_low(input int port);
  import "DPI-C" function int hfh_ref_frame_session_high(input int port);

endpackage
