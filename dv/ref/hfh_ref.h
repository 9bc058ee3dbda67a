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

#ifdef __cplusplus
}
#endif

#endif
