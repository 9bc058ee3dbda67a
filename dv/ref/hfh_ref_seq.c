#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hfh_ref.h"

#define SEQ_GAPS 4
#define SEQ_PROVISIONAL 512
#define SEQ_BUCKETS 1024
#define SEQ_CELL_BYTES 64
#define SEQ_TIES 8
#define SEQ_FLIT_BOUND_LIMIT 255

typedef struct {
  int kind;
  int port;
  int line;
  int index;
  int length;
  int first;
  int last;
  uint64_t position;
  uint64_t session_low;
  int session_high;
  uint64_t timestamp;
  uint64_t arrival;
  uint64_t tag;
  int cells;
} seq_msg;

typedef struct {
  seq_msg *v;
  int n;
  int cap;
} seq_list;

typedef struct {
  int kind;
  int line;
  int index;
  int epoch;
  int length;
  int first;
  int last;
  int packet_mode;
  int optional;
  int alt_line;
  uint64_t position;
  uint64_t position_last;
  uint64_t timestamp;
  uint64_t tag;
  uint64_t alt_tag;
  uint64_t alt_timestamp;
  uint64_t session_low;
  int session_high;
} seq_item;

typedef struct {
  uint64_t first;
  uint64_t last;
  int state;
  int timed;
  long long deadline;
} seq_gap;

typedef struct seq_node {
  seq_msg msg;
  uint64_t position;
  int index;
  struct seq_node *next;
} seq_node;

typedef struct {
  int valid;
  uint64_t low;
  int high;
} seq_session;

typedef struct {
  int open;
  int channel;
  int line;
  int refused;
  seq_session session;
  seq_list msgs;
  /* packet of a recovery run */
  uint64_t position;
} seq_run;

typedef struct {
  int valid;
  int item;
  uint64_t position;
  int index;
  int line;
  uint64_t arrival;
} seq_tie;

typedef struct {
  /* committed settings */
  int enabled;
  int profile;
  int arbitration;
  int recovery;
  int gap_window;
  int line_timeout;
  int reserve;
  int cap;

  /* sequencing state */
  int synced;
  int epoch;
  uint64_t expected;
  int expected_index;
  uint64_t high;
  seq_gap gaps[SEQ_GAPS];
  int gap_count;
  seq_node *held[SEQ_BUCKETS];
  int held_count;
  int cells;
  int heartbeat_done;
  int drain_possible;
  seq_session current;
  seq_session previous;
  int carried[2];

  /* session hold */
  int hold;
  seq_session pending;
  int hold_line;
  long long hold_deadline;
  seq_list pending_msgs;
  int pending_closed[2];

  /* line health */
  int up[2];
  long long last_packet[2];

  long long counters[HFH_REF_SEQ_COUNTERS];

  seq_item *items;
  int item_count;
  int item_cap;

  /* recent cut-through deliveries, for near ties */
  seq_tie ties[SEQ_TIES];
  int tie_next;
} seq_channel;

typedef struct {
  int sequence_bytes;
  int packet_sequencing;
  uint64_t first_sequence;
} seq_profile;

static seq_channel seq_channels[HFH_REF_SEQ_CHANNELS];
static seq_profile seq_profiles[HFH_REF_PROFILES];
static seq_run seq_runs[HFH_REF_PORTS];
/* the packet each port or the recovery input is in, for an abort of packet E or inside a gap */
static struct {
  int valid;
  int channel;
  int line;
  uint64_t position;
  seq_session session;
  /* index of the first message this copy held inside a gap, -1 before one */
  int held_from;
} seq_packets[HFH_REF_PORTS];
static int seq_channel_count;
static int seq_total_cells = 16384;
static int seq_tie_cycles;
static int seq_trace = -1;
/* set while the messages of a closed recovery run are judged */
static int seq_closing_recovery;

/* HFH_REF_SEQ_TRACE in the environment prints gap changes */
static int tracing(void) {
  if (seq_trace < 0) seq_trace = getenv("HFH_REF_SEQ_TRACE") != NULL;
  return seq_trace;
}
static long long seq_ticks;

/* lists */

static void list_push(seq_list *list, const seq_msg *msg) {
  if (list->n == list->cap) {
    list->cap = list->cap ? 2 * list->cap : 16;
    list->v = (seq_msg *)realloc(list->v, (size_t)list->cap * sizeof(seq_msg));
  }
  list->v[list->n++] = *msg;
}

static void list_clear(seq_list *list) { list->n = 0; }

static seq_item *item_new(seq_channel *c) {
  seq_item *item;
  if (c->item_count == c->item_cap) {
    c->item_cap = c->item_cap ? 2 * c->item_cap : 256;
    c->items = (seq_item *)realloc(c->items, (size_t)c->item_cap * sizeof(seq_item));
  }
  item = &c->items[c->item_count++];
  memset(item, 0, sizeof(*item));
  item->epoch = c->epoch;
  item->alt_line = -1;
  return item;
}

/* positions */

static const seq_profile *profile_of(const seq_channel *c) { return &seq_profiles[c->profile]; }

static uint64_t mask_of(const seq_channel *c) {
  int bytes = profile_of(c)->sequence_bytes;
  if (bytes <= 0 || bytes >= 8) return ~0ull;
  return (1ull << (8 * bytes)) - 1;
}

static int packet_mode(const seq_channel *c) { return profile_of(c)->packet_sequencing; }

static uint64_t half_of(const seq_channel *c) { return (mask_of(c) >> 1) + 1; }

/* offset from E, a value at or above half lies below E */
static uint64_t rel(const seq_channel *c, uint64_t position) {
  return (position - c->expected) & mask_of(c);
}

static int key_index(const seq_channel *c, const seq_msg *m) {
  return packet_mode(c) ? m->index : 0;
}

static int key_last(const seq_channel *c, const seq_msg *m) {
  return packet_mode(c) ? m->last : 1;
}

static int below_expected(const seq_channel *c, uint64_t position, int index) {
  uint64_t r = rel(c, position);
  if (r >= half_of(c)) return 1;
  return r == 0 && index < c->expected_index;
}

static int at_expected(const seq_channel *c, uint64_t position, int index) {
  return rel(c, position) == 0 && index == c->expected_index;
}

static int below_high(const seq_channel *c, uint64_t position) {
  return rel(c, position) < rel(c, c->high);
}

static int gap_of(const seq_channel *c, uint64_t position) {
  uint64_t r = rel(c, position);
  for (int g = 0; g < c->gap_count; g++)
    if (rel(c, c->gaps[g].first) <= r && r <= rel(c, c->gaps[g].last)) return g;
  return -1;
}

/* held messages by position and index */

static unsigned bucket_of(uint64_t position, int index) {
  return (unsigned)((position * 0x9E3779B97F4A7C15ull + (uint64_t)index) >> 54) % SEQ_BUCKETS;
}

static seq_node *held_find(seq_channel *c, uint64_t position, int index) {
  for (seq_node *n = c->held[bucket_of(position, index)]; n; n = n->next)
    if (n->position == position && n->index == index) return n;
  return NULL;
}

static void held_put(seq_channel *c, const seq_msg *m) {
  uint64_t position = m->position & mask_of(c);
  int index = key_index(c, m);
  unsigned b = bucket_of(position, index);
  seq_node *n = (seq_node *)malloc(sizeof(*n));
  n->msg = *m;
  n->position = position;
  n->index = index;
  n->next = c->held[b];
  c->held[b] = n;
  c->held_count++;
}

static int held_take(seq_channel *c, uint64_t position, int index, seq_msg *out) {
  unsigned b = bucket_of(position, index);
  for (seq_node **p = &c->held[b]; *p; p = &(*p)->next) {
    if ((*p)->position == position && (*p)->index == index) {
      seq_node *n = *p;
      *out = n->msg;
      *p = n->next;
      free(n);
      c->held_count--;
      return 1;
    }
  }
  return 0;
}

/* next expected index of a packet inside a gap, whose held messages are always its first ones */
static int held_run(seq_channel *c, uint64_t position) {
  int index = 0;
  while (held_find(c, position, index)) index++;
  return index;
}

static void held_flush(seq_channel *c) {
  for (int b = 0; b < SEQ_BUCKETS; b++) {
    while (c->held[b]) {
      seq_node *n = c->held[b];
      c->held[b] = n->next;
      free(n);
    }
  }
  c->held_count = 0;
}

/* reorder buffer quota */

static int cells_of(int length) {
  int cells = (length + SEQ_CELL_BYTES - 1) / SEQ_CELL_BYTES;
  return cells < 1 ? 1 : cells;
}

/* what each port's packet in progress may still take: its flit bound less its messages so far */
typedef struct {
  int bound;
  int bound_given;
  int rest;
  int unbounded;
} seq_rest;

static seq_rest seq_rests[HFH_REF_PORTS];

static void rest_follow(int port, const seq_msg *m) {
  seq_rest *r = &seq_rests[port];
  if (m->kind != HFH_REF_SEQ_MESSAGE || m->last) {
    r->rest = 0;
    r->unbounded = 0;
  } else {
    int left = m->first ? r->bound : r->rest;
    if (m->first) r->unbounded = !r->bound_given || r->bound >= SEQ_FLIT_BOUND_LIMIT;
    left -= cells_of(m->length);
    r->rest = left > 0 ? left : 0;
  }
  if (m->first) r->bound_given = 0;
}

void hfh_ref_seq_packet_bound(int port, int flits) {
  if (port < 0 || port >= HFH_REF_PORTS) return;
  seq_rests[port].bound = flits;
  seq_rests[port].bound_given = 1;
}

static long long committed_cells(void) {
  long long total = 0;
  for (int ch = 0; ch < seq_channel_count; ch++) {
    const seq_channel *c = &seq_channels[ch];
    total += c->cells > c->reserve ? c->cells : c->reserve;
  }
  return total;
}

/* A second copy is granted where its cells and the rest of the other port's packet would be, and
   takes its own cells. */
static int quota_take(seq_channel *c, seq_msg *m, int second) {
  int cells = cells_of(m->length);
  long long asked = cells;
  long long used = c->cells;
  long long floor = used > c->reserve ? used : c->reserve;
  long long limit = (long long)c->reserve + c->cap;
  if (second) {
    const seq_rest *other = &seq_rests[m->port ^ 1];
    if (other->unbounded) return 0;
    asked += other->rest;
  }
  if (used + asked > limit) return 0;
  if (used + asked > c->reserve && committed_cells() + (used + asked - floor) > seq_total_cells)
    return 0;
  c->cells += cells;
  m->cells = cells;
  return 1;
}

static void quota_free(seq_channel *c, seq_msg *m) {
  c->cells -= m->cells;
  m->cells = 0;
}

/* items */

static void emit_message(seq_channel *c, seq_msg *m) {
  seq_item *item = item_new(c);
  item->kind = HFH_REF_SEQ_MESSAGE;
  item->line = m->line;
  item->index = m->index;
  item->length = m->length;
  item->first = m->first;
  item->last = m->last;
  item->packet_mode = packet_mode(c);
  item->position = m->position & mask_of(c);
  item->position_last = item->position;
  item->timestamp = m->timestamp;
  item->tag = m->tag;
  c->counters[HFH_REF_SEQ_MESSAGES]++;
  if (m->line == HFH_REF_SEQ_LINE_R) c->counters[HFH_REF_SEQ_RECOVERED]++;
  if (m->cells) quota_free(c, m);
}

static void emit_heartbeat(seq_channel *c, const seq_msg *m, int optional) {
  seq_item *item = item_new(c);
  item->kind = HFH_REF_SEQ_HEARTBEAT;
  item->line = m->line;
  item->first = 1;
  item->last = 1;
  item->packet_mode = packet_mode(c);
  item->position = m->position & mask_of(c);
  item->position_last = item->position;
  item->timestamp = m->timestamp;
  item->tag = m->tag;
  item->optional = optional;
}

static void emit_gap(seq_channel *c, uint64_t first, uint64_t last) {
  seq_item *item = item_new(c);
  item->kind = HFH_REF_SEQ_GAP;
  item->line = HFH_REF_SEQ_LINE_BLOCK;
  item->length = 8;
  item->packet_mode = packet_mode(c);
  item->position = first;
  item->position_last = last;
  c->counters[HFH_REF_SEQ_LOST]++;
}

static void emit_session(seq_channel *c) {
  seq_item *item = item_new(c);
  item->kind = HFH_REF_SEQ_SESSION;
  item->line = HFH_REF_SEQ_LINE_BLOCK;
  item->length = 10;
  item->packet_mode = packet_mode(c);
  item->position = c->expected;
  item->position_last = c->expected;
  item->session_low = c->current.low;
  item->session_high = c->current.high;
}

/* gaps */

static void gap_remove(seq_channel *c, int g) {
  for (int k = g; k + 1 < c->gap_count; k++) c->gaps[k] = c->gaps[k + 1];
  c->gap_count--;
}

static void gap_expire(seq_channel *c, seq_gap *gap) {
  gap->timed = 0;
  gap->state = c->recovery == HFH_REF_SEQ_NONE ? HFH_REF_SEQ_GAP_LOST : HFH_REF_SEQ_GAP_REQUESTED;
}

/* a gap's window is skipped in the single-line modes, when the other line is down, and at 0 */
static void gap_window_start(seq_channel *c, seq_gap *gap, int line) {
  int other_down = (line == HFH_REF_SEQ_LINE_A && !c->up[1]) ||
                   (line == HFH_REF_SEQ_LINE_B && !c->up[0]);
  gap->state = HFH_REF_SEQ_GAP_WAITING;
  if (c->gap_window == 0 || c->arbitration != HFH_REF_SEQ_AB || other_down) {
    gap_expire(c, gap);
    return;
  }
  gap->timed = 1;
  gap->deadline = seq_ticks + c->gap_window;
}

/* H as hfh_seq keeps it, which stays at E while packet E is part delivered */
static uint64_t open_base(const seq_channel *c) {
  if (packet_mode(c) && c->expected_index && c->high == ((c->expected + 1) & mask_of(c)))
    return c->expected;
  return c->high;
}

/* open [H, top) below a position or heartbeat at top, 0 when a fifth gap would be needed */
static int gap_open_above(seq_channel *c, uint64_t top, int line) {
  uint64_t mask = mask_of(c);
  uint64_t base = open_base(c);
  if (rel(c, top) <= rel(c, base)) return 1;
  if (c->gap_count > 0) {
    seq_gap *tail = &c->gaps[c->gap_count - 1];
    if (((tail->last + 1) & mask) == c->high && tail->state != HFH_REF_SEQ_GAP_LOST) {
      tail->last = (top - 1) & mask;
      if (tracing())
        printf("ref: channel %d tail gap extended to %llu..%llu\n", (int)(c - seq_channels),
               (unsigned long long)tail->first, (unsigned long long)tail->last);
      return 1;
    }
  }
  if (c->gap_count == SEQ_GAPS) return 0;
  seq_gap *gap = &c->gaps[c->gap_count++];
  memset(gap, 0, sizeof(*gap));
  gap->first = base;
  gap->last = (top - 1) & mask;
  gap_window_start(c, gap, line);
  /* a gap over packet E alone only bounds the wait for the rest of that packet */
  if (!(c->expected_index && rel(c, top) == 1)) c->counters[HFH_REF_SEQ_GAPS]++;
  if (tracing())
    printf("ref: channel %d gap opened %llu..%llu\n", (int)(c - seq_channels),
           (unsigned long long)gap->first, (unsigned long long)gap->last);
  return 1;
}

/* E moves past one position or one message of a packet, and H never lies below it */
static void expected_step(seq_channel *c, const seq_msg *m) {
  uint64_t mask = mask_of(c);
  uint64_t floor;
  if (key_last(c, m)) {
    c->expected = (c->expected + 1) & mask;
    c->expected_index = 0;
  } else {
    c->expected_index++;
  }
  floor = c->expected_index ? (c->expected + 1) & mask : c->expected;
  if (((floor - c->high) & mask) != 0 && ((floor - c->high) & mask) < half_of(c)) c->high = floor;
  c->heartbeat_done = 0;
}

static void count_duplicate(seq_channel *c, const seq_msg *m) {
  if (m->line == HFH_REF_SEQ_LINE_A) c->counters[HFH_REF_SEQ_DUP_A]++;
  else if (m->line == HFH_REF_SEQ_LINE_B) c->counters[HFH_REF_SEQ_DUP_B]++;
  else c->counters[HFH_REF_SEQ_DUP_R]++;
}

/* a lost range makes duplicates of the messages that copies still arriving hold inside it */
static void drop_held_in(seq_channel *c, uint64_t first, uint64_t last) {
  for (int b = 0; b < SEQ_BUCKETS && c->held_count; b++) {
    seq_node **p = &c->held[b];
    while (*p) {
      uint64_t r = rel(c, (*p)->position);
      seq_node *n = *p;
      if (r < rel(c, first) || r > rel(c, last)) {
        p = &n->next;
        continue;
      }
      count_duplicate(c, &n->msg);
      if (n->msg.cells) quota_free(c, &n->msg);
      *p = n->next;
      free(n);
      c->held_count--;
    }
  }
}

/* deliver held runs at E and lost head gaps, in position order */
static void advance(seq_channel *c) {
  for (;;) {
    seq_msg m;
    if (c->held_count && held_take(c, c->expected, c->expected_index, &m)) {
      emit_message(c, &m);
      expected_step(c, &m);
      c->drain_possible = 1;
      continue;
    }
    /* a lost head gap also ends a part delivered packet E */
    if (c->gap_count && c->gaps[0].first == c->expected &&
        c->gaps[0].state == HFH_REF_SEQ_GAP_LOST) {
      emit_gap(c, c->gaps[0].first, c->gaps[0].last);
      if (packet_mode(c)) drop_held_in(c, c->gaps[0].first, c->gaps[0].last);
      c->expected = (c->gaps[0].last + 1) & mask_of(c);
      c->expected_index = 0;
      gap_remove(c, 0);
      c->heartbeat_done = 0;
      continue;
    }
    break;
  }
}

/* judging */

static void note_tie(seq_channel *c, const seq_msg *m, uint64_t position, int index) {
  if (m->line > HFH_REF_SEQ_LINE_B || seq_tie_cycles < 0) return;
  for (int k = 0; k < SEQ_TIES; k++) {
    seq_tie *tie = &c->ties[k];
    seq_item *item;
    if (!tie->valid || tie->line == m->line) continue;
    if (tie->position != position || tie->index != index) continue;
    if (m->arrival < tie->arrival || m->arrival - tie->arrival > (uint64_t)seq_tie_cycles) continue;
    item = &c->items[tie->item];
    if (item->alt_line >= 0) return;
    item->alt_line = m->line;
    item->alt_tag = m->tag;
    item->alt_timestamp = m->timestamp;
    c->counters[HFH_REF_SEQ_TIES]++;
    return;
  }
}

static void ties_clear(seq_channel *c) { memset(c->ties, 0, sizeof(c->ties)); }

static void drop_duplicate(seq_channel *c, seq_msg *m) {
  note_tie(c, m, m->position & mask_of(c), key_index(c, m));
  count_duplicate(c, m);
  if (m->cells) quota_free(c, m);
}

static void refuse(seq_channel *c, seq_msg *m) {
  c->counters[HFH_REF_SEQ_REFUSED]++;
  if (m->cells) quota_free(c, m);
}

static void deliver_at_expected(seq_channel *c, seq_msg *m) {
  uint64_t position = m->position & mask_of(c);
  int g = c->gap_count ? 0 : -1;
  emit_message(c, m);
  c->ties[c->tie_next].valid = 1;
  c->ties[c->tie_next].item = c->item_count - 1;
  c->ties[c->tie_next].position = position;
  c->ties[c->tie_next].index = key_index(c, m);
  c->ties[c->tie_next].line = m->line;
  c->ties[c->tie_next].arrival = m->arrival;
  c->tie_next = (c->tie_next + 1) % SEQ_TIES;
  /* the head gap keeps covering packet E until its last message */
  if (g == 0 && key_last(c, m) && c->gaps[0].first == position) {
    if (c->gaps[0].first == c->gaps[0].last) gap_remove(c, 0);
    else c->gaps[0].first = (position + 1) & mask_of(c);
  }
  expected_step(c, m);
  advance(c);
}

/* take position out of gap g, 0 when that needs a fifth gap */
static int gap_take(seq_channel *c, int g, uint64_t position, int line) {
  uint64_t mask = mask_of(c);
  seq_gap *gap = &c->gaps[g];
  if (gap->first == position && gap->last == position) {
    gap_remove(c, g);
  } else if (gap->first == position) {
    gap->first = (position + 1) & mask;
  } else if (gap->last == position) {
    gap->last = (position - 1) & mask;
  } else {
    if (c->gap_count == SEQ_GAPS) return 0;
    for (int k = c->gap_count; k > g + 1; k--) c->gaps[k] = c->gaps[k - 1];
    c->gap_count++;
    seq_gap *upper = &c->gaps[g + 1];
    *upper = c->gaps[g];
    upper->first = (position + 1) & mask;
    c->gaps[g].last = (position - 1) & mask;
    if (upper->state == HFH_REF_SEQ_GAP_WAITING) gap_window_start(c, upper, line);
  }
  return 1;
}

/* split gap g below position, which becomes the first position of the upper part */
static int gap_split_below(seq_channel *c, int g, uint64_t position, int line) {
  seq_gap *upper;
  if (c->gaps[g].first == position) return 1;
  if (c->gap_count == SEQ_GAPS) return 0;
  for (int k = c->gap_count; k > g + 1; k--) c->gaps[k] = c->gaps[k - 1];
  c->gap_count++;
  upper = &c->gaps[g + 1];
  *upper = c->gaps[g];
  upper->first = position;
  c->gaps[g].last = (position - 1) & mask_of(c);
  if (upper->state == HFH_REF_SEQ_GAP_WAITING) gap_window_start(c, upper, line);
  if (tracing())
    printf("ref: channel %d gap split at %llu\n", (int)(c - seq_channels),
           (unsigned long long)position);
  return 1;
}

/* the held messages of a packet inside a gap from index from on are refused */
static void refuse_held(seq_channel *c, uint64_t position, int from) {
  seq_msg held;
  for (int k = held_run(c, position) - 1; k >= from && held_take(c, position, k, &held); k--)
    refuse(c, &held);
}

static int copy_tracks(int port, int channel, uint64_t position) {
  return port >= 0 && port < HFH_REF_PORTS && seq_packets[port].valid &&
         seq_packets[port].channel == channel && seq_packets[port].position == position;
}

/* A packet inside a gap is held message by message from its next expected index and leaves the
   gap with its last message. A quota refusal discards what this copy held. */
static void hold_packet_in_gap(seq_channel *c, seq_msg *m, int g) {
  uint64_t position = m->position & mask_of(c);
  int channel = (int)(c - seq_channels);
  int next = held_run(c, position);
  int tracked = copy_tracks(m->port, channel, position);
  if (m->index < next) {
    drop_duplicate(c, m);
    return;
  }
  if (m->index > next) {
    refuse(c, m);
    return;
  }
  if (!m->cells && !quota_take(c, m, 0)) {
    refuse(c, m);
    if (tracked && seq_packets[m->port].held_from >= 0) {
      refuse_held(c, position, seq_packets[m->port].held_from);
      seq_packets[m->port].held_from = -1;
    }
    return;
  }
  if (!m->last) {
    held_put(c, m);
    if (tracked && seq_packets[m->port].held_from < 0) seq_packets[m->port].held_from = m->index;
    return;
  }
  if (!gap_take(c, g, position, m->line)) {
    refuse(c, m);
    refuse_held(c, position, 0);
    if (tracked) seq_packets[m->port].held_from = -1;
    return;
  }
  if (tracked) seq_packets[m->port].held_from = -1;
  held_put(c, m);
  advance(c);
}

/* a message inside gap g, not at E */
static void hold_in_gap(seq_channel *c, seq_msg *m, int g) {
  if (packet_mode(c)) {
    hold_packet_in_gap(c, m, g);
    return;
  }
  if (!m->cells && !quota_take(c, m, 0)) {
    refuse(c, m);
    return;
  }
  if (!gap_take(c, g, m->position & mask_of(c), m->line)) {
    refuse(c, m);
    return;
  }
  held_put(c, m);
  advance(c);
}

/* A copy of a packet inside a gap ended in error with some of its messages held. They stand,
   and the packet becomes the first position of its gap, with a split below it where needed. */
static void packet_cut_in_gap(seq_channel *c, uint64_t position, int line) {
  int g = gap_of(c, position);
  if (g < 0 || rel(c, position) == 0 || held_run(c, position) == 0) return;
  if (!gap_split_below(c, g, position, line)) refuse_held(c, position, 0);
}

/* a message of a packet that closed, or of a line R response */
static void judge_closed(seq_channel *c, seq_msg *m) {
  uint64_t position = m->position & mask_of(c);
  int index = key_index(c, m);
  int g;

  if (below_expected(c, position, index)) {
    drop_duplicate(c, m);
    return;
  }

  g = gap_of(c, position);

  /* Above the expected index of packet E a message is refused until the packet is started and a
     duplicate after. A line R message needs a gap over E to count. */
  if (packet_mode(c) && rel(c, position) == 0 && index > c->expected_index &&
      (m->line != HFH_REF_SEQ_LINE_R || g >= 0)) {
    if (c->expected_index == 0) refuse(c, m);
    else drop_duplicate(c, m);
    return;
  }
  if (below_high(c, position) && g < 0 && !at_expected(c, position, index)) {
    /* the rest of a packet whose first messages are held */
    seq_node *before = index ? held_find(c, position, index - 1) : NULL;
    if (packet_mode(c) && before && !before->msg.last && !held_find(c, position, index) &&
        (m->line != HFH_REF_SEQ_LINE_R || seq_closing_recovery)) {
      if (!m->cells && !quota_take(c, m, 0)) {
        refuse(c, m);
        return;
      }
      held_put(c, m);
      return;
    }
    drop_duplicate(c, m);
    return;
  }
  if (m->line == HFH_REF_SEQ_LINE_R && g < 0) {
    drop_duplicate(c, m);
    return;
  }
  if (at_expected(c, position, index)) {
    deliver_at_expected(c, m);
    return;
  }
  if (g >= 0) {
    hold_in_gap(c, m, g);
    return;
  }
  /* at or above H */
  if (!m->cells && !quota_take(c, m, 0)) {
    refuse(c, m);
    return;
  }
  if (!gap_open_above(c, position, m->line)) {
    refuse(c, m);
    return;
  }
  held_put(c, m);
  if (rel(c, (position + 1) & mask_of(c)) > rel(c, c->high)) c->high = (position + 1) & mask_of(c);
  advance(c);
}

static void judge_heartbeat(seq_channel *c, const seq_msg *m) {
  uint64_t position = m->position & mask_of(c);
  if (m->line == HFH_REF_SEQ_LINE_R) return;
  if (rel(c, position) == 0 && c->expected_index == 0) {
    if (c->heartbeat_done == 1) return;
    emit_heartbeat(c, m, c->drain_possible);
    c->heartbeat_done = c->drain_possible ? 2 : 1;
    return;
  }
  if (rel(c, position) >= half_of(c) || rel(c, position) <= rel(c, open_base(c))) return;
  if (!gap_open_above(c, position, m->line)) return;
  c->high = position;
  advance(c);
}

/* messages of a closed packet that land at E go out through the drain list */
static void judge_any_closed(seq_channel *c, seq_msg *m) {
  int before = c->item_count;
  if (m->kind == HFH_REF_SEQ_HEARTBEAT) {
    judge_heartbeat(c, m);
    return;
  }
  judge_closed(c, m);
  if (c->item_count != before) c->drain_possible = 1;
}

/* sessions */

static int same_session(const seq_session *s, const seq_msg *m) {
  return s->valid && s->low == m->session_low && s->high == m->session_high;
}

/* a line that has not carried the current session may still send an older one */
static int line_behind(const seq_channel *c, int line) {
  if (c->arbitration != HFH_REF_SEQ_AB) return 0;
  if (line != HFH_REF_SEQ_LINE_A && line != HFH_REF_SEQ_LINE_B) return 0;
  return c->up[line ^ 1] && !c->carried[line];
}

static void carried_only(seq_channel *c, int line) {
  c->carried[0] = line == HFH_REF_SEQ_LINE_A;
  c->carried[1] = line == HFH_REF_SEQ_LINE_B;
}

static void session_set(seq_session *s, const seq_msg *m) {
  s->valid = 1;
  s->low = m->session_low;
  s->high = m->session_high;
}

/* report every open gap of the old session and deliver the runs between them */
static void session_close_old(seq_channel *c) {
  for (int g = 0; g < c->gap_count; g++) {
    c->gaps[g].state = HFH_REF_SEQ_GAP_LOST;
    c->gaps[g].timed = 0;
  }
  advance(c);
  held_flush(c);
  c->cells = 0;
}

static void session_change(seq_channel *c) {
  session_close_old(c);
  c->previous = c->current;
  c->current = c->pending;
  c->pending.valid = 0;
  c->hold = 0;
  c->carried[0] = c->pending_closed[0];
  c->carried[1] = c->pending_closed[1];
  c->epoch = (c->epoch + 1) & 0xff;
  c->expected = profile_of(c)->first_sequence & mask_of(c);
  c->expected_index = 0;
  c->high = c->expected;
  c->gap_count = 0;
  c->heartbeat_done = 0;
  ties_clear(c);
  emit_session(c);
  for (int k = 0; k < c->pending_msgs.n; k++) judge_any_closed(c, &c->pending_msgs.v[k]);
  list_clear(&c->pending_msgs);
}

static void synchronize(seq_channel *c, const seq_msg *first) {
  c->synced = 1;
  session_set(&c->current, first);
  carried_only(c, first->line);
  c->previous.valid = 0;
  c->epoch = (c->epoch + 1) & 0xff;
  /* at the position the header gives message 0, also when the run starts later in the packet */
  c->expected = packet_mode(c) ? first->position & mask_of(c)
                               : (first->position - (uint64_t)first->index) & mask_of(c);
  c->expected_index = 0;
  c->high = c->expected;
  c->gap_count = 0;
  c->heartbeat_done = 0;
  emit_session(c);
}

/* a closed packet of an id that is neither current nor previous */
static void session_packet(seq_channel *c, seq_list *msgs, int line) {
  int other_down = (line == HFH_REF_SEQ_LINE_A && !c->up[1]) ||
                   (line == HFH_REF_SEQ_LINE_B && !c->up[0]);
  if (c->hold) {
    for (int k = 0; k < msgs->n; k++) list_push(&c->pending_msgs, &msgs->v[k]);
    if (line == HFH_REF_SEQ_LINE_A || line == HFH_REF_SEQ_LINE_B) c->pending_closed[line] = 1;
    if (line != c->hold_line) session_change(c);
    return;
  }
  session_set(&c->pending, &msgs->v[0]);
  c->pending_closed[0] = line == HFH_REF_SEQ_LINE_A;
  c->pending_closed[1] = line == HFH_REF_SEQ_LINE_B;
  list_clear(&c->pending_msgs);
  for (int k = 0; k < msgs->n; k++) list_push(&c->pending_msgs, &msgs->v[k]);
  if (c->arbitration != HFH_REF_SEQ_AB || other_down || c->gap_window == 0) {
    session_change(c);
    return;
  }
  c->hold = 1;
  c->hold_line = line;
  c->hold_deadline = seq_ticks + c->gap_window;
}

static void count_stale(seq_channel *c, seq_msg *m) {
  if (m->kind == HFH_REF_SEQ_HEARTBEAT) return;
  c->counters[HFH_REF_SEQ_STALE]++;
  if (m->cells) quota_free(c, m);
}

/* a packet closed without error: judge its provisional messages again */
static void run_close(seq_channel *c, seq_run *run) {
  seq_list *msgs = &run->msgs;
  if (msgs->n == 0) return;
  if (!c->synced && msgs->v[0].kind == HFH_REF_SEQ_HEARTBEAT) {
    /* hfh_seq judges a heartbeat that synchronizes again in a follow-up event, and a message of
       the other port that moves E first makes it drop the heartbeat */
    synchronize(c, &msgs->v[0]);
    emit_heartbeat(c, &msgs->v[0], 1);
    c->heartbeat_done = 2;
  } else if (!c->synced) {
    synchronize(c, &msgs->v[0]);
    for (int k = 0; k < msgs->n; k++) judge_any_closed(c, &msgs->v[k]);
  } else if (same_session(&c->current, &msgs->v[0])) {
    if (run->line == HFH_REF_SEQ_LINE_A || run->line == HFH_REF_SEQ_LINE_B)
      c->carried[run->line] = 1;
    for (int k = 0; k < msgs->n; k++) judge_any_closed(c, &msgs->v[k]);
  } else if (same_session(&c->previous, &msgs->v[0])) {
    for (int k = 0; k < msgs->n; k++) count_stale(c, &msgs->v[k]);
  } else if (c->hold && !same_session(&c->pending, &msgs->v[0])) {
    for (int k = 0; k < msgs->n; k++) count_stale(c, &msgs->v[k]);
  } else if (!c->hold && line_behind(c, run->line)) {
    for (int k = 0; k < msgs->n; k++) count_stale(c, &msgs->v[k]);
  } else {
    session_packet(c, msgs, run->line);
  }
  list_clear(msgs);
}

static void run_discard(seq_channel *c, seq_run *run) {
  for (int k = 0; k < run->msgs.n; k++)
    if (run->msgs.v[k].cells) quota_free(c, &run->msgs.v[k]);
  list_clear(&run->msgs);
}

/* The other port of the lane has an open run of the channel and session that contains the
   position of this port's message, which is then a second copy when it would be provisional. */
static int other_run_holds(const seq_channel *c, const seq_msg *m) {
  const seq_run *other;
  const seq_msg *first;
  int channel = (int)(c - seq_channels);
  if (m->kind != HFH_REF_SEQ_MESSAGE || m->port >= HFH_REF_RECOVERY_PORT) return 0;
  if (m->line != HFH_REF_SEQ_LINE_A && m->line != HFH_REF_SEQ_LINE_B) return 0;
  other = &seq_runs[m->port ^ 1];
  if (!other->open || other->channel != channel || other->msgs.n == 0) return 0;
  if (!same_session(&other->session, m)) return 0;
  first = &other->msgs.v[0];
  if (first->kind != HFH_REF_SEQ_MESSAGE) return 0;
  if (packet_mode(c)) return m->position == first->position;
  return ((m->position - first->position) & mask_of(c)) < (uint64_t)other->msgs.n;
}

/* hold a message in its port's provisional run */
static void provisional(seq_channel *c, seq_run *run, seq_msg *m) {
  if (run->refused) {
    refuse(c, m);
    return;
  }
  if (m->kind != HFH_REF_SEQ_HEARTBEAT) {
    if (run->msgs.n >= SEQ_PROVISIONAL) {
      refuse(c, m);
      return;
    }
    /* the rest of the packet is refused, and in packet sequencing what it held so far too */
    if (!m->cells && !quota_take(c, m, other_run_holds(c, m))) {
      refuse(c, m);
      if (packet_mode(c)) {
        c->counters[HFH_REF_SEQ_REFUSED] += run->msgs.n;
        run_discard(c, run);
      }
      run->refused = 1;
      return;
    }
  }
  list_push(&run->msgs, m);
}

/* a second copy whose packet has no provisional message and no quota refusal yet is a duplicate
   where it would be refused */
static int held_by_other_run(const seq_channel *c, const seq_run *run, const seq_msg *m) {
  int channel = (int)(c - seq_channels);
  if (run->open && run->channel == channel && (run->msgs.n > 0 || run->refused)) return 0;
  return other_run_holds(c, m);
}

static void refuse_unless_held(seq_channel *c, seq_run *run, seq_msg *m) {
  if (held_by_other_run(c, run, m)) count_duplicate(c, m);
  else refuse(c, m);
}

/* a position above H that would need a fifth gap when its message is judged */
static int gap_slot_missing(const seq_channel *c, uint64_t position) {
  uint64_t base = open_base(c);
  if (rel(c, position) <= rel(c, base)) return 0;
  if (c->gap_count > 0) {
    const seq_gap *tail = &c->gaps[c->gap_count - 1];
    if (((tail->last + 1) & mask_of(c)) == c->high && tail->state != HFH_REF_SEQ_GAP_LOST) return 0;
  }
  return c->gap_count == SEQ_GAPS;
}

/* Both lines hold a position provisionally. Only the refusals of a message that starts no run of
   its own port are compared with the other port's run: the index rule of packet sequencing, the
   quota, and a fifth gap for a packet that closes with it. */
static void provisional_unless_held(seq_channel *c, seq_run *run, seq_msg *m, int above_high) {
  int channel = (int)(c - seq_channels);
  int starts = !(run->open && run->channel == channel && (run->msgs.n > 0 || run->refused));
  if (!starts || m->kind != HFH_REF_SEQ_MESSAGE) {
    provisional(c, run, m);
    return;
  }
  if (packet_mode(c) && m->index > 0) {
    refuse_unless_held(c, run, m);
    return;
  }
  if (held_by_other_run(c, run, m)) {
    if (!quota_take(c, m, 1)) {
      count_duplicate(c, m);
      return;
    }
    if (above_high && m->last && gap_slot_missing(c, m->position & mask_of(c))) {
      quota_free(c, m);
      count_duplicate(c, m);
      return;
    }
  }
  provisional(c, run, m);
}

/* the next message of the packet after the last one held in the port's provisional run */
static int continues_run(const seq_channel *c, const seq_run *run, const seq_msg *m) {
  const seq_msg *before;
  if (run->msgs.n == 0 || m->line == HFH_REF_SEQ_LINE_R) return 0;
  before = &run->msgs.v[run->msgs.n - 1];
  if (before->kind != HFH_REF_SEQ_MESSAGE) return 0;
  if (packet_mode(c)) return m->position == before->position && m->index == before->index + 1;
  return m->position == ((before->position + 1) & mask_of(c));
}

/* a message of the current session as it arrives */
static void judge_live(seq_channel *c, seq_run *run, seq_msg *m) {
  uint64_t position = m->position & mask_of(c);
  int index = key_index(c, m);

  /* a message at E discards the port's run, whose positions all lie below it */
  if (at_expected(c, position, index) && run->open && run->channel == (int)(c - seq_channels)) {
    for (int k = 0; k < run->msgs.n; k++) drop_duplicate(c, &run->msgs.v[k]);
    list_clear(&run->msgs);
    run->refused = 0;
  }

  if (m->line != HFH_REF_SEQ_LINE_R && rel(c, position) != 0 &&
      !below_expected(c, position, index) && !below_high(c, position) &&
      gap_of(c, position) < 0) {
    provisional_unless_held(c, run, m, 1);
    return;
  }

  /* A run stays provisional when the other line moved H past it or opened a gap over it, and in
     packet sequencing also when the other line delivered the start of its packet. */
  if (continues_run(c, run, m) && !below_expected(c, position, index) &&
      !at_expected(c, position, index)) {
    provisional(c, run, m);
    return;
  }
  judge_closed(c, m);
}

static int same_pair(const seq_session *a, const seq_session *b) {
  return a->valid && b->valid && a->low == b->low && a->high == b->high;
}

/* A packet-sequenced line R packet inside a gap away from E is held in the run of the recovery
   input from its message 0 and judged when its last message arrives or when the run is cut, by an
   abort or by a message that does not follow it. The messages of a cut run stand like those of any
   copy cut inside a gap, and the message that cut it cannot start a run itself. */
static void recovery_close(seq_run *run, int cut) {
  seq_channel *c = &seq_channels[run->channel];
  int before = held_run(c, run->position);
  if (cut && !(c->synced && same_pair(&c->current, &run->session))) {
    run_discard(c, run);
  } else {
    seq_closing_recovery = 1;
    for (int k = 0; k < run->msgs.n; k++) judge_any_closed(c, &run->msgs.v[k]);
    seq_closing_recovery = 0;
    if (cut && held_run(c, run->position) > before)
      packet_cut_in_gap(c, run->position, HFH_REF_SEQ_LINE_R);
  }
  list_clear(&run->msgs);
  run->open = 0;
  run->refused = 0;
}

static void recovery_message(seq_channel *c, int channel, seq_run *run, seq_msg *m) {
  uint64_t position = m->position & mask_of(c);
  int current = c->synced && same_session(&c->current, m);
  int dropped = 0;

  if (run->open && (run->msgs.n > 0 || run->refused)) {
    const seq_msg *before = run->msgs.n ? &run->msgs.v[run->msgs.n - 1] : NULL;
    int follows = run->channel == channel && current &&
                  (run->refused ? position == run->position && !m->first
                                : before && position == before->position &&
                                      m->index == before->index + 1);
    if (follows && at_expected(c, position, key_index(c, m))) {
      for (int k = 0; k < run->msgs.n; k++) drop_duplicate(c, &run->msgs.v[k]);
      list_clear(&run->msgs);
      run->open = 0;
      run->refused = 0;
      judge_closed(c, m);
      return;
    }
    if (follows) {
      provisional(c, run, m);
      if (m->last) recovery_close(run, 0);
      return;
    }
    recovery_close(run, 1);
    dropped = 1;
  }

  if (!current) {
    c->counters[HFH_REF_SEQ_STALE]++;
    return;
  }
  if (gap_of(c, position) >= 0 && rel(c, position) != 0 && m->index == 0 && !m->last) {
    if (dropped) {
      refuse(c, m);
      return;
    }
    run->open = 1;
    run->channel = channel;
    run->line = m->line;
    run->refused = 0;
    run->position = position;
    session_set(&run->session, m);
    list_clear(&run->msgs);
    provisional(c, run, m);
    return;
  }
  judge_closed(c, m);
}

/* An aborted copy of a partly delivered packet E opens [E, E] when no gap covers it. The held
   messages of an aborted copy inside a gap stand. */
static void abort_packet(seq_channel *c, int channel, int port, int line) {
  uint64_t mask = mask_of(c);
  int held;
  if (!seq_packets[port].valid) return;
  seq_packets[port].valid = 0;
  held = seq_packets[port].held_from >= 0;
  seq_packets[port].held_from = -1;
  if (!packet_mode(c) || !c->synced || seq_packets[port].channel != channel) return;
  if (!same_pair(&c->current, &seq_packets[port].session)) return;
  if (rel(c, seq_packets[port].position) != 0) {
    if (held) packet_cut_in_gap(c, seq_packets[port].position, line);
    return;
  }
  if (c->expected_index == 0) return;
  if (gap_of(c, c->expected) >= 0) return;
  if (!gap_open_above(c, (c->expected + 1) & mask, line)) return;
  c->high = (c->expected + 1) & mask;
  advance(c);
}

/* a port's packet that ends without its last message held is cut like an aborted one */
static void packet_left(int port) {
  seq_channel *c = &seq_channels[seq_packets[port].channel];
  int held = seq_packets[port].held_from >= 0;
  seq_packets[port].valid = 0;
  seq_packets[port].held_from = -1;
  if (!held || !packet_mode(c) || !c->synced) return;
  if (!same_pair(&c->current, &seq_packets[port].session)) return;
  packet_cut_in_gap(c, seq_packets[port].position, seq_packets[port].line);
}

/* set-up */

static void channel_clear(seq_channel *c) {
  held_flush(c);
  c->cells = 0;
  c->synced = 0;
  c->epoch = 0;
  c->expected = 0;
  c->expected_index = 0;
  c->high = 0;
  c->gap_count = 0;
  c->heartbeat_done = 0;
  c->drain_possible = 0;
  c->current.valid = 0;
  c->previous.valid = 0;
  c->pending.valid = 0;
  c->hold = 0;
  c->carried[0] = 0;
  c->carried[1] = 0;
  ties_clear(c);
  list_clear(&c->pending_msgs);
}

void hfh_ref_seq_reset(int channels, int cells) {
  for (int ch = 0; ch < HFH_REF_SEQ_CHANNELS; ch++) {
    seq_channel *c = &seq_channels[ch];
    held_flush(c);
    free(c->items);
    free(c->pending_msgs.v);
    memset(c, 0, sizeof(*c));
  }
  for (int p = 0; p < HFH_REF_PORTS; p++) {
    free(seq_runs[p].msgs.v);
    memset(&seq_runs[p], 0, sizeof(seq_runs[p]));
  }
  memset(seq_packets, 0, sizeof(seq_packets));
  memset(seq_rests, 0, sizeof(seq_rests));
  memset(seq_profiles, 0, sizeof(seq_profiles));
  seq_channel_count = channels > HFH_REF_SEQ_CHANNELS ? HFH_REF_SEQ_CHANNELS : channels;
  seq_total_cells = cells;
  seq_ticks = 0;
  seq_tie_cycles = 0;
}

void hfh_ref_seq_profile(int slot, int sequence_bytes, int packet_sequencing,
                         long long first_sequence) {
  if (slot < 0 || slot >= HFH_REF_PROFILES) return;
  seq_profiles[slot].sequence_bytes = sequence_bytes;
  seq_profiles[slot].packet_sequencing = packet_sequencing;
  seq_profiles[slot].first_sequence = (uint64_t)first_sequence;
}

void hfh_ref_seq_commit(int channel, int enable, int profile, int arbitration, int recovery,
                        int gap_window, int line_timeout, int reserve_cells, int cap_cells) {
  seq_channel *c;
  if (channel < 0 || channel >= seq_channel_count) return;
  c = &seq_channels[channel];
  if (c->enabled && !enable) {
    channel_clear(c);
    for (int p = 0; p < HFH_REF_PORTS; p++)
      if (seq_runs[p].open && seq_runs[p].channel == channel) {
        list_clear(&seq_runs[p].msgs);
        seq_runs[p].open = 0;
      }
  }
  if (!c->enabled && enable) {
    channel_clear(c);
    c->up[0] = 1;
    c->up[1] = 1;
    c->last_packet[0] = seq_ticks;
    c->last_packet[1] = seq_ticks;
  }
  c->enabled = enable;
  c->profile = profile & (HFH_REF_PROFILES - 1);
  c->arbitration = arbitration;
  c->recovery = recovery;
  c->gap_window = gap_window;
  c->line_timeout = line_timeout;
  c->reserve = reserve_cells;
  c->cap = cap_cells;
}

void hfh_ref_seq_tie_window(int cycles) { seq_tie_cycles = cycles; }

void hfh_ref_seq_quiet(void) {
  for (int ch = 0; ch < seq_channel_count; ch++) seq_channels[ch].drain_possible = 0;
}

void hfh_ref_seq_tick(void) {
  seq_ticks++;
  for (int ch = 0; ch < seq_channel_count; ch++) {
    seq_channel *c = &seq_channels[ch];
    if (!c->enabled) continue;
    for (int line = 0; line < 2; line++) {
      if (c->line_timeout && c->up[line] && seq_ticks - c->last_packet[line] >= c->line_timeout) {
        c->up[line] = 0;
        c->counters[HFH_REF_SEQ_LINE_DOWN]++;
        if (c->hold && line != c->hold_line) session_change(c);
      }
    }
    for (int g = 0; g < c->gap_count; g++)
      if (c->gaps[g].timed && seq_ticks >= c->gaps[g].deadline) gap_expire(c, &c->gaps[g]);
    if (c->hold && seq_ticks >= c->hold_deadline) session_change(c);
    advance(c);
  }
}

static void judge_descriptor(seq_channel *c, int channel, seq_run *run, seq_msg *message);

void hfh_ref_seq_message(int channel, int port, int line, int kind, long long position, int index,
                         int length, int first, int last, long long session_low,
                         int session_high, long long timestamp, long long arrival,
                         long long tag) {
  seq_channel *c;
  seq_run *run;
  seq_msg m;

  if (channel < 0 || channel >= seq_channel_count || port < 0 || port >= HFH_REF_PORTS) return;
  c = &seq_channels[channel];
  run = &seq_runs[port];
  if (!c->enabled) return;

  memset(&m, 0, sizeof(m));
  m.kind = kind;
  m.port = port;
  m.line = line;
  m.index = index;
  m.length = length;
  m.first = first;
  m.last = last;
  m.position = (uint64_t)position & mask_of(c);
  m.session_low = (uint64_t)session_low;
  m.session_high = session_high & 0xffff;
  m.timestamp = (uint64_t)timestamp;
  m.arrival = (uint64_t)arrival;
  m.tag = (uint64_t)tag;
  if (port < HFH_REF_RECOVERY_PORT) rest_follow(port, &m);

  /* line health counts every packet in every mode */
  if (line == HFH_REF_SEQ_LINE_A || line == HFH_REF_SEQ_LINE_B) {
    c->up[line] = 1;
    c->last_packet[line] = seq_ticks;
  }
  if ((c->arbitration == HFH_REF_SEQ_A_ONLY && line == HFH_REF_SEQ_LINE_B) ||
      (c->arbitration == HFH_REF_SEQ_B_ONLY && line == HFH_REF_SEQ_LINE_A))
    return;

  if (kind == HFH_REF_SEQ_MESSAGE && (m.first || !seq_packets[port].valid)) {
    if (seq_packets[port].valid) packet_left(port);
    seq_packets[port].valid = 1;
    seq_packets[port].channel = channel;
    seq_packets[port].line = line;
    seq_packets[port].position = m.position;
    seq_packets[port].held_from = -1;
    session_set(&seq_packets[port].session, &m);
  }

  judge_descriptor(c, channel, run, &m);

  /* The packet stays tracked while its last message is judged. A copy whose last message was
     refused after a skipped index ends with its earlier messages held, as if cut. */
  if (kind == HFH_REF_SEQ_HEARTBEAT || (kind == HFH_REF_SEQ_MESSAGE && last)) packet_left(port);
}

static void judge_descriptor(seq_channel *c, int channel, seq_run *run, seq_msg *message) {
  seq_msg m = *message;
  int port = m.port;
  int line = m.line;
  int kind = m.kind;
  int first = m.first;
  int last = m.last;

  if (line == HFH_REF_SEQ_LINE_R && packet_mode(c)) {
    if (kind == HFH_REF_SEQ_ABORT) {
      if (run->open) recovery_close(run, 1);
      run->refused = 0;
      abort_packet(c, channel, port, line);
    } else if (kind == HFH_REF_SEQ_MESSAGE) {
      recovery_message(c, channel, run, &m);
    }
    return;
  }

  if (kind == HFH_REF_SEQ_ABORT) {
    if (run->open && run->channel == channel) run_discard(c, run);
    run->open = 0;
    run->refused = 0;
    abort_packet(c, channel, port, line);
    return;
  }
  if (first || !run->open || run->channel != channel) {
    if (run->open && run->channel < seq_channel_count)
      run_discard(&seq_channels[run->channel], run);
    run->open = 1;
    run->channel = channel;
    run->line = line;
    run->refused = 0;
    session_set(&run->session, &m);
  }

  if (line == HFH_REF_SEQ_LINE_R) {
    if (c->synced && same_session(&c->current, &m) && kind == HFH_REF_SEQ_MESSAGE)
      judge_closed(c, &m);
    else if (kind == HFH_REF_SEQ_MESSAGE)
      c->counters[HFH_REF_SEQ_STALE]++;
  } else if (!c->synced) {
    provisional_unless_held(c, run, &m, 0);
  } else if (same_session(&c->current, &m)) {
    if (kind == HFH_REF_SEQ_HEARTBEAT) judge_heartbeat(c, &m);
    else judge_live(c, run, &m);
    if ((last || kind == HFH_REF_SEQ_HEARTBEAT) && line <= HFH_REF_SEQ_LINE_B)
      c->carried[line] = 1;
  } else if (same_session(&c->previous, &m)) {
    count_stale(c, &m);
  } else if (c->hold && !same_session(&c->pending, &m)) {
    count_stale(c, &m);
  } else {
    provisional_unless_held(c, run, &m, 0);
  }

  if (last || kind == HFH_REF_SEQ_HEARTBEAT) {
    run_close(c, run);
    run->open = 0;
  }
}

/* queries */

static seq_item *item_at(int channel, int item) {
  if (channel < 0 || channel >= seq_channel_count) return NULL;
  if (item < 0 || item >= seq_channels[channel].item_count) return NULL;
  return &seq_channels[channel].items[item];
}

int hfh_ref_seq_items(int channel) {
  if (channel < 0 || channel >= seq_channel_count) return 0;
  return seq_channels[channel].item_count;
}

#define SEQ_ITEM_FIELD(type, name, field)          \
  type hfh_ref_seq_item_##name(int channel, int item) { \
    seq_item *it = item_at(channel, item);             \
    return it ? (type)it->field : (type)0;             \
  }

SEQ_ITEM_FIELD(int, kind, kind)
SEQ_ITEM_FIELD(int, line, line)
SEQ_ITEM_FIELD(long long, position, position)
SEQ_ITEM_FIELD(long long, position_last, position_last)
SEQ_ITEM_FIELD(int, index, index)
SEQ_ITEM_FIELD(int, epoch, epoch)
SEQ_ITEM_FIELD(int, length, length)
SEQ_ITEM_FIELD(int, first, first)
SEQ_ITEM_FIELD(int, last, last)
SEQ_ITEM_FIELD(int, packet_mode, packet_mode)
SEQ_ITEM_FIELD(long long, timestamp, timestamp)
SEQ_ITEM_FIELD(long long, tag, tag)
SEQ_ITEM_FIELD(long long, session_low, session_low)
SEQ_ITEM_FIELD(int, session_high, session_high)
SEQ_ITEM_FIELD(int, optional, optional)
SEQ_ITEM_FIELD(long long, alt_tag, alt_tag)
SEQ_ITEM_FIELD(long long, alt_timestamp, alt_timestamp)

int hfh_ref_seq_item_alt_line(int channel, int item) {
  seq_item *it = item_at(channel, item);
  return it ? it->alt_line : -1;
}

long long hfh_ref_seq_counter(int channel, int counter) {
  if (channel < 0 || channel >= seq_channel_count) return 0;
  if (counter < 0 || counter >= HFH_REF_SEQ_COUNTERS) return 0;
  return seq_channels[channel].counters[counter];
}

long long hfh_ref_seq_state(int channel, int field) {
  const seq_channel *c;
  if (channel < 0 || channel >= seq_channel_count) return 0;
  c = &seq_channels[channel];
  switch (field) {
    case HFH_REF_SEQ_SYNCED: return c->synced;
    case HFH_REF_SEQ_LINE_A_UP: return c->up[0];
    case HFH_REF_SEQ_LINE_B_UP: return c->up[1];
    case HFH_REF_SEQ_OPEN_GAPS: return c->gap_count;
    case HFH_REF_SEQ_EPOCH: return c->epoch;
    case HFH_REF_SEQ_EXPECTED: return (long long)c->expected;
    case HFH_REF_SEQ_EXPECTED_INDEX: return c->expected_index;
    case HFH_REF_SEQ_HIGH: return (long long)c->high;
    case HFH_REF_SEQ_SESSION_HOLD: return c->hold;
    case HFH_REF_SEQ_HELD: return c->held_count;
    case HFH_REF_SEQ_CELLS: return c->cells;
    case HFH_REF_SEQ_ENABLED: return c->enabled;
    default: return 0;
  }
}

int hfh_ref_seq_gap_count(int channel) {
  if (channel < 0 || channel >= seq_channel_count) return 0;
  return seq_channels[channel].gap_count;
}

static seq_gap *gap_at(int channel, int gap) {
  if (channel < 0 || channel >= seq_channel_count) return NULL;
  if (gap < 0 || gap >= seq_channels[channel].gap_count) return NULL;
  return &seq_channels[channel].gaps[gap];
}

long long hfh_ref_seq_gap_first(int channel, int gap) {
  seq_gap *g = gap_at(channel, gap);
  return g ? (long long)g->first : 0;
}

long long hfh_ref_seq_gap_last(int channel, int gap) {
  seq_gap *g = gap_at(channel, gap);
  return g ? (long long)g->last : 0;
}

int hfh_ref_seq_gap_state(int channel, int gap) {
  seq_gap *g = gap_at(channel, gap);
  return g ? g->state : -1;
}

int hfh_ref_seq_gap_lose(int channel, long long first, long long last) {
  seq_channel *c;
  if (channel < 0 || channel >= seq_channel_count) return 0;
  c = &seq_channels[channel];
  for (int g = 0; g < c->gap_count; g++) {
    if (c->gaps[g].first == (uint64_t)first && c->gaps[g].last == (uint64_t)last) {
      c->gaps[g].state = HFH_REF_SEQ_GAP_LOST;
      c->gaps[g].timed = 0;
      advance(c);
      return 1;
    }
  }
  return 0;
}
