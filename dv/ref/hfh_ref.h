#ifndef HFH_REF_H
#define HFH_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ports of the model, the four MAC ports and the recovery stream */
#define HFH_REF_PORTS 5
#define HFH_REF_RECOVERY_PORT 4
#define HFH_REF_PROFILES 8
#define HFH_REF_STREAM_BYTES 16
#define HFH_REF_MAX_FRAME 65536
#define HFH_REF_MAX_PAYLOAD 65536
#define HFH_REF_MAX_DESCRIPTORS 4096

/* codes shared with hfh_pkg */
enum hfh_ref_drop {
  HFH_REF_ACCEPT = -1,
  HFH_REF_DROP_NOT_IPV4 = 0,
  HFH_REF_DROP_NOT_UDP = 1,
  HFH_REF_DROP_FRAGMENT = 2,
  HFH_REF_DROP_CHECKSUM = 3,
  HFH_REF_DROP_LENGTH = 4,
  HFH_REF_DROP_RUNT = 5,
  HFH_REF_DROP_NO_GROUP = 6,
  HFH_REF_DROP_MAC_ERROR = 7,
  HFH_REF_DROP_DISABLED = 8,
  HFH_REF_DROP_FRAME_SPLIT = 9,
  HFH_REF_DROP_FRAME_COUNT = 10,
  HFH_REF_DROP_OVERRUN = 11
};

enum hfh_ref_group_op {
  HFH_REF_GROUP_NOP = 0,
  HFH_REF_GROUP_INSERT = 1,
  HFH_REF_GROUP_DELETE = 2,
  HFH_REF_GROUP_LOOKUP = 3
};

enum hfh_ref_group_status {
  HFH_REF_GROUP_OK = 0,
  HFH_REF_GROUP_FULL = 1,
  HFH_REF_GROUP_DUPLICATE = 2,
  HFH_REF_GROUP_MISSING = 3
};

enum hfh_ref_kind {
  HFH_REF_KIND_NONE = 0x0,
  HFH_REF_KIND_MESSAGE = 0x1,
  HFH_REF_KIND_HEARTBEAT = 0x2
};

/* ingress */

/* group table */
void hfh_ref_group_config(int port, int sets, int ways, int stash);
void hfh_ref_group_reset(int port);
int hfh_ref_group_set_of(unsigned int address, int udp_port, int sets);
int hfh_ref_group_command(int port, int op, unsigned int address, int udp_port, int channel,
                          int line);
int hfh_ref_group_rsp_channel(int port);
int hfh_ref_group_rsp_line(int port);
int hfh_ref_group_find(int port, unsigned int address, int udp_port);
void hfh_ref_group_save(int port);
void hfh_ref_group_restore(int port);

/* pcap files, read whole */
int hfh_ref_pcap_open(const char *path);
int hfh_ref_pcap_frames(int source);
int hfh_ref_pcap_length(int source, int frame);
int hfh_ref_pcap_byte(int source, int frame, int offset);
const uint8_t *hfh_ref_pcap_data(int source, int frame);

/* frame checks of one MAC frame, result kept per port */
long long hfh_ref_rx_key(int source, int frame);
int hfh_ref_rx_frame(int port, int source, int frame, int mac_error, int enabled);
int hfh_ref_rx_forwarded(int port);
int hfh_ref_rx_payload_bytes(int port);
int hfh_ref_rx_error(int port);
int hfh_ref_rx_channel(int port);
int hfh_ref_rx_line(int port);
int hfh_ref_rx_payload_offset(int port);

/* framing profiles, shared by every port */
void hfh_ref_profile_set(int slot, int header_bytes, int session_offset, int session_bytes,
                         int session_big_endian, int sequence_offset, int sequence_bytes,
                         int sequence_big_endian, int count_offset, int count_bytes,
                         int count_big_endian, int length_offset, int length_bytes,
                         int length_big_endian, int length_adjust, int packet_sequencing,
                         long long first_sequence);

/* packet builder, writes the port's payload buffer */
void hfh_ref_packet_begin(int port, int slot, int seed);
void hfh_ref_packet_header(int port, long long sequence, int count);
int hfh_ref_packet_message(int port, int length, int body_bytes);
void hfh_ref_packet_raw(int port, int bytes);
int hfh_ref_packet_bytes(int port);
void hfh_ref_packet_save(int port, int serial);
int hfh_ref_packet_saved_byte(int serial, int offset);

/* framing of the port's payload buffer */
int hfh_ref_frame_packet(int port, int slot, int declared, int delivered, int error);
int hfh_ref_frame_drop(int port);
int hfh_ref_frame_drop_optional(int port);
int hfh_ref_frame_kind(int port, int descriptor);
long long hfh_ref_frame_position(int port, int descriptor);
int hfh_ref_frame_index(int port, int descriptor);
int hfh_ref_frame_length(int port, int descriptor);
int hfh_ref_frame_start(int port, int descriptor);
int hfh_ref_frame_end(int port, int descriptor);
int hfh_ref_frame_first(int port, int descriptor);
int hfh_ref_frame_last(int port, int descriptor);
int hfh_ref_frame_aborted(int port, int descriptor);
long long hfh_ref_frame_session_low(int port);
int hfh_ref_frame_session_high(int port);

/* sequencing, defined in hfh_ref_seq.c */

/*
 * Messages, heartbeats and aborts are passed in the order in which the lane judges them (oldest
 * stamp first, ties to the lower port). Items come out per channel in release order. Positions are
 * passed as on the wire and come back modulo the profile's sequence width.
 */
#define HFH_REF_SEQ_CHANNELS 64

enum hfh_ref_seq_line {
  HFH_REF_SEQ_LINE_A = 0,
  HFH_REF_SEQ_LINE_B = 1,
  HFH_REF_SEQ_LINE_R = 2,
  HFH_REF_SEQ_LINE_BLOCK = 3
};

enum hfh_ref_seq_kind {
  HFH_REF_SEQ_ABORT = 0x0,
  HFH_REF_SEQ_MESSAGE = 0x1,
  HFH_REF_SEQ_HEARTBEAT = 0x2,
  HFH_REF_SEQ_GAP = 0x3,
  HFH_REF_SEQ_SESSION = 0x4
};

enum hfh_ref_seq_arbitration { HFH_REF_SEQ_AB = 0, HFH_REF_SEQ_A_ONLY = 1, HFH_REF_SEQ_B_ONLY = 2 };

enum hfh_ref_seq_recovery {
  HFH_REF_SEQ_REQUEST = 0,
  HFH_REF_SEQ_SNAPSHOT = 1,
  HFH_REF_SEQ_NONE = 2
};

/* channel counters in register order from MESSAGES, then the count of near ties */
enum hfh_ref_seq_counter {
  HFH_REF_SEQ_MESSAGES = 0,
  HFH_REF_SEQ_DUP_A = 1,
  HFH_REF_SEQ_DUP_B = 2,
  HFH_REF_SEQ_DUP_R = 3,
  HFH_REF_SEQ_STALE = 4,
  HFH_REF_SEQ_REFUSED = 5,
  HFH_REF_SEQ_GAPS = 6,
  HFH_REF_SEQ_RECOVERED = 7,
  HFH_REF_SEQ_LOST = 8,
  HFH_REF_SEQ_LINE_DOWN = 9,
  HFH_REF_SEQ_TIES = 10,
  HFH_REF_SEQ_COUNTERS = 11
};

enum hfh_ref_seq_state {
  HFH_REF_SEQ_SYNCED = 0,
  HFH_REF_SEQ_LINE_A_UP = 1,
  HFH_REF_SEQ_LINE_B_UP = 2,
  HFH_REF_SEQ_OPEN_GAPS = 3,
  HFH_REF_SEQ_EPOCH = 4,
  HFH_REF_SEQ_EXPECTED = 5,
  HFH_REF_SEQ_EXPECTED_INDEX = 6,
  HFH_REF_SEQ_HIGH = 7,
  HFH_REF_SEQ_SESSION_HOLD = 8,
  HFH_REF_SEQ_HELD = 9,
  HFH_REF_SEQ_CELLS = 10,
  HFH_REF_SEQ_ENABLED = 11
};

enum hfh_ref_seq_gap_state {
  HFH_REF_SEQ_GAP_WAITING = 0,
  HFH_REF_SEQ_GAP_REQUESTED = 1,
  HFH_REF_SEQ_GAP_LOST = 2
};

/* set-up, commits take effect at once and act as the commit event, a tie window below 0 has no
   near ties */
void hfh_ref_seq_reset(int channels, int cells);
void hfh_ref_seq_profile(int slot, int sequence_bytes, int packet_sequencing,
                         long long first_sequence);
void hfh_ref_seq_commit(int channel, int enable, int profile, int arbitration, int recovery,
                        int gap_window, int line_timeout, int reserve_cells, int cap_cells);
void hfh_ref_seq_tie_window(int cycles);

/* time */
void hfh_ref_seq_tick(void);
void hfh_ref_seq_quiet(void);

/*
 * One descriptor. kind is MESSAGE, HEARTBEAT or ABORT (the aborted descriptor of a cut packet).
 * port is 0 to 3, or HFH_REF_RECOVERY_PORT with line R. arrival is the cycle of the last byte, used
 * only for near ties. tag is returned with the item that delivers the message.
 */
void hfh_ref_seq_message(int channel, int port, int line, int kind, long long position, int index,
                         int length, int first, int last, long long session_low,
                         int session_high, long long timestamp, long long arrival,
                         long long tag);

/* The flit bound of a port's next packet (interface specification, Ring queues), given before
 * the packet's first message. A packet without one has no bound for the second-copy check. */
void hfh_ref_seq_packet_bound(int port, int flits);

/* items released per channel */
int hfh_ref_seq_items(int channel);
int hfh_ref_seq_item_kind(int channel, int item);
int hfh_ref_seq_item_line(int channel, int item);
long long hfh_ref_seq_item_position(int channel, int item);
long long hfh_ref_seq_item_position_last(int channel, int item);
int hfh_ref_seq_item_index(int channel, int item);
int hfh_ref_seq_item_epoch(int channel, int item);
int hfh_ref_seq_item_length(int channel, int item);
int hfh_ref_seq_item_first(int channel, int item);
int hfh_ref_seq_item_last(int channel, int item);
int hfh_ref_seq_item_packet_mode(int channel, int item);
long long hfh_ref_seq_item_timestamp(int channel, int item);
long long hfh_ref_seq_item_tag(int channel, int item);
long long hfh_ref_seq_item_session_low(int channel, int item);
int hfh_ref_seq_item_session_high(int channel, int item);

/*
 * Outcomes left to timing. An optional item is a HEARTBEAT at E judged while a drain may still
 * run. Of a run of HEARTBEAT items at one position the block releases exactly one when any of
 * them is not optional, and at most one otherwise. An item with an alternative line was won by a
 * copy that completed within the tie window of the other line's copy, and the block may deliver
 * either, moving one count between DUP_A and DUP_B (HFH_REF_SEQ_TIES counts these).
 */
int hfh_ref_seq_item_optional(int channel, int item);
int hfh_ref_seq_item_alt_line(int channel, int item);
long long hfh_ref_seq_item_alt_tag(int channel, int item);
long long hfh_ref_seq_item_alt_timestamp(int channel, int item);

/* counters and state */
long long hfh_ref_seq_counter(int channel, int counter);
long long hfh_ref_seq_state(int channel, int field);

/*
 * Open gaps in position order, for a recovery model on top. A gap of a REQUEST or SNAPSHOT channel
 * becomes REQUESTED when its window expires and stays open until it fills or is marked lost with
 * hfh_ref_seq_gap_lose, which applies only while the gap's range is still [first, last].
 */
int hfh_ref_seq_gap_count(int channel);
long long hfh_ref_seq_gap_first(int channel, int gap);
long long hfh_ref_seq_gap_last(int channel, int gap);
int hfh_ref_seq_gap_state(int channel, int gap);
int hfh_ref_seq_gap_lose(int channel, long long first, long long last);

/* delivery, defined in hfh_ref_ring.c */

/* record layout */
int hfh_ref_record_payload(int kind, int length);
int hfh_ref_record_bytes(int kind, int length);
int hfh_ref_item_flits(int kind, int length);

/* item under construction */
void hfh_ref_item_begin(int kind, int line, int channel, int epoch, int index,
                        long long timestamp, long long position, long long position_last,
                        int length, int packet_mode, int first, int last, int delivery_drop);
void hfh_ref_item_data(int word, long long value);
void hfh_ref_item_tag(long long tag);
void hfh_ref_item_packet_flits(int flits);

/* ring writer */
void hfh_ref_ring_reset(int ring, int size_log2);
void hfh_ref_ring_push(int ring, int lane, int urgent);
int hfh_ref_ring_pending(int ring, int lane);
unsigned int hfh_ref_ring_write_pointer(int ring);
int hfh_ref_ring_fits(int size_log2, unsigned int write, unsigned int read, int bytes);
int hfh_ref_ring_marker(int ring, unsigned int offset);
int hfh_ref_ring_record(int ring, int lane, unsigned int offset);
long long hfh_ref_ring_word(int ring, int word);
long long hfh_ref_ring_writeback(int ring, unsigned int pointer);

/* fanout queues */
void hfh_ref_fanout_reset(int rings, int channels, int queue_flits);
void hfh_ref_fanout_subscribe(int channel, int ring_mask, long long urgent_low,
                              long long urgent_high);
void hfh_ref_fanout_enable(int ring, int enable);
void hfh_ref_fanout_channel_disable(int channel);
void hfh_ref_fanout_ring_size(int ring, int size_log2);
int hfh_ref_fanout_item(int lane);
int hfh_ref_fanout_need(int ring);
int hfh_ref_fanout_commit(int ring, int accept);
long long hfh_ref_fanout_drops(int ring, int lane);
int hfh_ref_fanout_items(int ring, int lane);
int hfh_ref_fanout_flits(int ring, int lane);
int hfh_ref_fanout_urgent(int ring);
int hfh_ref_fanout_head_bytes(int ring, int lane);
int hfh_ref_fanout_head_flits(int ring, int lane);
int hfh_ref_fanout_reserved(int ring, int lane);
int hfh_ref_fanout_next_bytes(int ring, int lane);
int hfh_ref_fanout_pop(int ring, int lane);
int hfh_ref_flit_sop(void);
int hfh_ref_flit_eop(void);
int hfh_ref_flit_urgent(void);
int hfh_ref_flit_kind(void);
int hfh_ref_flit_line(void);
int hfh_ref_flit_channel(void);
int hfh_ref_flit_epoch(void);
int hfh_ref_flit_item_index(void);
int hfh_ref_flit_length(void);
int hfh_ref_flit_packet_mode(void);
int hfh_ref_flit_first(void);
int hfh_ref_flit_last(void);
int hfh_ref_flit_delivery_drop(void);
int hfh_ref_flit_made_here(void);
long long hfh_ref_flit_timestamp(void);
long long hfh_ref_flit_tag(void);
long long hfh_ref_flit_position(void);
long long hfh_ref_flit_position_last(void);
int hfh_ref_flit_data_bytes(void);
long long hfh_ref_flit_data(int word);

/* scheduler token buckets */
void hfh_ref_sched_reset(int urgent_rate);
void hfh_ref_sched_rates(int ring, int min_rate, int urgent_rate);
void hfh_ref_sched_tick(void);
void hfh_ref_sched_served(int ring, int bytes, int urgent);
long long hfh_ref_sched_urgent_bucket(int ring);
long long hfh_ref_sched_min_bucket(int ring);

/* host side contiguity of records per channel and ring */
void hfh_ref_store_reset(void);
void hfh_ref_store_urgent(int channel, int ring, int kinds);
void hfh_ref_store_item(void);
int hfh_ref_store_record(int ring, long long header, long long position,
                         long long position_last);
long long hfh_ref_store_tag(void);
long long hfh_ref_store_word(int word);

/* host side for every kind, with packet sequencing and epochs */
void hfh_ref_store_keep(void);
void hfh_ref_store_ring_enable(int ring);
void hfh_ref_store_restart(int channel, int ring);
int hfh_ref_store_next(int ring, long long header, long long position, long long position_last);

/* end to end, defined in hfh_ref_top.c */

/* configuration as the driver tasks write it */
void hfh_top_reset(int cells);
void hfh_top_profile(int slot, int header_bytes, int session_offset, int session_bytes,
                     int session_big_endian, int sequence_offset, int sequence_bytes,
                     int sequence_big_endian, int count_offset, int count_bytes,
                     int count_big_endian, int length_offset, int length_bytes,
                     int length_big_endian, int length_adjust, int packet_sequencing,
                     long long first_sequence);
void hfh_top_enable(int global_enable);
void hfh_top_port_enable(int port, int enable);
void hfh_top_tick_period(int cycles);
void hfh_top_origin(long long cycle);
void hfh_top_shadow(int on);
int hfh_top_group_insert(int port, unsigned int address, int udp_port, int channel, int line);
void hfh_top_channel(int channel, int enable, int profile, int arbitration, int recovery,
                     int gap_window, int line_timeout, int reserve_cells, int cap_cells);
void hfh_top_subscribe(int ring, int channel, int urgent_kinds);
void hfh_top_ring_mask(int channel, int mask);
void hfh_top_ring(int ring, int enable);
void hfh_top_relaxed(int ring, int relaxed);

/* feed builder and the MAC side of each frame */
void hfh_top_session(int channel, long long low, int high);
void hfh_top_build_begin(int port, int channel, int line, int profile, long long sequence);
int hfh_top_build_message(int length);
void hfh_top_build_split(int message, int bytes);
int hfh_top_build_end(unsigned int address, int udp_port, int vlan);
int hfh_top_frame_length(int frame);
long long hfh_top_frame_word(int frame, int word);
int hfh_top_frame_messages(int frame);
long long hfh_top_frame_position(int frame, int message);
void hfh_top_frame_beat(int frame, int beat, long long cycle, long long time_ns);
void hfh_top_frame_end(int frame, int mac_error, int status);
int hfh_top_recovery_end(int frame, int delivered, int error);
int hfh_top_gap_lose(int channel, long long first, long long last, long long now);
long long hfh_top_port_frames(int port);
long long hfh_top_port_drops(int port, int reason);

/* records read by the host, compared per ring and channel */
void hfh_top_record_begin(int ring, unsigned int offset, long long aw_cycle, long long aw_time);
void hfh_top_record_word(long long value);
int hfh_top_record_end(void);
int hfh_top_check(long long now, int final);

/* expected statistics and results */
long long hfh_top_stat(int channel, int which);
long long hfh_top_rule_stat(int channel, int which);
int hfh_top_synced(int channel);
int hfh_top_epoch(int channel);
long long hfh_top_expected_position(int channel);
long long hfh_top_records_matched(int ring);
int hfh_top_unread(int ring, int channel);
long long hfh_top_delivery_gaps(int ring);
long long hfh_top_swaps(void);
void hfh_top_warmup(long long cycle);
int hfh_top_latency_count(void);
void hfh_top_measured(int i, int *ring, int *channel, int *line, long long *position,
                      long long *arrival, long long *aw_cycle);
long long hfh_top_latency_at(int permille);
long long hfh_top_latency_above(long long limit);

#ifdef __cplusplus
}
#endif

#endif
