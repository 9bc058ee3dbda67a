#include "hfh_ref.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define RINGS 17
#define DATA_RINGS 16
#define LANES 2
#define CHANNELS 64
#define HEADER_BYTES 24
#define MAX_PAYLOAD 8192
#define MAX_RECORD (HEADER_BYTES + MAX_PAYLOAD + 8)
#define FLIT_BYTES 64

enum {
  KIND_MESSAGE = 0x1,
  KIND_HEARTBEAT = 0x2,
  KIND_GAP = 0x3,
  KIND_SESSION = 0x4,
  KIND_SNAP_BEGIN = 0x5,
  KIND_SNAP_MESSAGE = 0x6,
  KIND_SNAP_END = 0x7,
  KIND_REQUEST = 0x8,
  KIND_WRAP = 0xf
};

enum { LINE_BLOCK = 3 };

struct item {
  int kind;
  int line;
  int channel;
  int epoch;
  int index;
  uint64_t timestamp;
  uint64_t position;
  uint64_t position_last;
  int length;
  int packet_mode;
  int first;
  int last;
  int delivery_drop;
  int urgent;
  int made_here;
  uint64_t tag;
  int flits_popped;
  int packet_flits;
  uint8_t *data;
  int data_bytes;
};

struct fifo {
  struct item **slot;
  int capacity;
  int head;
  int count;
};

static void fifo_push(struct fifo *f, struct item *it) {
  if (f->count == f->capacity) {
    int capacity = f->capacity ? 2 * f->capacity : 64;
    struct item **slot = (struct item **)calloc((size_t)capacity, sizeof(*slot));
    for (int i = 0; i < f->count; i++) slot[i] = f->slot[(f->head + i) % f->capacity];
    free(f->slot);
    f->slot = slot;
    f->capacity = capacity;
    f->head = 0;
  }
  f->slot[(f->head + f->count) % f->capacity] = it;
  f->count++;
}

static struct item *fifo_at(const struct fifo *f, int i) {
  return f->slot[(f->head + i) % f->capacity];
}

static struct item *fifo_pop(struct fifo *f) {
  struct item *it;
  if (f->count == 0) return NULL;
  it = f->slot[f->head];
  f->head = (f->head + 1) % f->capacity;
  f->count--;
  return it;
}

static void fifo_remove(struct fifo *f, int i) {
  for (int k = i; k + 1 < f->count; k++)
    f->slot[(f->head + k) % f->capacity] = f->slot[(f->head + k + 1) % f->capacity];
  f->count--;
}

static struct item *item_copy(const struct item *src) {
  struct item *it = (struct item *)malloc(sizeof(*it));
  *it = *src;
  it->data = NULL;
  if (src->data_bytes) {
    it->data = (uint8_t *)malloc((size_t)src->data_bytes);
    memcpy(it->data, src->data, (size_t)src->data_bytes);
  }
  return it;
}

static void item_free(struct item *it) {
  if (!it) return;
  free(it->data);
  free(it);
}

static void fifo_clear(struct fifo *f) {
  struct item *it;
  while ((it = fifo_pop(f)) != NULL) item_free(it);
}

/* record layout */

int hfh_ref_record_payload(int kind, int length) {
  switch (kind) {
    case KIND_MESSAGE:
    case KIND_SNAP_MESSAGE:
      return length;
    case KIND_GAP:
    case KIND_SNAP_BEGIN:
      return 8;
    case KIND_SESSION:
      return 10;
    case KIND_REQUEST:
      return 32;
    default:
      return 0;
  }
}

int hfh_ref_record_bytes(int kind, int length) {
  return (HEADER_BYTES + hfh_ref_record_payload(kind, length) + 7) & ~7;
}

int hfh_ref_item_flits(int kind, int length) {
  if (kind == KIND_MESSAGE || kind == KIND_SNAP_MESSAGE || kind == KIND_SESSION ||
      kind == KIND_REQUEST)
    return length <= FLIT_BYTES ? 1 : (length + FLIT_BYTES - 1) / FLIT_BYTES;
  return 1;
}

static int has_payload_beats(int kind) {
  return kind == KIND_MESSAGE || kind == KIND_SNAP_MESSAGE || kind == KIND_SESSION ||
         kind == KIND_REQUEST;
}

static void put64(uint8_t *bytes, uint64_t value) {
  for (int i = 0; i < 8; i++) bytes[i] = (uint8_t)(value >> (8 * i));
}

static uint64_t get64(const uint8_t *bytes) {
  uint64_t value = 0;
  for (int i = 7; i >= 0; i--) value = (value << 8) | bytes[i];
  return value;
}

/* formats the record of an item, returns its padded size */
static int format_record(const struct item *it, uint8_t *record) {
  int payload = hfh_ref_record_payload(it->kind, it->length);
  int bytes = hfh_ref_record_bytes(it->kind, it->length);
  int message = it->kind == KIND_MESSAGE || it->kind == KIND_SNAP_MESSAGE;
  int framed = message || it->kind == KIND_HEARTBEAT;
  uint64_t flags = 0;
  uint64_t word;

  memset(record, 0, (size_t)bytes);
  flags |= it->urgent ? 0x01u : 0;
  flags |= framed && it->first ? 0x02u : 0;
  flags |= framed && it->last ? 0x04u : 0;
  flags |= it->packet_mode ? 0x08u : 0;
  flags |= it->delivery_drop ? 0x10u : 0;
  word = (uint64_t)(HEADER_BYTES + payload) | ((uint64_t)(it->kind & 0xf) << 16) |
         ((uint64_t)(it->line & 0xf) << 20) | (flags << 24) |
         ((uint64_t)(it->channel & 0xff) << 32) | ((uint64_t)(it->epoch & 0xff) << 40) |
         ((uint64_t)(message ? it->index & 0xffff : 0) << 48);
  put64(record, word);
  put64(record + 8, it->timestamp);
  put64(record + 16, it->position);
  if (it->kind == KIND_GAP || it->kind == KIND_SNAP_BEGIN) {
    put64(record + 24, it->position_last);
  } else if (payload) {
    int copy = payload < it->data_bytes ? payload : it->data_bytes;
    memcpy(record + 24, it->data, (size_t)copy);
  }
  return bytes;
}

/* item under construction, shared by the ring and fanout models */

static struct item staging;
static uint8_t staging_data[MAX_PAYLOAD + FLIT_BYTES];

void hfh_ref_item_begin(int kind, int line, int channel, int epoch, int index,
                        long long timestamp, long long position, long long position_last,
                        int length, int packet_mode, int first, int last, int delivery_drop) {
  memset(&staging, 0, sizeof(staging));
  memset(staging_data, 0, sizeof(staging_data));
  staging.kind = kind;
  staging.line = line;
  staging.channel = channel;
  staging.epoch = epoch;
  staging.index = index;
  staging.timestamp = (uint64_t)timestamp;
  staging.position = (uint64_t)position;
  staging.position_last = (uint64_t)position_last;
  staging.length = length;
  staging.packet_mode = packet_mode;
  staging.first = first;
  staging.last = last;
  staging.delivery_drop = delivery_drop;
  staging.data = staging_data;
  staging.data_bytes =
      has_payload_beats(kind) ? hfh_ref_item_flits(kind, length) * FLIT_BYTES : 0;
}

/* the flit bound of a packet, carried on its first item */
void hfh_ref_item_packet_flits(int flits) { staging.packet_flits = flits; }

/* a value of the testbench carried with the item, such as its arrival time */
void hfh_ref_item_tag(long long tag) { staging.tag = (uint64_t)tag; }

void hfh_ref_item_data(int word, long long value) {
  if (word < 0 || 8 * word + 8 > (int)sizeof(staging_data)) return;
  put64(staging_data + 8 * word, (uint64_t)value);
}

/* ring writer: records in ring order and their placement */

struct ring_model {
  int size_log2;
  uint32_t size;
  uint32_t write;
  uint32_t publish_count;
  int wrap_pending;
  uint32_t wrap_offset;
  struct fifo lane[LANES];
  uint8_t record[MAX_RECORD];
  int record_bytes;
};

static struct ring_model ring_state[RINGS];

static struct ring_model *ring_of(int ring) {
  if (ring < 0 || ring >= RINGS) {
    fprintf(stderr, "hfh_ref_ring: ring %d out of range\n", ring);
    exit(2);
  }
  return &ring_state[ring];
}

void hfh_ref_ring_reset(int ring, int size_log2) {
  struct ring_model *r = ring_of(ring);
  for (int lane = 0; lane < LANES; lane++) fifo_clear(&r->lane[lane]);
  r->size_log2 = size_log2;
  r->size = 1u << size_log2;
  r->write = 0;
  r->publish_count = 0;
  r->wrap_pending = 0;
  r->record_bytes = 0;
}

void hfh_ref_ring_push(int ring, int lane, int urgent) {
  struct item *it = item_copy(&staging);
  it->urgent = urgent;
  fifo_push(&ring_of(ring)->lane[lane & 1], it);
}

int hfh_ref_ring_pending(int ring, int lane) { return ring_of(ring)->lane[lane & 1].count; }

unsigned int hfh_ref_ring_write_pointer(int ring) { return ring_of(ring)->write; }

/* 1 when a record of bytes fits with the given pointers */
int hfh_ref_ring_fits(int size_log2, unsigned int write, unsigned int read, int bytes) {
  uint32_t size = 1u << size_log2;
  uint32_t used = (write - read) & (size - 1);
  return (uint64_t)used + (uint64_t)bytes <= (uint64_t)size - 64;
}

/* a wrap marker found at offset, 0 when it stands where the writer is */
int hfh_ref_ring_marker(int ring, unsigned int offset) {
  struct ring_model *r = ring_of(ring);
  if (r->wrap_pending) return -5;
  if (offset != r->write) return -2;
  if (r->write + 8 > r->size) return -3;
  r->wrap_pending = 1;
  r->wrap_offset = r->write;
  r->write = 0;
  return 0;
}

/*
 * takes the head item of a lane as the next record at offset, and returns its padded
 * size, or an error: -1 no item is pending, -2 the offset is not the write pointer, -3 the
 * record would cross the ring end, -4 a wrap marker preceded a record that fitted.
 */
int hfh_ref_ring_record(int ring, int lane, unsigned int offset) {
  struct ring_model *r = ring_of(ring);
  struct item *it;
  int bytes;

  if (r->lane[lane & 1].count == 0) return -1;
  if (offset != r->write) return -2;
  it = fifo_at(&r->lane[lane & 1], 0);
  bytes = hfh_ref_record_bytes(it->kind, it->length);
  if (r->wrap_pending) {
    if (r->wrap_offset + (uint32_t)bytes <= r->size) return -4;
  } else if (r->write + (uint32_t)bytes > r->size) {
    return -3;
  }
  it = fifo_pop(&r->lane[lane & 1]);
  r->record_bytes = format_record(it, r->record);
  item_free(it);
  r->wrap_pending = 0;
  r->write = (r->write + (uint32_t)bytes) & (r->size - 1);
  return bytes;
}

long long hfh_ref_ring_word(int ring, int word) {
  struct ring_model *r = ring_of(ring);
  if (word < 0 || 8 * word >= r->record_bytes) return 0;
  return (long long)get64(r->record + 8 * word);
}

/* writeback value expected next for a pointer */
long long hfh_ref_ring_writeback(int ring, unsigned int pointer) {
  struct ring_model *r = ring_of(ring);
  r->publish_count++;
  return (long long)(((uint64_t)r->publish_count << 32) | pointer);
}

/* fanout: subscriptions, per ring queues and delivery gaps */

struct contiguity {
  int valid;
  uint64_t expected;
  int epoch;
  int in_snapshot;
  int snapshot_dropping;
  int packet_dropping;
  int packet_open;
  uint64_t packet_position;
  int packet_next_index;
  int reserve_left;
  int reserve_lane;
};

struct queue_entry_state {
  struct fifo entries;
  long drops;
};

static struct {
  int rings;
  int channels;
  int queue_flits;
  uint32_t ring_mask[CHANNELS];
  uint8_t urgent_kinds[CHANNELS][DATA_RINGS];
  int enabled[DATA_RINGS];
  int size_log2[DATA_RINGS];
  struct contiguity state[CHANNELS][DATA_RINGS];
  struct queue_entry_state queue[DATA_RINGS][LANES];
  int lane;
  int target[DATA_RINGS];
  int need[DATA_RINGS];
  int forced_drop[DATA_RINGS];
  int reserved[DATA_RINGS][LANES];
  struct item gap[DATA_RINGS];
  int gap_valid[DATA_RINGS];
  struct item *popped;
  int popped_flit;
  int popped_flits;
} fan;

void hfh_ref_fanout_reset(int rings, int channels, int queue_flits) {
  for (int r = 0; r < DATA_RINGS; r++)
    for (int l = 0; l < LANES; l++) fifo_clear(&fan.queue[r][l].entries);
  item_free(fan.popped);
  memset(&fan, 0, sizeof(fan));
  fan.rings = rings;
  fan.channels = channels;
  fan.queue_flits = queue_flits;
  for (int r = 0; r < DATA_RINGS; r++) fan.size_log2[r] = 12;
}

void hfh_ref_fanout_ring_size(int ring, int size_log2) { fan.size_log2[ring] = size_log2; }

/* returns what a packet has not used of its reservation */
static void release_reservation(struct contiguity *s, int ring) {
  if (s->reserve_left > 0) fan.reserved[ring][s->reserve_lane & 1] -= s->reserve_left;
  s->reserve_left = 0;
}

void hfh_ref_fanout_subscribe(int channel, int ring_mask, long long urgent_low,
                              long long urgent_high) {
  uint32_t added = (uint32_t)ring_mask & ~fan.ring_mask[channel];
  uint32_t removed = fan.ring_mask[channel] & ~(uint32_t)ring_mask;
  for (int r = 0; r < DATA_RINGS; r++) {
    if (removed & (1u << r)) {
      release_reservation(&fan.state[channel][r], r);
      fan.state[channel][r].packet_open = 0;
      fan.state[channel][r].packet_dropping = 0;
    }
    uint64_t source = r < 8 ? (uint64_t)urgent_low : (uint64_t)urgent_high;
    fan.urgent_kinds[channel][r] = (uint8_t)(source >> (8 * (r % 8)));
    if (added & (1u << r)) memset(&fan.state[channel][r], 0, sizeof(struct contiguity));
  }
  fan.ring_mask[channel] = (uint32_t)ring_mask & 0xffffu;
}

/* a channel disable ends its open packets and returns what they had not used */
void hfh_ref_fanout_channel_disable(int channel) {
  for (int r = 0; r < DATA_RINGS; r++) {
    release_reservation(&fan.state[channel][r], r);
    fan.state[channel][r].packet_open = 0;
    fan.state[channel][r].packet_dropping = 0;
  }
}

/* enabling restarts every expectation, disabling flushes the queues */
void hfh_ref_fanout_enable(int ring, int enable) {
  if (enable && !fan.enabled[ring])
    for (int c = 0; c < CHANNELS; c++) memset(&fan.state[c][ring], 0, sizeof(struct contiguity));
  if (!enable) {
    for (int l = 0; l < LANES; l++) fifo_clear(&fan.queue[ring][l].entries);
    for (int c = 0; c < CHANNELS; c++) {
      fan.state[c][ring].reserve_left = 0;
      fan.state[c][ring].packet_open = 0;
      fan.state[c][ring].packet_dropping = 0;
    }
    for (int l = 0; l < LANES; l++) fan.reserved[ring][l] = 0;
  }
  fan.enabled[ring] = enable;
}

static uint64_t expected_after(const struct item *it, uint64_t current) {
  switch (it->kind) {
    case KIND_MESSAGE:
      return it->packet_mode && !it->last ? it->position : it->position + 1;
    case KIND_HEARTBEAT:
    case KIND_SESSION:
    case KIND_SNAP_BEGIN:
      return it->position;
    case KIND_GAP:
      return it->position_last + 1;
    case KIND_SNAP_END:
      return it->position + 1;
    default:
      return current;
  }
}

/*
 * presents the staging item on a lane and returns the mask of rings it is offered to; for
 * each, hfh_ref_fanout_need gives the flits it needs (a delivery gap included), or -1
 * when the ring must drop it whatever the space.
 */
int hfh_ref_fanout_item(int lane) {
  int mask = 0;
  int channel = staging.channel;
  int flits = hfh_ref_item_flits(staging.kind, staging.length);

  fan.lane = lane;
  for (int r = 0; r < fan.rings; r++) {
    struct contiguity *s = &fan.state[channel][r];
    int snapshot_inner = staging.kind == KIND_SNAP_MESSAGE || staging.kind == KIND_SNAP_END;
    fan.target[r] = 0;
    fan.gap_valid[r] = 0;
    fan.forced_drop[r] = 0;
    if (!(fan.ring_mask[channel] & (1u << r)) || !fan.enabled[r]) continue;
    fan.target[r] = 1;
    mask |= 1 << r;
    /* a cut packet ends at the channel's next item that is not its next message */
    if (s->packet_open || s->packet_dropping || s->reserve_left) {
      int next_message = staging.packet_mode && staging.kind == KIND_MESSAGE &&
                         staging.position == s->packet_position &&
                         staging.index == s->packet_next_index && !staging.first;
      if (!next_message) {
        release_reservation(s, r);
        s->packet_open = 0;
        s->packet_dropping = 0;
      }
    }
    /* the expectation starts at the first item offered, even one that is dropped */
    if (!s->valid || s->epoch != staging.epoch) {
      memset(s, 0, sizeof(*s));
      s->valid = 1;
      s->expected = staging.position;
      s->epoch = staging.epoch;
    }
    if (staging.packet_mode && s->packet_dropping) fan.forced_drop[r] = 1;
    /* a ring that joined the channel inside a packet has no decision for it and drops the rest */
    if (staging.packet_mode && staging.kind == KIND_MESSAGE && !staging.first && !s->packet_open)
      fan.forced_drop[r] = 1;
    /* any message of a packet may be as long as its bound, so a bound beyond the record limit
       drops the packet whole at its first message */
    if (staging.packet_mode && staging.kind == KIND_MESSAGE && staging.first) {
      int bound = staging.packet_flits > flits ? staging.packet_flits : flits;
      if (bound * 64 + 32 > (1 << fan.size_log2[r]) / 2 - 32) fan.forced_drop[r] = 1;
    }
    if (hfh_ref_record_bytes(staging.kind, staging.length) > (1 << fan.size_log2[r]) / 2 - 32)
      fan.forced_drop[r] = 1;
    if (snapshot_inner && s->snapshot_dropping) fan.forced_drop[r] = 1;
    if (staging.kind != KIND_SESSION && !snapshot_inner &&
        !(staging.packet_mode && s->packet_open) && staging.position != s->expected) {
      struct item *g = &fan.gap[r];
      memset(g, 0, sizeof(*g));
      g->kind = KIND_GAP;
      g->line = LINE_BLOCK;
      g->channel = channel;
      g->epoch = staging.epoch;
      g->position = s->expected;
      g->position_last = staging.position - 1;
      g->packet_mode = 0;
      g->delivery_drop = 1;
      g->made_here = 1;
      g->tag = staging.tag;
      g->urgent = (fan.urgent_kinds[channel][r] >> KIND_GAP) & 1;
      fan.gap_valid[r] = 1;
    }
    /* a delivery GAP record takes no flit; a packet reserves its bound at its first item and
       its later items draw on the reservation */
    if (fan.forced_drop[r]) {
      fan.need[r] = -1;
    } else if (staging.packet_mode && staging.kind == KIND_MESSAGE && staging.first) {
      fan.need[r] = staging.packet_flits > flits ? staging.packet_flits : flits;
    } else if (staging.packet_mode && s->packet_open) {
      fan.need[r] = flits > s->reserve_left ? flits - s->reserve_left : 0;
    } else {
      fan.need[r] = flits;
    }
  }
  return mask;
}

int hfh_ref_fanout_need(int ring) { return fan.need[ring]; }

/*
 * applies the decision for one offered ring and returns the flits added to the queue, or
 * -1 when a message of a packet already partly queued is dropped.
 */
int hfh_ref_fanout_commit(int ring, int accept) {
  int channel = staging.channel;
  struct contiguity *s = &fan.state[channel][ring];
  struct queue_entry_state *q = &fan.queue[ring][fan.lane];
  int added = 0;
  int status = 0;

  if (!fan.target[ring]) return 0;
  if (staging.packet_mode && staging.first) {
    s->packet_open = 0;
    s->packet_dropping = 0;
  }
  if (accept && !fan.forced_drop[ring]) {
    int flits = hfh_ref_item_flits(staging.kind, staging.length);
    if (staging.packet_mode && !s->packet_open) {
      s->packet_open = 1;
      if (staging.kind == KIND_MESSAGE) {
        int bound = staging.packet_flits > flits ? staging.packet_flits : flits;
        s->reserve_left = bound;
        s->reserve_lane = fan.lane;
        fan.reserved[ring][fan.lane & 1] += bound;
      }
    }
    if (staging.packet_mode && staging.kind == KIND_MESSAGE) {
      int used = flits < s->reserve_left ? flits : s->reserve_left;
      s->reserve_left -= used;
      fan.reserved[ring][fan.lane & 1] -= used;
      s->packet_position = staging.position;
      s->packet_next_index = staging.index + 1;
    }
    if (fan.gap_valid[ring]) {
      struct item *g = item_copy(&fan.gap[ring]);
      fifo_push(&q->entries, g);
    }
    {
      struct item *it = item_copy(&staging);
      it->urgent = (fan.urgent_kinds[channel][ring] >> (staging.kind & 7)) & 1;
      fifo_push(&q->entries, it);
      added += hfh_ref_item_flits(it->kind, it->length);
    }
    s->expected = expected_after(&staging, s->expected);
    s->epoch = staging.epoch;
    s->valid = 1;
    if (staging.kind == KIND_SNAP_BEGIN) s->in_snapshot = 1;
    if (staging.kind == KIND_SNAP_END) s->in_snapshot = 0;
  } else {
    q->drops++;
    if (staging.packet_mode) {
      /* a packet is decided whole at its first message, and later messages draw on its
         reservation, so an open packet loses a message only beyond its bound */
      if (s->packet_open) status = -1;
      release_reservation(s, ring);
      s->packet_open = 0;
      s->packet_dropping = 1;
    }
    if (staging.kind == KIND_SNAP_BEGIN || s->in_snapshot) s->snapshot_dropping = 1;
    if (staging.kind == KIND_SNAP_END) {
      s->snapshot_dropping = 0;
      s->in_snapshot = 0;
    }
  }
  if (staging.packet_mode && staging.kind == KIND_MESSAGE && !staging.last) {
    s->packet_position = staging.position;
    s->packet_next_index = staging.index + 1;
  }
  if (staging.packet_mode && staging.last) {
    release_reservation(s, ring);
    s->packet_open = 0;
    s->packet_dropping = 0;
  }
  return status ? status : added;
}

long long hfh_ref_fanout_drops(int ring, int lane) { return fan.queue[ring][lane & 1].drops; }

int hfh_ref_fanout_items(int ring, int lane) { return fan.queue[ring][lane & 1].entries.count; }

int hfh_ref_fanout_flits(int ring, int lane) {
  struct fifo *f = &fan.queue[ring][lane & 1].entries;
  int flits = 0;
  for (int i = 0; i < f->count; i++) {
    struct item *it = fifo_at(f, i);
    if (it->made_here) continue;
    flits += hfh_ref_item_flits(it->kind, it->length) - it->flits_popped;
  }
  return flits;
}

/* flits reserved by open packets and not yet used */
int hfh_ref_fanout_reserved(int ring, int lane) { return fan.reserved[ring][lane & 1]; }

/* record bytes of the record after the head one, 0 when there is none */
int hfh_ref_fanout_next_bytes(int ring, int lane) {
  struct fifo *f = &fan.queue[ring][lane & 1].entries;
  struct item *it;
  if (f->count < 2) return 0;
  it = fifo_at(f, 1);
  return hfh_ref_record_bytes(it->kind, it->length);
}

int hfh_ref_fanout_urgent(int ring) {
  for (int l = 0; l < LANES; l++) {
    struct fifo *f = &fan.queue[ring][l].entries;
    for (int i = 0; i < f->count; i++)
      if (fifo_at(f, i)->urgent) return 1;
  }
  return 0;
}

int hfh_ref_fanout_head_bytes(int ring, int lane) {
  struct fifo *f = &fan.queue[ring][lane & 1].entries;
  struct item *it;
  if (f->count == 0) return 0;
  it = fifo_at(f, 0);
  return hfh_ref_record_bytes(it->kind, it->length);
}

int hfh_ref_fanout_head_flits(int ring, int lane) {
  struct fifo *f = &fan.queue[ring][lane & 1].entries;
  struct item *it;
  if (f->count == 0) return 0;
  it = fifo_at(f, 0);
  return hfh_ref_item_flits(it->kind, it->length) - it->flits_popped;
}

/* takes the next flit of a queue for comparison, 0 on success and -1 when empty */
int hfh_ref_fanout_pop(int ring, int lane) {
  struct fifo *f = &fan.queue[ring][lane & 1].entries;
  struct item *it;
  int flits;
  if (f->count == 0) return -1;
  it = fifo_at(f, 0);
  flits = hfh_ref_item_flits(it->kind, it->length);
  item_free(fan.popped);
  fan.popped = item_copy(it);
  fan.popped_flit = it->flits_popped;
  fan.popped_flits = flits;
  it->flits_popped++;
  if (it->flits_popped == flits) item_free(fifo_pop(f));
  return 0;
}

/* fields of the flit taken by hfh_ref_fanout_pop */
int hfh_ref_flit_sop(void) { return fan.popped_flit == 0; }
int hfh_ref_flit_eop(void) { return fan.popped_flit == fan.popped_flits - 1; }
int hfh_ref_flit_urgent(void) { return fan.popped->urgent; }
int hfh_ref_flit_kind(void) { return fan.popped->kind; }
int hfh_ref_flit_line(void) { return fan.popped->line; }
int hfh_ref_flit_channel(void) { return fan.popped->channel; }
int hfh_ref_flit_epoch(void) { return fan.popped->epoch; }
int hfh_ref_flit_item_index(void) { return fan.popped->index; }
int hfh_ref_flit_length(void) { return fan.popped->length; }
int hfh_ref_flit_packet_mode(void) { return fan.popped->packet_mode; }
int hfh_ref_flit_first(void) { return fan.popped->first; }
int hfh_ref_flit_last(void) { return fan.popped->last; }
int hfh_ref_flit_delivery_drop(void) { return fan.popped->delivery_drop; }
int hfh_ref_flit_made_here(void) { return fan.popped->made_here; }
long long hfh_ref_flit_timestamp(void) { return (long long)fan.popped->timestamp; }
long long hfh_ref_flit_tag(void) { return (long long)fan.popped->tag; }
long long hfh_ref_flit_position(void) { return (long long)fan.popped->position; }
long long hfh_ref_flit_position_last(void) { return (long long)fan.popped->position_last; }

/* valid payload bytes of the popped flit, and its words */
int hfh_ref_flit_data_bytes(void) {
  int start;
  if (!has_payload_beats(fan.popped->kind)) return 0;
  start = fan.popped_flit * FLIT_BYTES;
  if (fan.popped->length - start >= FLIT_BYTES) return FLIT_BYTES;
  return fan.popped->length - start;
}

long long hfh_ref_flit_data(int word) {
  int offset = fan.popped_flit * FLIT_BYTES + 8 * word;
  if (!fan.popped->data || offset + 8 > fan.popped->data_bytes) return 0;
  return (long long)get64(fan.popped->data + offset);
}

/* scheduler accounting: token buckets of the urgent and guaranteed classes */

#define URGENT_BUCKET_MAX 16384
#define MIN_BUCKET_LIMIT 65536

static struct {
  long long urgent_rate;
  long long min_rate[RINGS];
  long long urgent_bucket[RINGS];
  long long min_bucket[RINGS];
} sched;

void hfh_ref_sched_reset(int urgent_rate) {
  memset(&sched, 0, sizeof(sched));
  sched.urgent_rate = urgent_rate;
}

void hfh_ref_sched_rates(int ring, int min_rate, int urgent_rate) {
  sched.min_rate[ring] = min_rate;
  sched.urgent_rate = urgent_rate;
}

static long long min_bucket_cap(int ring) {
  long long cap = 16 * sched.min_rate[ring];
  return cap < MIN_BUCKET_LIMIT ? cap : MIN_BUCKET_LIMIT;
}

void hfh_ref_sched_tick(void) {
  for (int r = 0; r < RINGS; r++) {
    sched.urgent_bucket[r] += sched.urgent_rate;
    if (sched.urgent_bucket[r] > URGENT_BUCKET_MAX) sched.urgent_bucket[r] = URGENT_BUCKET_MAX;
    sched.min_bucket[r] += sched.min_rate[r];
    if (sched.min_bucket[r] > min_bucket_cap(r)) sched.min_bucket[r] = min_bucket_cap(r);
  }
}

void hfh_ref_sched_served(int ring, int bytes, int urgent) {
  if (urgent) sched.urgent_bucket[ring] -= bytes;
  sched.min_bucket[ring] -= bytes;
}

long long hfh_ref_sched_urgent_bucket(int ring) { return sched.urgent_bucket[ring]; }

long long hfh_ref_sched_min_bucket(int ring) { return sched.min_bucket[ring]; }

/* end to end: per channel and ring contiguity of the records a host reads */

#define STORE_DEPTH 8192

struct store_entry {
  int valid;
  uint64_t position;
  struct item *it;
};

static struct {
  struct store_entry entry[CHANNELS][STORE_DEPTH];
  struct contiguity state[CHANNELS][DATA_RINGS];
  uint8_t urgent_kinds[CHANNELS][DATA_RINGS];
  uint8_t record[MAX_RECORD];
  int record_bytes;
  uint64_t tag;
} seen;

void hfh_ref_store_reset(void) {
  for (int c = 0; c < CHANNELS; c++)
    for (int i = 0; i < STORE_DEPTH; i++) {
      item_free(seen.entry[c][i].it);
      seen.entry[c][i].it = NULL;
      seen.entry[c][i].valid = 0;
    }
  memset(seen.state, 0, sizeof(seen.state));
}

void hfh_ref_store_urgent(int channel, int ring, int kinds) {
  seen.urgent_kinds[channel][ring] = (uint8_t)kinds;
}

/* keeps the staging item, a MESSAGE, for the host side to find by position */
void hfh_ref_store_item(void) {
  struct store_entry *e = &seen.entry[staging.channel][staging.position % STORE_DEPTH];
  item_free(e->it);
  e->it = item_copy(&staging);
  e->position = staging.position;
  e->valid = 1;
}

/*
 * a record of a channel read from a ring, given by its length word and position word,
 * returns its padded size with the expected record loaded, or an error: -1 no stored
 * item at that position, -2 a position out of order without a gap, -3 a GAP record not
 * naming the exact missed range, -4 an unexpected kind.
 */
int hfh_ref_store_record(int ring, long long header, long long position,
                         long long position_last) {
  int kind = (int)(((uint64_t)header >> 16) & 0xf);
  int channel = (int)(((uint64_t)header >> 32) & 0xff);
  struct contiguity *s;
  struct store_entry *e;

  if (channel >= CHANNELS) return -4;
  s = &seen.state[channel][ring];
  if (kind == KIND_GAP) {
    struct item g;
    if (s->valid && (uint64_t)position != s->expected) return -3;
    if ((uint64_t)position_last < (uint64_t)position) return -3;
    memset(&g, 0, sizeof(g));
    g.kind = KIND_GAP;
    g.line = LINE_BLOCK;
    g.channel = channel;
    g.epoch = (int)(((uint64_t)header >> 40) & 0xff);
    g.timestamp = 0;
    g.position = (uint64_t)position;
    g.position_last = (uint64_t)position_last;
    g.delivery_drop = 1;
    g.urgent = (seen.urgent_kinds[channel][ring] >> KIND_GAP) & 1;
    seen.record_bytes = format_record(&g, seen.record);
    s->expected = (uint64_t)position_last + 1;
    s->valid = 1;
    return seen.record_bytes;
  }
  if (kind != KIND_MESSAGE) return -4;
  e = &seen.entry[channel][(uint64_t)position % STORE_DEPTH];
  if (!e->valid || e->position != (uint64_t)position) return -1;
  if (s->valid && (uint64_t)position != s->expected) return -2;
  e->it->urgent = (seen.urgent_kinds[channel][ring] >> KIND_MESSAGE) & 1;
  seen.record_bytes = format_record(e->it, seen.record);
  seen.tag = e->it->tag;
  s->expected = (uint64_t)position + 1;
  s->valid = 1;
  return seen.record_bytes;
}

/* the testbench tag of the item behind the last MESSAGE record read */
long long hfh_ref_store_tag(void) { return (long long)seen.tag; }

long long hfh_ref_store_word(int word) {
  if (word < 0 || 8 * word >= seen.record_bytes) return 0;
  return (long long)get64(seen.record + 8 * word);
}

/*
 * host side for every kind: items are kept in a history per channel and found by kind,
 * epoch, position and index, so packet sequencing, sessions and epochs are covered.
 */

#define HISTORY_DEPTH 8192

struct stream_state {
  int valid;
  int epoch;
  uint64_t expected;
  int packet_open;
  uint64_t packet_position;
  int next_index;
};

static struct {
  struct item *entry[CHANNELS][HISTORY_DEPTH];
  int next[CHANNELS];
  struct stream_state state[CHANNELS][DATA_RINGS];
} history;

/* keeps the staging item of any kind for the host side */
void hfh_ref_store_keep(void) {
  int channel = staging.channel & (CHANNELS - 1);
  int slot = history.next[channel];
  item_free(history.entry[channel][slot]);
  history.entry[channel][slot] = item_copy(&staging);
  history.next[channel] = (slot + 1) % HISTORY_DEPTH;
}

/* a ring enable restarts the expectation of every channel on that ring */
void hfh_ref_store_ring_enable(int ring) {
  for (int c = 0; c < CHANNELS; c++) {
    memset(&history.state[c][ring], 0, sizeof(struct stream_state));
    memset(&seen.state[c][ring], 0, sizeof(struct contiguity));
  }
}

static struct item *history_find(int channel, int kind, int epoch, uint64_t position, int index) {
  int message = kind == KIND_MESSAGE || kind == KIND_SNAP_MESSAGE;
  for (int back = 1; back <= HISTORY_DEPTH; back++) {
    struct item *it = history.entry[channel][(history.next[channel] - back + HISTORY_DEPTH) %
                                             HISTORY_DEPTH];
    if (!it) return NULL;
    if (it->kind == kind && (it->epoch & 0xff) == epoch && it->position == position &&
        (!message || (it->index & 0xffff) == index))
      return it;
  }
  return NULL;
}

/*
 * the next record of a channel read from a ring, any kind; returns its padded size with
 * the expected record loaded, or an error: -1 no such item was sent, -2 a position out
 * of order without a GAP record, -3 a delivery GAP record not naming the missed range, -4
 * an unexpected kind, -5 part of a packet (a packet entered in mid-packet or a message of
 * it skipped).
 */
int hfh_ref_store_next(int ring, long long header, long long position, long long position_last) {
  uint64_t word = (uint64_t)header;
  int kind = (int)((word >> 16) & 0xf);
  int line = (int)((word >> 20) & 0xf);
  int flags = (int)((word >> 24) & 0xff);
  int channel = (int)((word >> 32) & 0xff);
  int epoch = (int)((word >> 40) & 0xff);
  int index = (int)((word >> 48) & 0xffff);
  struct stream_state *s;
  struct item *it;
  struct item copy;

  if (channel >= CHANNELS || ring < 0 || ring >= DATA_RINGS) return -4;
  s = &history.state[channel][ring];
  if (s->valid && s->epoch != epoch) memset(s, 0, sizeof(*s));

  if (kind == KIND_GAP && (flags & 0x10)) {
    struct item g;
    if (line != LINE_BLOCK) return -4;
    if (s->valid && (uint64_t)position != s->expected) return -3;
    if ((uint64_t)position_last < (uint64_t)position) return -3;
    memset(&g, 0, sizeof(g));
    g.kind = KIND_GAP;
    g.line = LINE_BLOCK;
    g.channel = channel;
    g.epoch = epoch;
    g.position = (uint64_t)position;
    g.position_last = (uint64_t)position_last;
    g.delivery_drop = 1;
    g.urgent = (seen.urgent_kinds[channel][ring] >> KIND_GAP) & 1;
    seen.record_bytes = format_record(&g, seen.record);
    seen.tag = 0;
    s->valid = 1;
    s->epoch = epoch;
    s->packet_open = 0;
    s->expected = (uint64_t)position_last + 1;
    return seen.record_bytes;
  }

  if (kind == 0 || kind > KIND_SNAP_END) return -4;
  it = history_find(channel, kind, epoch, (uint64_t)position, index);
  if (!it) return -1;

  if (it->packet_mode && kind == KIND_MESSAGE) {
    int next_in_packet =
        s->packet_open && s->packet_position == it->position && it->index == s->next_index;
    if (!next_in_packet && (!it->first || it->index != 0)) return -5;
    if (!next_in_packet && s->valid && it->position != s->expected) return -2;
  } else if (kind == KIND_MESSAGE || kind == KIND_HEARTBEAT || kind == KIND_GAP ||
             kind == KIND_SNAP_BEGIN) {
    if (s->valid && it->position != s->expected) return -2;
  }

  copy = *it;
  copy.data = it->data;
  copy.urgent = (seen.urgent_kinds[channel][ring] >> (kind & 7)) & 1;
  seen.record_bytes = format_record(&copy, seen.record);
  seen.tag = it->tag;

  if (kind == KIND_SESSION) {
    s->valid = 1;
    s->packet_open = 0;
    s->expected = it->position;
  } else if (kind != KIND_SNAP_MESSAGE && kind != KIND_SNAP_END) {
    uint64_t after = expected_after(it, s->expected);
    if (it->packet_mode && kind == KIND_MESSAGE) {
      s->packet_open = !it->last;
      s->packet_position = it->position;
      s->next_index = it->index + 1;
    } else {
      s->packet_open = 0;
    }
    s->valid = 1;
    s->expected = after;
  } else if (kind == KIND_SNAP_END) {
    s->expected = it->position + 1;
  }
  s->epoch = epoch;
  return seen.record_bytes;
}

/* a ring that joins a channel's mask starts that channel afresh, with no GAP record */
void hfh_ref_store_restart(int channel, int ring) {
  if (channel < 0 || channel >= CHANNELS || ring < 0 || ring >= DATA_RINGS) return;
  memset(&history.state[channel][ring], 0, sizeof(struct stream_state));
}
