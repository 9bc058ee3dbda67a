#include "hfh_ref.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define TOP_PORTS 4
#define TOP_CHANNELS 64
#define TOP_RINGS 16
#define TOP_SCRATCH_RING 16
#define TOP_MAX_MESSAGE 4096
#define TOP_MAX_FRAME 9018
#define TOP_MAX_RECORD (24 + TOP_MAX_MESSAGE + 8)
#define TOP_MAX_GAPS 4
#define TOP_NEAR_TIE 2
#define TOP_HELD_DEPTH TOP_MAX_CELLS
#define TOP_DROP_REASONS 12
#define TOP_MAX_CELLS 16384
#define TOP_CELL_BYTES 64

enum {
  KIND_MESSAGE = 0x1,
  KIND_HEARTBEAT = 0x2,
  KIND_GAP = 0x3,
  KIND_SESSION = 0x4
};

enum { LINE_A = 0, LINE_B = 1, LINE_BLOCK = 3 };

enum { ARB_AB = 0, ARB_A_ONLY = 1, ARB_B_ONLY = 2 };

enum { RECOVER_NONE = 2 };

enum { FRAME_NORMAL = 0, FRAME_DISCARDED = 1 };

#define TOP_TIME(cycle) (1000000000ull + (uint64_t)(cycle) * 3125u / 1000u)
#define TOP_QUIET_CYCLES 1000

static void top_fail(const char *what) {
  fprintf(stderr, "hfh_ref_top: %s\n", what);
  fflush(stderr);
  abort();
}

static void *top_grow(void *array, int *capacity, int count, size_t element) {
  if (count < *capacity) return array;
  *capacity = *capacity ? 2 * *capacity : 256;
  array = realloc(array, (size_t)*capacity * element);
  if (!array) top_fail("out of memory");
  return array;
}

static void put_field(uint8_t *bytes, int width, int big_endian, uint64_t value) {
  for (int i = 0; i < width; i++) {
    uint8_t byte = (uint8_t)(value >> (8 * i));
    if (big_endian)
      bytes[width - 1 - i] = byte;
    else
      bytes[i] = byte;
  }
}

static uint64_t get64(const uint8_t *bytes) {
  uint64_t value = 0;
  for (int i = 7; i >= 0; i--) value = (value << 8) | bytes[i];
  return value;
}

/* configuration as the driver tasks wrote it */

struct top_profile {
  int header_bytes;
  int session_offset;
  int session_bytes;
  int sequence_offset;
  int sequence_bytes;
  int sequence_big_endian;
  int count_offset;
  int count_bytes;
  int count_big_endian;
  int length_offset;
  int length_bytes;
  int length_big_endian;
  int length_adjust;
  int packet_sequencing;
  uint64_t first_sequence;
};

struct top_channel_cfg {
  int enable;
  int profile;
  int arbitration;
  int recovery;
  int gap_window;
  int reserve_cells;
  int cap_cells;
  uint32_t ring_mask;
  uint8_t urgent_kinds[TOP_RINGS];
};

/* feed side: one built frame and its messages */

struct top_message {
  int kind;
  uint64_t position;
  int index;
  int length;
  int start;
  int end;
  int first;
  int last;
};

struct top_frame {
  int port;
  int channel;
  int line;
  int length;
  int payload_offset;
  int profile;
  uint8_t session[10];
  uint8_t *bytes;
  int messages;
  struct top_message *message;
  long long *beat_cycle;
  int beats_seen;
  uint64_t sof_time;
  long long sof_cycle;
  int ended;
  int accepted;
  /* whole messages before a FRAME_SPLIT cut, or -1 */
  int split;
  /* a response frame of the recovery stream, its packet after the 16-byte header */
  int recovery;
  int stream_offset;
  int stream_last_beat;
};

/* one arrival at sequencing: a message or heartbeat of a frame */

struct top_event {
  long long cycle;
  int port;
  long serial;
  int frame;
  int message;
  int abort;
};

/* a message copy held by the model, by channel and position */

struct top_copy {
  int valid;
  uint64_t position;
  int frame;
  int message;
  int cells;
};

struct top_gap {
  uint64_t first;
  uint64_t last;
  long long opened;
  uint64_t opened_time;
  int lost;
};

struct top_pending {
  int frame;
  int message;
  int cells;
};

struct top_channel {
  int synced;
  uint64_t expected;
  uint64_t high;
  int epoch;
  uint8_t session[10];
  int heartbeat_done;
  int gaps;
  struct top_gap gap[TOP_MAX_GAPS];
  struct top_copy *held;
  int open_frame[2];
  struct top_pending *pending;
  int pending_count;
  int pending_capacity;
  /* reorder buffer use and the settings in force */
  int cells;
  int reserve;
  int cap;
  /* statistics */
  long messages;
  long dup[2];
  long gaps_opened;
  long lost;
  long refused;
  long delivered_line[2];
  long copies_line[2];
};

/* records, expected and seen, per ring and channel */

struct top_record {
  int kind;
  uint64_t position;
  uint64_t position_last;
  int bytes;
  uint8_t data[TOP_MAX_RECORD];
  int exact_time;
  int optional;
  uint64_t time_low;
  int frame;
  int message;
  int seq_item;
  int crossed;
  struct top_record *alternate;
  long long aw_cycle;
  uint64_t aw_time;
  unsigned int offset;
};

/* one measured message record, for the stage monitor of the testbench */
struct top_measured {
  int ring;
  int channel;
  int line;
  uint64_t position;
  long long arrival;
  long long aw_cycle;
};

struct top_list {
  struct top_record **entry;
  int head;
  int count;
  int capacity;
};

static struct {
  struct top_profile profile[HFH_REF_PROFILES];
  struct top_channel_cfg cfg[TOP_CHANNELS];
  struct top_channel state[TOP_CHANNELS];
  int ring_enabled[TOP_RINGS];
  int ring_relaxed[TOP_RINGS];
  int global_enable;
  int port_enable[TOP_PORTS];
  int channel_ports[TOP_CHANNELS][TOP_PORTS];
  uint8_t session[TOP_CHANNELS][10];
  int tick_period;
  /* frames */
  struct top_frame *frame;
  int frames;
  int frame_capacity;
  int building;
  struct top_frame build;
  int build_count;
  uint64_t build_sequence;
  uint8_t build_payload[TOP_MAX_FRAME];
  int build_bytes;
  /* arrivals not yet judged */
  struct top_event *event;
  int events;
  int event_capacity;
  long serial;
  /* records */
  struct top_list expected[TOP_RINGS][TOP_CHANNELS];
  struct top_list seen[TOP_RINGS][TOP_CHANNELS];
  struct top_record incoming;
  int incoming_ring;
  int incoming_words;
  /* port statistics */
  long port_frames[TOP_PORTS];
  long port_drops[TOP_PORTS][TOP_DROP_REASONS];
  /* latency */
  long long *latency;
  int latencies;
  int latency_capacity;
  struct top_measured *measured;
  int measured_capacity;
  long long warmup_cycle;
  long swaps;
  long long next_tick;
  long long last_event_cycle;
  int items_taken[TOP_CHANNELS];
  long dup_adjust[TOP_CHANNELS][2];
  struct top_list shadow[TOP_RINGS][TOP_CHANNELS];
  int shadow_on;
  long delivery_gaps[TOP_RINGS];
  long records_matched[TOP_RINGS];
  int errors;
  int cells;
} top;

static void list_push(struct top_list *list, struct top_record *record) {
  if (list->head > 0 && list->head == list->count) {
    list->head = 0;
    list->count = 0;
  }
  list->entry = (struct top_record **)top_grow(list->entry, &list->capacity, list->count,
                                                sizeof(*list->entry));
  list->entry[list->count++] = record;
}

static int list_size(const struct top_list *list) { return list->count - list->head; }

static struct top_record *list_front(const struct top_list *list) {
  return list->head < list->count ? list->entry[list->head] : NULL;
}

static void record_free(struct top_record *record) {
  if (!record) return;
  free(record->alternate);
  free(record);
}

static void list_pop(struct top_list *list) {
  if (list->head < list->count) record_free(list->entry[list->head++]);
}

static void list_clear(struct top_list *list) {
  while (list->head < list->count) list_pop(list);
  list->head = 0;
  list->count = 0;
}

static void channel_clear(int channel) {
  struct top_channel *c = &top.state[channel];
  struct top_copy *held = c->held;
  struct top_pending *pending = c->pending;
  int capacity = c->pending_capacity;
  if (!held) {
    held = (struct top_copy *)calloc(TOP_HELD_DEPTH, sizeof(*held));
    if (!held) top_fail("out of memory");
  }
  memset(held, 0, TOP_HELD_DEPTH * sizeof(*held));
  memset(c, 0, sizeof(*c));
  c->held = held;
  c->pending = pending;
  c->pending_capacity = capacity;
  c->open_frame[0] = -1;
  c->open_frame[1] = -1;
}

/* block reset: configuration, tables, state and statistics start afresh, with the cell count of
   the configuration under test */
void hfh_top_reset(int cells) {
  if (cells <= 0 || cells > TOP_MAX_CELLS) {
    fprintf(stderr, "hfh_top_reset: %d cells, the model holds 1 to %d\n", cells, TOP_MAX_CELLS);
    abort();
  }
  top.cells = cells;
  for (int r = 0; r < TOP_RINGS; r++)
    for (int c = 0; c < TOP_CHANNELS; c++) {
      list_clear(&top.expected[r][c]);
      list_clear(&top.seen[r][c]);
      list_clear(&top.shadow[r][c]);
    }
  top.events = 0;
  memset(top.items_taken, 0, sizeof(top.items_taken));
  memset(top.dup_adjust, 0, sizeof(top.dup_adjust));
  top.next_tick = -1;
  top.shadow_on = 1;
  hfh_ref_seq_reset(TOP_CHANNELS, cells);
  hfh_ref_seq_tie_window(TOP_NEAR_TIE);
  memset(top.cfg, 0, sizeof(top.cfg));
  memset(top.ring_enabled, 0, sizeof(top.ring_enabled));
  memset(top.channel_ports, 0, sizeof(top.channel_ports));
  memset(top.port_frames, 0, sizeof(top.port_frames));
  memset(top.port_drops, 0, sizeof(top.port_drops));
  memset(top.port_enable, 0, sizeof(top.port_enable));
  memset(top.delivery_gaps, 0, sizeof(top.delivery_gaps));
  top.global_enable = 0;
  top.tick_period = 320;
  for (int c = 0; c < TOP_CHANNELS; c++) channel_clear(c);
  for (int p = 0; p < TOP_PORTS; p++) hfh_ref_group_reset(p);
  top.building = 0;
}

/* configuration */

void hfh_top_profile(int slot, int header_bytes, int session_offset, int session_bytes,
                     int session_big_endian, int sequence_offset, int sequence_bytes,
                     int sequence_big_endian, int count_offset, int count_bytes,
                     int count_big_endian, int length_offset, int length_bytes,
                     int length_big_endian, int length_adjust, int packet_sequencing,
                     long long first_sequence) {
  struct top_profile *p;
  if (slot < 0 || slot >= HFH_REF_PROFILES) top_fail("profile out of range");
  p = &top.profile[slot];
  p->header_bytes = header_bytes;
  p->session_offset = session_offset;
  p->session_bytes = session_bytes;
  p->sequence_offset = sequence_offset;
  p->sequence_bytes = sequence_bytes;
  p->sequence_big_endian = sequence_big_endian;
  p->count_offset = count_offset;
  p->count_bytes = count_bytes;
  p->count_big_endian = count_big_endian;
  p->length_offset = length_offset;
  p->length_bytes = length_bytes;
  p->length_big_endian = length_big_endian;
  p->length_adjust = (int16_t)length_adjust;
  p->packet_sequencing = packet_sequencing;
  p->first_sequence = (uint64_t)first_sequence;
  hfh_ref_profile_set(slot, header_bytes, session_offset, session_bytes, session_big_endian,
                      sequence_offset, sequence_bytes, sequence_big_endian, count_offset,
                      count_bytes, count_big_endian, length_offset, length_bytes,
                      length_big_endian, length_adjust, packet_sequencing, first_sequence);
  hfh_ref_seq_profile(slot, sequence_bytes, packet_sequencing, first_sequence);
}

void hfh_top_enable(int global_enable) { top.global_enable = global_enable; }

void hfh_top_port_enable(int port, int enable) { top.port_enable[port] = enable; }

void hfh_top_tick_period(int cycles) { top.tick_period = cycles; }

/* the first cycle out of reset, where the tick counter starts */
void hfh_top_origin(long long cycle) {
  top.next_tick = cycle + top.tick_period;
  top.last_event_cycle = cycle;
}

/* the top-level rule for single-session feeds is checked against the sequencing model */
void hfh_top_shadow(int on) { top.shadow_on = on; }

/* group insert with the pair rule of the register block, returns the expected status */
int hfh_top_group_insert(int port, unsigned int address, int udp_port, int channel, int line) {
  int other = port < 2 ? 2 : 0;
  int status;
  if (top.channel_ports[channel][other] || top.channel_ports[channel][other + 1]) return 4;
  status = hfh_ref_group_command(port, HFH_REF_GROUP_INSERT, address, udp_port, channel, line);
  if (status == HFH_REF_GROUP_OK) top.channel_ports[channel][port]++;
  return status;
}

/*
 * the buffer quota of the top-level rule: a hold is granted within the channel's reservation, and
 * above it only while the growth of the committed count fits the total and the use stays within
 * reserve plus cap
 */
static int shadow_cells_of(int length) {
  int cells = (length + TOP_CELL_BYTES - 1) / TOP_CELL_BYTES;
  return cells < 1 ? 1 : cells;
}

static long shadow_committed(void) {
  long total = 0;
  for (int k = 0; k < TOP_CHANNELS; k++) {
    struct top_channel *o = &top.state[k];
    total += o->cells > o->reserve ? o->cells : o->reserve;
  }
  return total;
}

/* a raise applies at the commit, a lowering once the use has fallen to it */
static void shadow_settle(int channel, int at_commit) {
  struct top_channel *c = &top.state[channel];
  struct top_channel_cfg *cfg = &top.cfg[channel];
  if (at_commit && cfg->reserve_cells > c->reserve) c->reserve = cfg->reserve_cells;
  if (at_commit && cfg->cap_cells > c->cap) c->cap = cfg->cap_cells;
  if (c->reserve > cfg->reserve_cells) {
    int next = c->cells < c->reserve ? c->cells : c->reserve;
    c->reserve = next > cfg->reserve_cells ? next : cfg->reserve_cells;
  }
  if (c->cap > cfg->cap_cells) {
    int above = c->cells > c->reserve ? c->cells - c->reserve : 0;
    int next = above < c->cap ? above : c->cap;
    c->cap = next > cfg->cap_cells ? next : cfg->cap_cells;
  }
}

static int shadow_take(int channel, int length) {
  struct top_channel *c = &top.state[channel];
  int cells = shadow_cells_of(length);
  int floor = c->cells > c->reserve ? c->cells : c->reserve;
  int wanted = c->cells + cells;
  int growth = (wanted > c->reserve ? wanted : c->reserve) - floor;
  if (wanted > c->reserve && (wanted > c->reserve + c->cap || shadow_committed() + growth > top.cells))
    return 0;
  c->cells = wanted;
  return cells;
}

static void shadow_give(int channel, int *cells) {
  top.state[channel].cells -= *cells;
  *cells = 0;
  shadow_settle(channel, 0);
}

/* a disabled channel's held messages are discarded and their cells freed */
static void shadow_flush(int channel) {
  struct top_channel *c = &top.state[channel];
  if (!c->held) return;
  for (int i = 0; i < TOP_HELD_DEPTH; i++) c->held[i].valid = 0;
  c->pending_count = 0;
  c->cells = 0;
}

void hfh_top_channel(int channel, int enable, int profile, int arbitration, int recovery,
                     int gap_window, int line_timeout, int reserve_cells, int cap_cells) {
  struct top_channel_cfg *cfg = &top.cfg[channel];
  hfh_ref_seq_commit(channel, enable, profile, arbitration, recovery, gap_window, line_timeout,
                     reserve_cells, cap_cells);
  if (enable && !cfg->enable) channel_clear(channel);
  if (!enable && cfg->enable) shadow_flush(channel);
  cfg->reserve_cells = reserve_cells;
  cfg->cap_cells = cap_cells;
  shadow_settle(channel, 1);
  cfg->enable = enable;
  cfg->profile = profile;
  cfg->arbitration = arbitration;
  cfg->recovery = recovery;
  cfg->gap_window = gap_window;
}

/* the request ring carries no channel's records, so the model keeps data rings only */
void hfh_top_subscribe(int ring, int channel, int urgent_kinds) {
  if (ring < 0 || ring >= TOP_RINGS || channel < 0 || channel >= TOP_CHANNELS) return;
  top.cfg[channel].ring_mask |= 1u << ring;
  top.cfg[channel].urgent_kinds[ring] = (uint8_t)urgent_kinds;
}

/* a subscription rewritten whole, as a write of RING_MASK does */
void hfh_top_ring_mask(int channel, int mask) { top.cfg[channel].ring_mask = (uint32_t)mask & 0xffffu; }

void hfh_top_ring(int ring, int enable) {
  if (ring >= 0 && ring < TOP_RINGS) top.ring_enabled[ring] = enable;
}

/* a delivery drop in this ring is accepted when its GAP record names the missed range */
void hfh_top_relaxed(int ring, int relaxed) {
  if (ring >= 0 && ring < TOP_RINGS) top.ring_relaxed[ring] = relaxed;
}

/* feed builder */

void hfh_top_session(int channel, long long low, int high) {
  for (int i = 0; i < 8; i++) top.session[channel][i] = (uint8_t)((uint64_t)low >> (8 * i));
  top.session[channel][8] = (uint8_t)high;
  top.session[channel][9] = (uint8_t)(high >> 8);
}

static uint8_t message_byte(int channel, const uint8_t *session, uint64_t position, int offset) {
  uint64_t x = position * 0x9E3779B97F4A7C15ull ^ ((uint64_t)channel << 56) ^
               ((uint64_t)(unsigned)offset * 0xC2B2AE3D27D4EB4Full) ^ get64(session);
  x ^= x >> 29;
  x *= 0xBF58476D1CE4E5B9ull;
  x ^= x >> 32;
  return (uint8_t)x;
}

static uint64_t position_mask(int sequence_bytes) {
  return sequence_bytes >= 8 ? ~(uint64_t)0 : (((uint64_t)1 << (8 * sequence_bytes)) - 1);
}

void hfh_top_build_begin(int port, int channel, int line, int profile, long long sequence) {
  struct top_profile *p = &top.profile[profile];
  memset(&top.build, 0, sizeof(top.build));
  top.build.port = port;
  top.build.channel = channel;
  top.build.line = line;
  top.build.profile = profile;
  memcpy(top.build.session, top.session[channel], 10);
  top.build_count = 0;
  top.build_sequence = (uint64_t)sequence;
  memset(top.build_payload, 0, sizeof(top.build_payload));
  for (int i = 0; i < p->header_bytes; i++) top.build_payload[i] = (uint8_t)(0x40 + i);
  for (int i = 0; i < p->session_bytes; i++)
    top.build_payload[p->session_offset + i] = top.build.session[i];
  put_field(top.build_payload + p->sequence_offset, p->sequence_bytes, p->sequence_big_endian,
            (uint64_t)sequence);
  top.build_bytes = p->header_bytes;
  top.build.message = NULL;
  top.build.split = -1;
  top.building = 1;
}

/* appends one message of length bytes, 0 when the length field cannot carry it */
int hfh_top_build_message(int length) {
  struct top_profile *p = &top.profile[top.build.profile];
  int field = length - p->length_adjust;
  int limit = p->length_bytes == 1 ? 0xFF : 0xFFFF;
  uint64_t position;
  uint8_t *bytes = top.build_payload + top.build_bytes;
  struct top_message *m;
  int capacity = top.build_count;
  if (!top.building) top_fail("message outside a frame");
  if (field < 0 || field > limit || length > TOP_MAX_MESSAGE ||
      length < p->length_offset + p->length_bytes)
    return 0;
  if (top.build_bytes + length + 64 > TOP_MAX_FRAME) return 0;
  position = p->packet_sequencing ? top.build_sequence
                                  : (top.build_sequence + (uint64_t)top.build_count);
  position &= position_mask(p->sequence_bytes);
  for (int i = 0; i < length; i++)
    bytes[i] = message_byte(top.build.channel, top.build.session, position, i);
  put_field(bytes + p->length_offset, p->length_bytes, p->length_big_endian, (uint64_t)field);
  top.build.message =
      (struct top_message *)realloc(top.build.message, sizeof(*m) * (size_t)(capacity + 1));
  m = &top.build.message[top.build_count];
  memset(m, 0, sizeof(*m));
  m->kind = KIND_MESSAGE;
  m->position = position;
  m->index = top.build_count;
  m->length = length;
  m->start = top.build_bytes;
  m->end = top.build_bytes + length - 1;
  m->first = top.build_count == 0;
  top.build_bytes += length;
  top.build_count++;
  return 1;
}

/* the payload ends bytes into message, which framing reports as FRAME_SPLIT */
void hfh_top_build_split(int message, int bytes) {
  struct top_message *m;
  if (!top.building || message < 0 || message >= top.build_count) top_fail("split outside a message");
  m = &top.build.message[message];
  if (bytes < 0 || bytes >= m->length) top_fail("split outside a message");
  top.build.split = message;
  top.build_bytes = m->start + bytes;
}

static void put16(uint8_t *bytes, int value) {
  bytes[0] = (uint8_t)(value >> 8);
  bytes[1] = (uint8_t)value;
}

/* wraps the payload in Ethernet, an optional 802.1Q tag, IPv4 and UDP, returns the frame id */
int hfh_top_build_end(unsigned int address, int udp_port, int vlan) {
  struct top_profile *p = &top.profile[top.build.profile];
  struct top_frame *f;
  int l2 = vlan ? 18 : 14;
  int udp_length;
  int length;
  uint8_t *b;
  uint8_t *ip;
  uint32_t sum = 0;
  if (!top.building) top_fail("frame end outside a frame");
  top.building = 0;
  if (p->count_bytes > 0)
    put_field(top.build_payload + p->count_offset, p->count_bytes, p->count_big_endian,
              (uint64_t)top.build_count);
  if (top.build_count == 0) {
    top.build.message = (struct top_message *)calloc(1, sizeof(struct top_message));
    top.build.message[0].kind = KIND_HEARTBEAT;
    top.build.message[0].position = top.build_sequence & position_mask(p->sequence_bytes);
    top.build.message[0].start = top.build_bytes;
    top.build.message[0].end = top.build_bytes - 1;
    top.build.message[0].first = 1;
    top.build_count = 1;
  }
  top.build.message[top.build_count - 1].last = 1;
  top.build.messages = top.build_count;

  udp_length = 8 + top.build_bytes;
  length = l2 + 20 + udp_length;
  if (length < 60) length = 60;
  b = (uint8_t *)calloc((size_t)length, 1);
  b[0] = 0x01;
  b[1] = 0x00;
  b[2] = 0x5e;
  b[3] = (uint8_t)((address >> 16) & 0x7f);
  b[4] = (uint8_t)(address >> 8);
  b[5] = (uint8_t)address;
  b[6] = 0x02;
  b[7] = 0x48;
  b[8] = 0x46;
  b[9] = 0x00;
  b[10] = 0x00;
  b[11] = (uint8_t)top.build.port;
  if (vlan) {
    put16(b + 12, 0x8100);
    put16(b + 14, vlan & 0x0fff);
  }
  put16(b + l2 - 2, 0x0800);
  ip = b + l2;
  ip[0] = 0x45;
  put16(ip + 2, 20 + udp_length);
  put16(ip + 4, (int)(top.frames & 0xffff));
  put16(ip + 6, 0x4000);
  ip[8] = 64;
  ip[9] = 17;
  ip[12] = 10;
  ip[13] = 0;
  ip[14] = (uint8_t)top.build.port;
  ip[15] = (uint8_t)(top.build.channel + 1);
  ip[16] = (uint8_t)(address >> 24);
  ip[17] = (uint8_t)(address >> 16);
  ip[18] = (uint8_t)(address >> 8);
  ip[19] = (uint8_t)address;
  for (int i = 0; i < 20; i += 2) sum += (uint32_t)((ip[i] << 8) | ip[i + 1]);
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  put16(ip + 10, (int)(~sum & 0xffff));
  put16(ip + 20, 40000 + top.build.channel);
  put16(ip + 22, udp_port);
  put16(ip + 24, udp_length);
  memcpy(ip + 28, top.build_payload, (size_t)top.build_bytes);

  top.frame = (struct top_frame *)top_grow(top.frame, &top.frame_capacity, top.frames,
                                           sizeof(*top.frame));
  f = &top.frame[top.frames];
  *f = top.build;
  f->bytes = b;
  f->length = length;
  f->payload_offset = l2 + 28;
  f->stream_offset = f->payload_offset;
  f->stream_last_beat = (length - 1) / 16;
  f->beat_cycle = (long long *)calloc((size_t)(length + 15) / 16, sizeof(long long));
  top.build.message = NULL;
  return top.frames++;
}

int hfh_top_frame_length(int frame) { return top.frame[frame].length; }

long long hfh_top_frame_word(int frame, int word) {
  struct top_frame *f = &top.frame[frame];
  uint64_t value = 0;
  for (int i = 7; i >= 0; i--) {
    int offset = 8 * word + i;
    value = (value << 8) | (offset < f->length ? f->bytes[offset] : 0);
  }
  return (long long)value;
}

int hfh_top_frame_messages(int frame) {
  return top.frame[frame].message[0].kind == KIND_HEARTBEAT ? 0 : top.frame[frame].messages;
}

long long hfh_top_frame_position(int frame, int message) {
  return (long long)top.frame[frame].message[message].position;
}

/* the MAC accepted a beat of the frame */
void hfh_top_frame_beat(int frame, int beat, long long cycle, long long time_ns) {
  struct top_frame *f = &top.frame[frame];
  if (beat == 0) {
    f->sof_cycle = cycle;
    f->sof_time = (uint64_t)time_ns;
  }
  f->beat_cycle[beat] = cycle;
  f->beats_seen = beat + 1;
}

static void event_push(int frame, int message) {
  struct top_frame *f = &top.frame[frame];
  struct top_event *e;
  int end = f->stream_offset + f->message[message].end;
  top.event = (struct top_event *)top_grow(top.event, &top.event_capacity, top.events,
                                           sizeof(*top.event));
  e = &top.event[top.events++];
  if (end < f->stream_offset) end = f->stream_offset;
  e->cycle = f->beat_cycle[end / 16];
  e->port = f->port;
  e->serial = top.serial++;
  e->frame = frame;
  e->message = message;
  e->abort = 0;
}

/* the aborted descriptor of a packet cut after some of its messages were released */
static void abort_push(int frame) {
  struct top_frame *f = &top.frame[frame];
  struct top_event *e;
  top.event = (struct top_event *)top_grow(top.event, &top.event_capacity, top.events,
                                           sizeof(*top.event));
  e = &top.event[top.events++];
  e->cycle = f->beat_cycle[f->stream_last_beat];
  e->port = f->port;
  e->serial = top.serial++;
  e->frame = frame;
  e->message = -1;
  e->abort = 1;
}

/*
 * the last beat of the frame was accepted; status FRAME_DISCARDED marks the frame a port
 * throws away after reset, which is counted nowhere
 */
void hfh_top_frame_end(int frame, int mac_error, int status) {
  struct top_frame *f = &top.frame[frame];
  int port = f->port;
  if (f->beats_seen * 16 < f->length) top_fail("frame ended before its last beat");
  f->ended = 1;
  if (status == FRAME_DISCARDED) return;
  if (!top.global_enable || !top.port_enable[port]) {
    top.port_drops[port][HFH_REF_DROP_DISABLED]++;
    return;
  }
  {
    const uint8_t *ip = f->bytes + (f->payload_offset - 28);
    unsigned int address = ((unsigned)ip[16] << 24) | ((unsigned)ip[17] << 16) |
                           ((unsigned)ip[18] << 8) | ip[19];
    int udp_port = (ip[22] << 8) | ip[23];
    if (hfh_ref_group_command(port, HFH_REF_GROUP_LOOKUP, address, udp_port, 0, 0) !=
        HFH_REF_GROUP_OK) {
      top.port_drops[port][mac_error ? HFH_REF_DROP_MAC_ERROR : HFH_REF_DROP_NO_GROUP]++;
      return;
    }
    f->channel = hfh_ref_group_rsp_channel(port);
    f->line = hfh_ref_group_rsp_line(port);
  }
  if (mac_error) {
    /*
     * payload is forwarded as it arrives, so the messages that end before the payload beat
     * holding the error stand, and the packet closes with an abort when there is one
     */
    const uint8_t *udp = f->bytes + (f->payload_offset - 8);
    int payload = ((udp[4] << 8) | udp[5]) - 8;
    int error_start = ((payload - 1) / 16) * 16;
    int released = 0;
    top.port_drops[port][HFH_REF_DROP_MAC_ERROR]++;
    if (f->message[0].kind == KIND_HEARTBEAT) return;
    while (released < f->messages && f->message[released].end < error_start) released++;
    for (int m = 0; m < released; m++) event_push(frame, m);
    if (released > 0) abort_push(frame);
    return;
  }
  top.port_frames[port]++;
  f->accepted = 1;
  if (f->split >= 0) {
    top.port_drops[port][HFH_REF_DROP_FRAME_SPLIT]++;
    for (int m = 0; m < f->split; m++) event_push(frame, m);
    if (f->split > 0) abort_push(frame);
    return;
  }
  for (int m = 0; m < f->messages; m++) event_push(frame, m);
}

/*
 * A response frame whose beats went through hfh_top_frame_beat ended after delivered bytes of its
 * packet. With error set (tuser on the last beat, or a frame short of its packet length) the
 * messages that end before the last beat stand and the packet closes with an abort. Returns the
 * messages released.
 */
int hfh_top_recovery_end(int frame, int delivered, int error) {
  struct top_frame *f = &top.frame[frame];
  int released = 0;
  f->recovery = 1;
  f->line = HFH_REF_SEQ_LINE_R;
  f->port = HFH_REF_RECOVERY_PORT;
  f->stream_offset = 16;
  f->stream_last_beat = (16 + delivered - 1) / 16;
  f->ended = 1;
  if (f->message[0].kind == KIND_HEARTBEAT) {
    if (!error) event_push(frame, 0);
    return 0;
  }
  while (released < f->messages && f->message[released].end < delivered &&
         (!error || (16 + f->message[released].end) / 16 < f->stream_last_beat))
    released++;
  for (int m = 0; m < released; m++) event_push(frame, m);
  if (error && released > 0 && released < f->messages) abort_push(frame);
  return released;
}

long long hfh_top_port_frames(int port) { return top.port_frames[port]; }

long long hfh_top_port_drops(int port, int reason) { return top.port_drops[port][reason]; }

/* sequencing with loss-free or lost-on-both-lines feeds of one session */

static struct top_message *message_of(int frame, int message) {
  return &top.frame[frame].message[message];
}

static uint8_t urgent_bit(int channel, int ring, int kind) {
  return (top.cfg[channel].urgent_kinds[ring] >> kind) & 1;
}

static struct top_record *record_new(int channel, int ring, int kind, int line, int epoch,
                                     int index, uint64_t time, uint64_t position,
                                     uint64_t position_last, int length, int first, int last,
                                     const uint8_t *payload, int payload_bytes) {
  struct top_record *r = (struct top_record *)calloc(1, sizeof(*r));
  struct top_profile *p = &top.profile[top.cfg[channel].profile];
  int words;
  hfh_ref_item_begin(kind, line, channel, epoch, index, (long long)time, (long long)position,
                     (long long)position_last, length, p->packet_sequencing, first, last, 0);
  for (int w = 0; 8 * w < payload_bytes; w++) {
    uint8_t word[8] = {0};
    for (int i = 0; i < 8 && 8 * w + i < payload_bytes; i++) word[i] = payload[8 * w + i];
    hfh_ref_item_data(w, (long long)get64(word));
  }
  hfh_ref_ring_reset(TOP_SCRATCH_RING, 30);
  hfh_ref_ring_push(TOP_SCRATCH_RING, 0, urgent_bit(channel, ring, kind));
  r->bytes = hfh_ref_ring_record(TOP_SCRATCH_RING, 0, 0);
  if (r->bytes <= 0 || r->bytes > TOP_MAX_RECORD) top_fail("record layout refused an item");
  words = r->bytes / 8;
  for (int w = 0; w < words; w++) {
    uint64_t value = (uint64_t)hfh_ref_ring_word(TOP_SCRATCH_RING, w);
    for (int i = 0; i < 8; i++) r->data[8 * w + i] = (uint8_t)(value >> (8 * i));
  }
  r->kind = kind;
  r->position = position;
  r->position_last = position_last;
  r->exact_time = kind == KIND_MESSAGE || kind == KIND_HEARTBEAT;
  r->time_low = time;
  r->frame = -1;
  r->message = -1;
  r->optional = 0;
  return r;
}

static int current_event = -1;

static struct top_record *copy_record(int channel, int ring, int kind, int frame, int message) {
  struct top_channel *c = &top.state[channel];
  struct top_frame *f = &top.frame[frame];
  struct top_message *m = &f->message[message];
  struct top_record *r =
      record_new(channel, ring, kind, f->line, c->epoch, kind == KIND_MESSAGE ? m->index : 0,
                 f->sof_time, m->position, 0, m->length, m->first, m->last,
                 f->bytes + f->payload_offset + m->start, kind == KIND_MESSAGE ? m->length : 0);
  r->frame = frame;
  r->message = message;
  return r;
}

/*
 * the copy of the same position on the other line that completed within the near tie of
 * the arrival being judged, because ingress can turn such a pair around
 */
static int near_tie(int frame, int message, int *other_message) {
  struct top_event *e;
  struct top_frame *f = &top.frame[frame];
  struct top_message *m = &f->message[message];
  if (current_event < 0) return -1;
  e = &top.event[current_event];
  if (e->frame != frame || e->message != message) return -1;
  for (int k = 0; k < top.events; k++) {
    struct top_event *o = &top.event[k];
    struct top_frame *g = &top.frame[o->frame];
    struct top_message *n = &g->message[o->message];
    long long distance = o->cycle - e->cycle;
    if (k == current_event || distance < -TOP_NEAR_TIE || distance > TOP_NEAR_TIE) continue;
    if (g->channel == f->channel && g->line != f->line && n->kind == m->kind &&
        n->position == m->position) {
      *other_message = o->message;
      return o->frame;
    }
  }
  return -1;
}

/* an item released by the channel goes to every enabled ring in its mask */
static void release(int channel, int kind, int frame, int message, uint64_t position,
                    uint64_t position_last, uint64_t time_low) {
  struct top_channel *c = &top.state[channel];
  uint32_t mask = top.cfg[channel].ring_mask;
  int other_message = -1;
  int other = -1;
  if (kind == KIND_MESSAGE || kind == KIND_HEARTBEAT) other = near_tie(frame, message, &other_message);
  for (int ring = 0; ring < TOP_RINGS; ring++) {
    struct top_record *r;
    if (!(mask & (1u << ring)) || !top.ring_enabled[ring]) continue;
    if (kind == KIND_MESSAGE || kind == KIND_HEARTBEAT) {
      r = copy_record(channel, ring, kind, frame, message);
      if (other >= 0) r->alternate = copy_record(channel, ring, kind, other, other_message);
    } else if (kind == KIND_SESSION) {
      r = record_new(channel, ring, kind, LINE_BLOCK, c->epoch, 0, time_low, position, 0, 10, 0,
                     0, c->session, 10);
    } else {
      r = record_new(channel, ring, kind, LINE_BLOCK, c->epoch, 0, time_low, position,
                     position_last, 0, 0, 0, NULL, 0);
    }
    list_push(&top.shadow[ring][channel], r);
  }
  if (kind == KIND_MESSAGE) {
    c->messages++;
    c->delivered_line[top.frame[frame].line & 1]++;
  }
}

static uint64_t pos_mask_of(int channel) {
  return position_mask(top.profile[top.cfg[channel].profile].sequence_bytes);
}

/* a is below b in the modular order of the channel's positions */
static int below(int channel, uint64_t a, uint64_t b) {
  uint64_t mask = pos_mask_of(channel);
  uint64_t d = (b - a) & mask;
  return d >= 1 && d < (mask >> 1) + 1;
}

static int in_gap(struct top_channel *c, int channel, uint64_t s) {
  for (int g = 0; g < c->gaps; g++)
    if (!below(channel, s, c->gap[g].first) && !below(channel, c->gap[g].last, s)) return g;
  return -1;
}

static struct top_copy *held_at(struct top_channel *c, uint64_t s) {
  return &c->held[s % TOP_HELD_DEPTH];
}

static void advance(int channel, long long cycle);

static void deliver_now(int channel, int frame, int message, long long cycle, int cells) {
  struct top_channel *c = &top.state[channel];
  struct top_message *m = message_of(frame, message);
  uint64_t mask = pos_mask_of(channel);
  int g = in_gap(c, channel, m->position);
  release(channel, KIND_MESSAGE, frame, message, m->position, 0, 0);
  if (cells) shadow_give(channel, &cells);
  if (g >= 0) {
    /* the fill at E shrinks the head gap */
    if (c->gap[g].first == c->gap[g].last) {
      for (int k = g; k + 1 < c->gaps; k++) c->gap[k] = c->gap[k + 1];
      c->gaps--;
    } else {
      c->gap[g].first = (c->gap[g].first + 1) & mask;
    }
  }
  c->expected = (c->expected + 1) & mask;
  if (!below(channel, c->expected, c->high) && c->high != c->expected) c->high = c->expected;
  c->heartbeat_done = 0;
  advance(channel, cycle);
}

/* drains held runs and reports lost head gaps as far as E can move */
static void advance(int channel, long long cycle) {
  struct top_channel *c = &top.state[channel];
  uint64_t mask = pos_mask_of(channel);
  for (;;) {
    struct top_copy *h = held_at(c, c->expected);
    if (h->valid && h->position == c->expected) {
      h->valid = 0;
      release(channel, KIND_MESSAGE, h->frame, h->message, h->position, 0, 0);
      shadow_give(channel, &h->cells);
      c->expected = (c->expected + 1) & mask;
      c->heartbeat_done = 0;
      continue;
    }
    if (c->gaps > 0 && c->gap[0].first == c->expected && c->gap[0].lost) {
      release(channel, KIND_GAP, -1, -1, c->gap[0].first, c->gap[0].last, c->gap[0].opened_time);
      c->lost++;
      c->expected = (c->gap[0].last + 1) & mask;
      for (int k = 0; k + 1 < c->gaps; k++) c->gap[k] = c->gap[k + 1];
      c->gaps--;
      c->heartbeat_done = 0;
      continue;
    }
    break;
  }
  (void)cycle;
}

static void open_gap(int channel, uint64_t first, uint64_t last, long long cycle,
                     uint64_t time) {
  struct top_channel *c = &top.state[channel];
  struct top_gap *g = &c->gap[c->gaps++];
  g->first = first;
  g->last = last;
  g->opened = cycle;
  g->opened_time = time;
  g->lost = top.cfg[channel].gap_window == 0 && top.cfg[channel].recovery == RECOVER_NONE;
  c->gaps_opened++;
}

/*
 * judges a message of the current session, provisional ones at their packet close with the cells
 * they took on arrival; a message the quota refuses is dropped, so its position stays in its gap or
 * above H
 */
static void judge(int channel, int frame, int message, long long cycle, int at_close, int cells) {
  struct top_channel *c = &top.state[channel];
  struct top_message *m = message_of(frame, message);
  int line = top.frame[frame].line & 1;
  uint64_t s = m->position;
  uint64_t mask = pos_mask_of(channel);
  int g = in_gap(c, channel, s);

  if (!c->synced && !at_close) goto provisional;
  if (m->kind == KIND_HEARTBEAT) {
    if (s == c->expected && !c->heartbeat_done) {
      release(channel, KIND_HEARTBEAT, frame, message, s, 0, 0);
      c->heartbeat_done = 1;
    } else if (below(channel, c->high, s)) {
      if (!at_close) goto provisional;
      if (c->gaps == TOP_MAX_GAPS) return;
      open_gap(channel, c->high, (s - 1) & mask, cycle, top.frame[frame].sof_time);
      c->high = s;
    }
    return;
  }

  if (below(channel, s, c->expected) || (below(channel, s, c->high) && g < 0)) {
    c->dup[line]++;
    if (cells) shadow_give(channel, &cells);
    return;
  }
  if (s == c->expected) {
    deliver_now(channel, frame, message, cycle, cells);
    return;
  }
  if (g >= 0) {
    struct top_copy *h = held_at(c, s);
    if (!cells) cells = shadow_take(channel, m->length);
    if (!cells) {
      c->refused++;
      return;
    }
    if (h->valid) top_fail("two copies held at one position");
    h->valid = 1;
    h->position = s;
    h->frame = frame;
    h->message = message;
    h->cells = cells;
    if (c->gap[g].first == s && c->gap[g].last == s) {
      for (int k = g; k + 1 < c->gaps; k++) c->gap[k] = c->gap[k + 1];
      c->gaps--;
    } else if (c->gap[g].first == s) {
      c->gap[g].first = (s + 1) & mask;
    } else if (c->gap[g].last == s) {
      c->gap[g].last = (s - 1) & mask;
    } else {
      if (c->gaps == TOP_MAX_GAPS) {
        h->valid = 0;
        shadow_give(channel, &h->cells);
        c->refused++;
        return;
      }
      for (int k = c->gaps; k > g + 1; k--) c->gap[k] = c->gap[k - 1];
      c->gap[g + 1] = c->gap[g];
      c->gap[g].last = (s - 1) & mask;
      c->gap[g + 1].first = (s + 1) & mask;
      c->gaps++;
    }
    return;
  }
  if (!at_close) goto provisional;
  {
    struct top_copy *h = held_at(c, s);
    if (below(channel, c->high, s)) {
      if (c->gaps == TOP_MAX_GAPS) {
        if (cells) shadow_give(channel, &cells);
        c->refused++;
        return;
      }
      open_gap(channel, c->high, (s - 1) & mask, cycle, top.frame[frame].sof_time);
    }
    if (h->valid) top_fail("held ring of the model is too short");
    h->valid = 1;
    h->position = s;
    h->frame = frame;
    h->message = message;
    h->cells = cells;
    c->high = (s + 1) & mask;
  }
  return;

provisional:
  if (m->kind != KIND_HEARTBEAT) {
    cells = shadow_take(channel, m->length);
    if (!cells) {
      c->refused++;
      return;
    }
  }
  c->pending = (struct top_pending *)top_grow(c->pending, &c->pending_capacity, c->pending_count,
                                              sizeof(*c->pending));
  c->pending[c->pending_count].frame = frame;
  c->pending[c->pending_count].message = message;
  c->pending[c->pending_count].cells = cells;
  c->pending_count++;
}

/* a packet closed without error: its provisional messages are judged in packet order */
static void close_packet(int channel, int frame, long long cycle) {
  struct top_channel *c = &top.state[channel];
  int kept = 0;
  if (!c->synced) {
    struct top_frame *f = &top.frame[frame];
    struct top_profile *p = &top.profile[top.cfg[channel].profile];
    c->synced = 1;
    c->expected = f->message[0].position;
    c->high = c->expected;
    c->epoch = (c->epoch + 1) & 0xff;
    memset(c->session, 0, sizeof(c->session));
    memcpy(c->session, f->session, (size_t)p->session_bytes);
    release(channel, KIND_SESSION, -1, -1, c->expected, 0, f->sof_time);
  }
  for (int i = 0; i < c->pending_count; i++) {
    struct top_pending pending = c->pending[i];
    if (pending.frame != frame) {
      c->pending[kept++] = pending;
      continue;
    }
    judge(channel, pending.frame, pending.message, cycle, 1, pending.cells);
  }
  c->pending_count = kept;
  advance(channel, cycle);
}

/* expiry of the gap windows that fall before a cycle */
static void expire(int channel, long long cycle) {
  struct top_channel *c = &top.state[channel];
  long long window = (long long)top.cfg[channel].gap_window * top.tick_period;
  int changed = 0;
  if (top.cfg[channel].recovery != RECOVER_NONE) return;
  for (int g = 0; g < c->gaps; g++) {
    long long due = c->gap[g].opened + window + top.tick_period;
    if (!c->gap[g].lost && due <= cycle) {
      c->gap[g].lost = 1;
      changed = 1;
    }
  }
  if (changed) advance(channel, cycle);
}

static int event_order(const void *a, const void *b) {
  const struct top_event *x = (const struct top_event *)a;
  const struct top_event *y = (const struct top_event *)b;
  if (x->cycle != y->cycle) return x->cycle < y->cycle ? -1 : 1;
  if (x->port != y->port) return x->port < y->port ? -1 : 1;
  return x->serial < y->serial ? -1 : (x->serial > y->serial);
}

/* items the sequencing model released since the last call become expected records */
static void take_items(int channel, uint64_t time_low) {
  struct top_channel_cfg *cfg = &top.cfg[channel];
  int count = hfh_ref_seq_items(channel);
  for (int i = top.items_taken[channel]; i < count; i++) {
    int kind = hfh_ref_seq_item_kind(channel, i);
    int line = hfh_ref_seq_item_line(channel, i);
    int epoch = hfh_ref_seq_item_epoch(channel, i);
    uint64_t position = (uint64_t)hfh_ref_seq_item_position(channel, i);
    uint64_t position_last = (uint64_t)hfh_ref_seq_item_position_last(channel, i);
    long long tag = hfh_ref_seq_item_tag(channel, i);
    uint8_t session[10];
    uint64_t low = (uint64_t)hfh_ref_seq_item_session_low(channel, i);
    int high = hfh_ref_seq_item_session_high(channel, i);
    for (int k = 0; k < 8; k++) session[k] = (uint8_t)(low >> (8 * k));
    session[8] = (uint8_t)high;
    session[9] = (uint8_t)(high >> 8);
    for (int ring = 0; ring < TOP_RINGS; ring++) {
      struct top_record *r;
      if (!(cfg->ring_mask & (1u << ring)) || !top.ring_enabled[ring]) continue;
      if (kind == KIND_MESSAGE || kind == KIND_HEARTBEAT) {
        int frame = (int)(tag >> 16);
        int message = (int)(tag & 0xffff);
        struct top_frame *f = &top.frame[frame];
        struct top_message *m = &f->message[message];
        r = record_new(channel, ring, kind, line, epoch, hfh_ref_seq_item_index(channel, i),
                       (uint64_t)hfh_ref_seq_item_timestamp(channel, i), position, 0,
                       hfh_ref_seq_item_length(channel, i), hfh_ref_seq_item_first(channel, i),
                       hfh_ref_seq_item_last(channel, i), f->bytes + f->payload_offset + m->start,
                       kind == KIND_MESSAGE ? m->length : 0);
        r->frame = frame;
        r->message = message;
        r->optional = hfh_ref_seq_item_optional(channel, i);
        r->seq_item = i;
      } else if (kind == KIND_SESSION) {
        r = record_new(channel, ring, kind, LINE_BLOCK, epoch, 0, time_low, position, 0, 10, 0, 0,
                       session, 10);
      } else {
        r = record_new(channel, ring, kind, LINE_BLOCK, epoch, 0, time_low, position,
                       position_last, 0, 0, 0, NULL, 0);
      }
      list_push(&top.expected[ring][channel], r);
    }
  }
  top.items_taken[channel] = count;
}

static void tick_until(long long cycle) {
  while (top.next_tick >= 0 && top.next_tick <= cycle) {
    hfh_ref_seq_tick();
    for (int k = 0; k < TOP_CHANNELS; k++) take_items(k, TOP_TIME(top.next_tick - top.tick_period));
    for (int k = 0; k < TOP_CHANNELS; k++) expire(k, top.next_tick);
    top.next_tick += top.tick_period;
  }
}

/*
 * flit bound of a MAC frame's packet (interface specification, Ring queues), from the UDP length
 * and the count field, or without one from the smallest message the length field allows
 */
static int flit_bound(const struct top_frame *f) {
  const struct top_profile *p = &top.profile[f->profile];
  const uint8_t *udp = f->bytes + (f->payload_offset - 8);
  int payload = ((udp[4] << 8) | udp[5]) - 8;
  int flits = (payload + 63) / 64;
  int step = 1;
  if (p->count_bytes > 0) {
    const uint8_t *field = f->bytes + f->payload_offset + p->count_offset;
    int count = 0;
    for (int i = 0; i < p->count_bytes; i++)
      count = (count << 8) | field[p->count_big_endian ? i : p->count_bytes - 1 - i];
    return flits + count;
  }
  while (2 * step <= p->length_offset + p->length_bytes) step *= 2;
  return flits + payload / step;
}

/* judges every arrival reported so far, in arrival order */
static void process(long long now) {
  qsort(top.event, (size_t)top.events, sizeof(*top.event), event_order);
  for (int i = 0; i < top.events; i++) {
    struct top_event *e = &top.event[i];
    struct top_frame *f = &top.frame[e->frame];
    int channel = f->channel;
    struct top_channel_cfg *cfg = &top.cfg[channel];
    struct top_channel *c = &top.state[channel];
    struct top_message *m;
    struct top_profile *p = &top.profile[cfg->profile];
    uint64_t session_low = 0;
    int session_high = 0;
    tick_until(e->cycle);
    if (e->cycle - top.last_event_cycle > TOP_QUIET_CYCLES) hfh_ref_seq_quiet();
    top.last_event_cycle = e->cycle;
    for (int k = 0; k < p->session_bytes && k < 10; k++) {
      if (k < 8)
        session_low |= (uint64_t)f->session[k] << (8 * k);
      else
        session_high |= f->session[k] << (8 * (k - 8));
    }
    if (e->abort) {
      hfh_ref_seq_message(channel, e->port, f->line, HFH_REF_SEQ_ABORT, 0, 0, 0, 0, 0,
                          (long long)session_low, session_high, (long long)f->sof_time, e->cycle,
                          ((long long)e->frame << 16) | 0xffff);
      take_items(channel, TOP_TIME(e->cycle));
      if (top.shadow_on && cfg->enable) top_fail("an aborted packet is not modelled by the top-level rule");
      continue;
    }
    m = message_of(e->frame, e->message);
    if (m->first && e->port < TOP_PORTS && !f->recovery)
      hfh_ref_seq_packet_bound(e->port, flit_bound(f));
    hfh_ref_seq_message(channel, e->port, f->line, m->kind, (long long)m->position, m->index,
                        m->length, m->first, m->last, (long long)session_low, session_high,
                        (long long)f->sof_time, e->cycle,
                        ((long long)e->frame << 16) | e->message);
    take_items(channel, TOP_TIME(e->cycle));

    /* the top-level rule, for the cross-check */
    if (!top.shadow_on || !cfg->enable || f->recovery) continue;
    if ((cfg->arbitration == ARB_A_ONLY && f->line != LINE_A) ||
        (cfg->arbitration == ARB_B_ONLY && f->line != LINE_B))
      continue;
    if (m->kind == KIND_MESSAGE) c->copies_line[f->line & 1]++;
    if (c->synced && memcmp(c->session, f->session, (size_t)p->session_bytes) != 0)
      top_fail("a session change is not modelled by the top-level rule");
    current_event = i;
    judge(channel, e->frame, e->message, e->cycle, 0, 0);
    if (m->last) close_packet(channel, e->frame, e->cycle);
    current_event = -1;
  }
  top.events = 0;
  tick_until(now);
}

/* a recovered gap whose retries are spent, once the arrivals up to now are judged */
int hfh_top_gap_lose(int channel, long long first, long long last, long long now) {
  int found;
  process(now);
  found = hfh_ref_seq_gap_lose(channel, first, last);
  take_items(channel, TOP_TIME(now));
  return found;
}

/*
 * the top-level rule against the sequencing model: the same kinds and positions per ring and
 * channel, heartbeats aside because their delivery can depend on drain timing. The shadow holds
 * only what was judged since the last check, while the model's list keeps every record the host
 * has not read, so records already compared are marked and passed over.
 */
static int cross_check(int ring, int channel) {
  struct top_list *mine = &top.shadow[ring][channel];
  struct top_list *theirs = &top.expected[ring][channel];
  int k = theirs->head;
  int errors = 0;
  for (int i = mine->head; i < mine->count; i++) {
    struct top_record *a = mine->entry[i];
    struct top_record *b = NULL;
    if (a->kind == KIND_HEARTBEAT) continue;
    while (k < theirs->count &&
           (theirs->entry[k]->kind == KIND_HEARTBEAT || theirs->entry[k]->crossed))
      k++;
    if (k < theirs->count) b = theirs->entry[k++];
    if (!b || b->kind != a->kind || b->position != a->position ||
        b->position_last != a->position_last) {
      printf("hfh_ref_top: ring %d channel %d: the top-level rule expects kind %d at %llu, the "
             "sequencing model %s kind %d at %llu\n",
             ring, channel, a->kind, (unsigned long long)a->position, b ? "has" : "has nothing,",
             b ? b->kind : 0, b ? (unsigned long long)b->position : 0ull);
      errors++;
      break;
    }
    b->crossed = 1;
  }
  list_clear(mine);
  return errors;
}

/* records read by the host */

void hfh_top_record_begin(int ring, unsigned int offset, long long aw_cycle, long long aw_time) {
  memset(&top.incoming, 0, sizeof(top.incoming));
  top.incoming_ring = ring;
  top.incoming_words = 0;
  top.incoming.offset = offset;
  top.incoming.aw_cycle = aw_cycle;
  top.incoming.aw_time = (uint64_t)aw_time;
}

void hfh_top_record_word(long long value) {
  if (8 * top.incoming_words + 8 > TOP_MAX_RECORD) top_fail("record too long");
  for (int i = 0; i < 8; i++)
    top.incoming.data[8 * top.incoming_words + i] = (uint8_t)((uint64_t)value >> (8 * i));
  top.incoming_words++;
}

/* stores the record for the check, 0, or -1 when its channel is out of range */
int hfh_top_record_end(void) {
  struct top_record *r;
  uint64_t header = get64(top.incoming.data);
  int channel = (int)((header >> 32) & 0xff);
  if (channel >= TOP_CHANNELS) return -1;
  r = (struct top_record *)malloc(sizeof(*r));
  *r = top.incoming;
  r->bytes = 8 * top.incoming_words;
  r->kind = (int)((header >> 16) & 0xf);
  r->position = get64(r->data + 16);
  r->position_last = r->bytes >= 32 ? get64(r->data + 24) : 0;
  list_push(&top.seen[top.incoming_ring][channel], r);
  return 0;
}

static void report(int ring, int channel, const struct top_record *seen,
                   const struct top_record *want, const char *what) {
  top.errors++;
  if (top.errors > 8) return;
  printf("hfh_ref_top: ring %d channel %d: %s\n", ring, channel, what);
  if (seen) {
    printf("  seen   at offset %u (AW cycle %lld):", seen->offset, seen->aw_cycle);
    for (int i = 0; i < seen->bytes && i < 64; i++) printf("%s%02x", i % 8 ? "" : " ", seen->data[i]);
    printf("\n");
  }
  if (want) {
    printf("  expect kind %d position %llu:", want->kind, (unsigned long long)want->position);
    for (int i = 0; i < want->bytes && i < 64; i++) printf("%s%02x", i % 8 ? "" : " ", want->data[i]);
    printf("\n");
  }
  fflush(stdout);
}

static int same_except(const struct top_record *a, const struct top_record *b, int skip_word) {
  if (a->bytes != b->bytes) return 0;
  for (int i = 0; i < a->bytes; i++) {
    if (i / 8 == skip_word) continue;
    if (a->data[i] != b->data[i]) return 0;
  }
  return 1;
}

static void note_latency(int ring, int channel, const struct top_record *seen, int frame,
                         int message) {
  struct top_frame *f = &top.frame[frame];
  struct top_message *m = message_of(frame, message);
  long long arrival = f->beat_cycle[(f->payload_offset + m->end) / 16];
  struct top_measured *entry;
  if (arrival < top.warmup_cycle) return;
  top.measured = (struct top_measured *)top_grow(top.measured, &top.measured_capacity,
                                                 top.latencies, sizeof(*top.measured));
  top.latency = (long long *)top_grow(top.latency, &top.latency_capacity, top.latencies,
                                      sizeof(*top.latency));
  entry = &top.measured[top.latencies];
  entry->ring = ring;
  entry->channel = channel;
  entry->line = f->line;
  entry->position = m->position;
  entry->arrival = arrival;
  entry->aw_cycle = seen->aw_cycle;
  top.latency[top.latencies++] = seen->aw_cycle - arrival;
}

/* a record made by the block: every byte but the timestamp, which lies in a window */
static int match_made(const struct top_record *seen, const struct top_record *want) {
  uint64_t time = get64(seen->data + 8);
  if (!same_except(seen, want, 1)) return 0;
  return time >= want->time_low && time <= seen->aw_time;
}

static int match_exact(const struct top_record *seen, const struct top_record *want) {
  return want && seen->bytes == want->bytes && memcmp(seen->data, want->data, (size_t)seen->bytes) == 0;
}

/*
 * the copy of the other line that completed within the tie window, which the model can name
 * only once that copy has arrived, so it is looked up when the record is compared
 */
static struct top_record *alternate_of(int ring, int channel, struct top_record *want) {
  int alt_line;
  long long alt_tag;
  int other;
  int other_message;
  struct top_frame *g;
  struct top_message *n;
  int kind = want->kind;
  if (want->alternate || want->frame < 0) return want->alternate;
  alt_line = hfh_ref_seq_item_alt_line(channel, want->seq_item);
  if (alt_line < 0) return NULL;
  alt_tag = hfh_ref_seq_item_alt_tag(channel, want->seq_item);
  other = (int)(alt_tag >> 16);
  other_message = (int)(alt_tag & 0xffff);
  g = &top.frame[other];
  n = &g->message[other_message];
  want->alternate = record_new(
      channel, ring, kind, alt_line, hfh_ref_seq_item_epoch(channel, want->seq_item),
      kind == KIND_MESSAGE ? n->index : 0,
      (uint64_t)hfh_ref_seq_item_alt_timestamp(channel, want->seq_item), want->position, 0,
      n->length, n->first, n->last, g->bytes + g->payload_offset + n->start,
      kind == KIND_MESSAGE ? n->length : 0);
  want->alternate->frame = other;
  want->alternate->message = other_message;
  return want->alternate;
}

static int compare_one(int ring, int channel) {
  struct top_list *seen_list = &top.seen[ring][channel];
  struct top_list *want_list = &top.expected[ring][channel];
  while (list_size(seen_list) > 0) {
    struct top_record *seen = list_front(seen_list);
    struct top_record *want = list_front(want_list);
    uint64_t header = get64(seen->data);
    int flags = (int)((header >> 24) & 0xff);
    if (seen->kind == KIND_GAP && (flags & 0x10)) {
      /* a delivery drop: the GAP record names exactly the skipped expected records */
      uint64_t first = seen->position;
      uint64_t last = seen->position_last;
      int skipped = 0;
      if (!top.ring_relaxed[ring]) {
        report(ring, channel, seen, want, "delivery drop in a ring compared exactly");
        return -1;
      }
      if (!want || want->position != first) {
        report(ring, channel, seen, want, "delivery GAP record does not start at the next record");
        return -1;
      }
      while (want && want->kind != KIND_SESSION && !below(channel, last, want->position)) {
        list_pop(want_list);
        want = list_front(want_list);
        skipped++;
      }
      if (!skipped || (want && want->position != ((last + 1) & pos_mask_of(channel)) &&
                       want->kind != KIND_SESSION)) {
        report(ring, channel, seen, want, "delivery GAP record does not name the missed range");
        return -1;
      }
      top.delivery_gaps[ring]++;
      list_pop(seen_list);
      continue;
    }
    if (!want) {
      report(ring, channel, seen, NULL, "record not expected");
      return -1;
    }
    /* of a run of heartbeats at one position one is written, or none when all are optional */
    if (want->kind == KIND_HEARTBEAT) {
      int all_optional = 1;
      int hit = 0;
      for (int k = want_list->head; k < want_list->count; k++) {
        struct top_record *h = want_list->entry[k];
        if (h->kind != KIND_HEARTBEAT || h->position != want->position) break;
        if (!h->optional) all_optional = 0;
        if (match_exact(seen, h) || match_exact(seen, alternate_of(ring, channel, h))) hit = 1;
      }
      if (hit || all_optional) {
        uint64_t position = want->position;
        while (list_front(want_list) && list_front(want_list)->kind == KIND_HEARTBEAT &&
               list_front(want_list)->position == position)
          list_pop(want_list);
        if (hit) {
          top.records_matched[ring]++;
          list_pop(seen_list);
        }
        continue;
      }
    }
    if (want->exact_time) {
      const struct top_record *matched = want;
      if (!match_exact(seen, want))
        matched = match_exact(seen, alternate_of(ring, channel, want)) ? want->alternate : NULL;
      if (!matched) {
        report(ring, channel, seen, want, "record differs");
        return -1;
      }
      if (matched != want && want->kind == KIND_MESSAGE &&
          ring == __builtin_ctz(top.cfg[channel].ring_mask)) {
        int predicted = top.frame[want->frame].line & 1;
        int actual = top.frame[matched->frame].line & 1;
        top.dup_adjust[channel][predicted]++;
        top.dup_adjust[channel][actual]--;
        top.swaps++;
      }
      if (want->kind == KIND_MESSAGE)
        note_latency(ring, channel, seen, matched->frame, matched->message);
    } else if (!match_made(seen, want)) {
      report(ring, channel, seen, want,
             want->kind == KIND_SESSION ? "SESSION record differs"
                                        : "GAP record differs or its time is outside its window");
      return -1;
    }
    top.records_matched[ring]++;
    list_pop(seen_list);
    list_pop(want_list);
  }
  return 0;
}

/*
 * judges every reported arrival and compares the records read so far; with final set,
 * every expected record must have been read. Returns the number of mismatches.
 */
int hfh_top_check(long long now, int final) {
  process(now);
  top.errors = 0;
  for (int ring = 0; ring < TOP_RINGS; ring++)
    for (int channel = 0; channel < TOP_CHANNELS; channel++) {
      if (top.shadow_on) top.errors += cross_check(ring, channel);
      if (compare_one(ring, channel) != 0) continue;
      if (final) {
        struct top_list *left = &top.expected[ring][channel];
        while (list_front(left) && list_front(left)->kind == KIND_HEARTBEAT &&
               list_front(left)->optional)
          list_pop(left);
      }
      if (final && list_size(&top.expected[ring][channel]) > 0) {
        if (top.ring_relaxed[ring]) {
          while (list_size(&top.expected[ring][channel]) > 0) list_pop(&top.expected[ring][channel]);
        } else {
          report(ring, channel, NULL, list_front(&top.expected[ring][channel]),
                 "expected record never read");
        }
      }
    }
  return top.errors;
}

/* statistics the model expects */

enum {
  STAT_MESSAGES = 0,
  STAT_DUP_A = 1,
  STAT_DUP_B = 2,
  STAT_GAPS = 3,
  STAT_RECOVERED = 4,
  STAT_LOST = 5,
  STAT_LINE_DOWN = 6,
  STAT_REFUSED = 7,
  STAT_STALE = 8,
  STAT_DUP_R = 9
};

long long hfh_top_stat(int channel, int which) {
  switch (which) {
    case STAT_MESSAGES:
      return hfh_ref_seq_counter(channel, HFH_REF_SEQ_MESSAGES);
    case STAT_DUP_A:
      return hfh_ref_seq_counter(channel, HFH_REF_SEQ_DUP_A) + top.dup_adjust[channel][0];
    case STAT_DUP_B:
      return hfh_ref_seq_counter(channel, HFH_REF_SEQ_DUP_B) + top.dup_adjust[channel][1];
    case STAT_GAPS:
      return hfh_ref_seq_counter(channel, HFH_REF_SEQ_GAPS);
    case STAT_RECOVERED:
      return hfh_ref_seq_counter(channel, HFH_REF_SEQ_RECOVERED);
    case STAT_LOST:
      return hfh_ref_seq_counter(channel, HFH_REF_SEQ_LOST);
    case STAT_LINE_DOWN:
      return hfh_ref_seq_counter(channel, HFH_REF_SEQ_LINE_DOWN);
    case STAT_REFUSED:
      return hfh_ref_seq_counter(channel, HFH_REF_SEQ_REFUSED);
    case STAT_STALE:
      return hfh_ref_seq_counter(channel, HFH_REF_SEQ_STALE);
    case STAT_DUP_R:
      return hfh_ref_seq_counter(channel, HFH_REF_SEQ_DUP_R);
    default:
      return 0;
  }
}

/* the top-level rule's own counters, for the cross-check */
long long hfh_top_rule_stat(int channel, int which) {
  struct top_channel *c = &top.state[channel];
  switch (which) {
    case STAT_MESSAGES:
      return c->messages;
    case STAT_DUP_A:
      return c->dup[0];
    case STAT_DUP_B:
      return c->dup[1];
    case STAT_GAPS:
      return c->gaps_opened;
    case STAT_LOST:
      return c->lost;
    case STAT_REFUSED:
      return c->refused;
    default:
      return 0;
  }
}

int hfh_top_synced(int channel) { return (int)hfh_ref_seq_state(channel, HFH_REF_SEQ_SYNCED); }

int hfh_top_epoch(int channel) { return (int)hfh_ref_seq_state(channel, HFH_REF_SEQ_EPOCH); }

long long hfh_top_expected_position(int channel) {
  return hfh_ref_seq_state(channel, HFH_REF_SEQ_EXPECTED);
}

long long hfh_top_records_matched(int ring) { return top.records_matched[ring]; }

/* expected records of a ring and channel that the host has not read yet */
int hfh_top_unread(int ring, int channel) { return list_size(&top.expected[ring][channel]); }

long long hfh_top_delivery_gaps(int ring) { return top.delivery_gaps[ring]; }

long long hfh_top_swaps(void) { return top.swaps; }

/* latency of message records, from the last byte on the winning port to the AW handshake */

void hfh_top_warmup(long long cycle) {
  top.warmup_cycle = cycle;
  top.latencies = 0;
}

static int latency_order(const void *a, const void *b) {
  long long x = *(const long long *)a;
  long long y = *(const long long *)b;
  return (x > y) - (x < y);
}

int hfh_top_latency_count(void) { return top.latencies; }

/* the measured records in the order of their comparison, which qsort above leaves alone */
void hfh_top_measured(int i, int *ring, int *channel, int *line, long long *position,
                      long long *arrival, long long *aw_cycle) {
  const struct top_measured *entry = &top.measured[i];
  *ring = entry->ring;
  *channel = entry->channel;
  *line = entry->line;
  *position = (long long)entry->position;
  *arrival = entry->arrival;
  *aw_cycle = entry->aw_cycle;
}

/* the latency at a fraction in thousandths, 1000 for the maximum */
long long hfh_top_latency_at(int permille) {
  long index;
  if (top.latencies == 0) return -1;
  qsort(top.latency, (size_t)top.latencies, sizeof(*top.latency), latency_order);
  index = ((long)top.latencies * permille) / 1000;
  if (index >= top.latencies) index = top.latencies - 1;
  return top.latency[index];
}

long long hfh_top_latency_above(long long limit) {
  long long count = 0;
  for (int i = 0; i < top.latencies; i++)
    if (top.latency[i] > limit) count++;
  return count;
}
