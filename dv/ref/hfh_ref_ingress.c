#include "hfh_ref.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define GROUP_MAX_SETS 256
#define GROUP_MAX_WAYS 8
#define GROUP_MAX_STASH 32

struct group_entry {
  int valid;
  uint32_t address;
  uint16_t udp_port;
  int channel;
  int line;
};

struct group_table {
  int sets;
  int ways;
  int stash_entries;
  struct group_entry way[GROUP_MAX_SETS][GROUP_MAX_WAYS];
  struct group_entry stash[GROUP_MAX_STASH];
};

struct rx_result {
  int reason;
  int forwarded;
  int payload_bytes;
  int payload_offset;
  int error;
  int channel;
  int line;
  uint32_t address;
  uint16_t udp_port;
  const uint8_t *frame;
};

struct profile {
  int header_bytes;
  int session_offset;
  int session_bytes;
  int session_big_endian;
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

struct descriptor {
  int kind;
  uint64_t position;
  int index;
  int length;
  int start;
  int end;
  int first;
  int last;
  int aborted;
};

struct frame_result {
  int drop;
  int drop_optional;
  int packet_mode;
  uint64_t session_low;
  int session_high;
  int count;
  struct descriptor descriptor[HFH_REF_MAX_DESCRIPTORS];
};

struct port_state {
  struct group_table table;
  struct group_table saved;
  int rsp_channel;
  int rsp_line;
  struct rx_result rx;
  uint8_t payload[HFH_REF_MAX_PAYLOAD];
  int payload_length;
  int packet_slot;
  uint64_t random;
  struct frame_result frame;
};

static struct port_state ports[HFH_REF_PORTS];
static struct profile profiles[HFH_REF_PROFILES];
static int configured[HFH_REF_PORTS];

static struct port_state *port_of(int port) {
  if (port < 0 || port >= HFH_REF_PORTS) {
    fprintf(stderr, "hfh_ref: port %d out of range\n", port);
    abort();
  }
  if (!configured[port]) {
    ports[port].table.sets = 64;
    ports[port].table.ways = 4;
    ports[port].table.stash_entries = 8;
    configured[port] = 1;
  }
  return &ports[port];
}

/* group table */

void hfh_ref_group_config(int port, int sets, int ways, int stash) {
  struct port_state *state = port_of(port);
  if (sets < 1 || sets > GROUP_MAX_SETS || (sets & (sets - 1)) != 0 || ways < 1 ||
      ways > GROUP_MAX_WAYS || stash < 0 || stash > GROUP_MAX_STASH) {
    fprintf(stderr, "hfh_ref: group table %d x %d + %d not modelled\n", sets, ways, stash);
    abort();
  }
  state->table.sets = sets;
  state->table.ways = ways;
  state->table.stash_entries = stash;
  hfh_ref_group_reset(port);
}

void hfh_ref_group_reset(int port) {
  struct port_state *state = port_of(port);
  memset(state->table.way, 0, sizeof(state->table.way));
  memset(state->table.stash, 0, sizeof(state->table.stash));
}

int hfh_ref_group_set_of(unsigned int address, int udp_port, int sets) {
  uint64_t key = ((uint64_t)address << 16) | (uint16_t)udp_port;
  int bits = 0;
  int set = 0;
  int shift;
  while ((1 << bits) < sets) bits++;
  if (bits == 0) return 0;
  for (shift = 0; shift < 48; shift += bits) set ^= (int)((key >> shift) & ((1u << bits) - 1));
  return set;
}

static struct group_entry *group_lookup(struct group_table *table, uint32_t address,
                                        uint16_t udp_port) {
  int set = hfh_ref_group_set_of(address, udp_port, table->sets);
  int i;
  for (i = 0; i < table->ways; i++) {
    struct group_entry *entry = &table->way[set][i];
    if (entry->valid && entry->address == address && entry->udp_port == udp_port) return entry;
  }
  for (i = 0; i < table->stash_entries; i++) {
    struct group_entry *entry = &table->stash[i];
    if (entry->valid && entry->address == address && entry->udp_port == udp_port) return entry;
  }
  return NULL;
}

int hfh_ref_group_command(int port, int op, unsigned int address, int udp_port, int channel,
                          int line) {
  struct port_state *state = port_of(port);
  struct group_table *table = &state->table;
  struct group_entry *entry = group_lookup(table, address, (uint16_t)udp_port);
  int set = hfh_ref_group_set_of(address, udp_port, table->sets);
  int i;
  state->rsp_channel = 0;
  state->rsp_line = 0;
  switch (op) {
    case HFH_REF_GROUP_INSERT:
      if (entry) return HFH_REF_GROUP_DUPLICATE;
      for (i = 0; i < table->ways && !entry; i++)
        if (!table->way[set][i].valid) entry = &table->way[set][i];
      for (i = 0; i < table->stash_entries && !entry; i++)
        if (!table->stash[i].valid) entry = &table->stash[i];
      if (!entry) return HFH_REF_GROUP_FULL;
      entry->valid = 1;
      entry->address = address;
      entry->udp_port = (uint16_t)udp_port;
      entry->channel = channel;
      entry->line = line & 1;
      return HFH_REF_GROUP_OK;
    case HFH_REF_GROUP_DELETE:
      if (!entry) return HFH_REF_GROUP_MISSING;
      entry->valid = 0;
      return HFH_REF_GROUP_OK;
    case HFH_REF_GROUP_LOOKUP:
      if (!entry) return HFH_REF_GROUP_MISSING;
      state->rsp_channel = entry->channel;
      state->rsp_line = entry->line;
      return HFH_REF_GROUP_OK;
    default:
      fprintf(stderr, "hfh_ref: group operation %d not modelled\n", op);
      abort();
  }
}

int hfh_ref_group_rsp_channel(int port) { return port_of(port)->rsp_channel; }

int hfh_ref_group_rsp_line(int port) { return port_of(port)->rsp_line; }

/* where a key sits: -1 absent, way w of its set as w, stash entry s as 1000 + s */
int hfh_ref_group_find(int port, unsigned int address, int udp_port) {
  struct group_table *table = &port_of(port)->table;
  int set = hfh_ref_group_set_of(address, udp_port, table->sets);
  int i;
  for (i = 0; i < table->ways; i++) {
    struct group_entry *entry = &table->way[set][i];
    if (entry->valid && entry->address == address && entry->udp_port == (uint16_t)udp_port)
      return i;
  }
  for (i = 0; i < table->stash_entries; i++) {
    struct group_entry *entry = &table->stash[i];
    if (entry->valid && entry->address == address && entry->udp_port == (uint16_t)udp_port)
      return 1000 + i;
  }
  return -1;
}

void hfh_ref_group_save(int port) {
  struct port_state *state = port_of(port);
  state->saved = state->table;
}

void hfh_ref_group_restore(int port) {
  struct port_state *state = port_of(port);
  state->table = state->saved;
}

/* frame checks */

static int read16(const uint8_t *bytes) { return (bytes[0] << 8) | bytes[1]; }

/* rows 3 to 11 of the frame checks, or HFH_REF_ACCEPT */
static int rx_rows(const uint8_t *frame, int length, struct group_table *table,
                   struct rx_result *result) {
  int l2 = 14;
  int ihl;
  int header;
  int total;
  int udp_length;
  uint32_t sum = 0;
  int i;
  const uint8_t *ip;
  const uint8_t *udp;
  struct group_entry *entry;

  if (length >= 14 && read16(frame + 12) == 0x8100) l2 = 18;
  if (length < l2 + 20) return HFH_REF_DROP_RUNT;
  ip = frame + l2;
  if (read16(frame + l2 - 2) != 0x0800 || (ip[0] >> 4) != 4) return HFH_REF_DROP_NOT_IPV4;
  ihl = ip[0] & 0x0F;
  if (ihl < 5) return HFH_REF_DROP_LENGTH;
  header = 4 * ihl;
  if (length < l2 + header + 8) return HFH_REF_DROP_RUNT;

  for (i = 0; i < header; i += 2) sum += (uint32_t)read16(ip + i);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  if (sum != 0xFFFF) return HFH_REF_DROP_CHECKSUM;

  if ((ip[6] & 0x20) != 0 || (((ip[6] & 0x1F) << 8) | ip[7]) != 0) return HFH_REF_DROP_FRAGMENT;
  if (ip[9] != 17) return HFH_REF_DROP_NOT_UDP;

  udp = ip + header;
  total = read16(ip + 2);
  udp_length = read16(udp + 4);
  if (total < header + 8 || udp_length <= 8 || udp_length > total - header)
    return HFH_REF_DROP_LENGTH;

  result->address = ((uint32_t)ip[16] << 24) | ((uint32_t)ip[17] << 16) | ((uint32_t)ip[18] << 8) |
                    ip[19];
  result->udp_port = (uint16_t)read16(udp + 2);
  entry = group_lookup(table, result->address, result->udp_port);
  if (!entry) return HFH_REF_DROP_NO_GROUP;

  result->channel = entry->channel;
  result->line = entry->line;
  result->payload_offset = l2 + header + 8;
  result->payload_bytes = udp_length - 8;
  return HFH_REF_ACCEPT;
}

static void rx_check(const uint8_t *frame, int length, int mac_error, int enabled,
                     struct group_table *table, struct rx_result *result) {
  int rows;
  int available;
  memset(result, 0, sizeof(*result));
  result->frame = frame;
  if (!enabled) {
    result->reason = HFH_REF_DROP_DISABLED;
    return;
  }
  rows = rx_rows(frame, length, table, result);
  if (rows != HFH_REF_ACCEPT) {
    result->reason = mac_error ? HFH_REF_DROP_MAC_ERROR : rows;
    return;
  }

  /* payload forwarded as it arrives, so an error at the end still leaves it on the output */
  available = length - result->payload_offset;
  result->forwarded = available < result->payload_bytes ? available : result->payload_bytes;
  if (mac_error) {
    result->reason = HFH_REF_DROP_MAC_ERROR;
    result->error = 1;
  } else if (available < result->payload_bytes) {
    result->reason = HFH_REF_DROP_LENGTH;
    result->error = 1;
  } else {
    result->reason = HFH_REF_ACCEPT;
  }
}

/* lookup key {address, udp_port} of a frame long enough to hold one, else -1 */
long long hfh_ref_rx_key(int source, int frame) {
  const uint8_t *bytes = hfh_ref_pcap_data(source, frame);
  int length = hfh_ref_pcap_length(source, frame);
  int l2 = 14;
  int header;
  if (length >= 14 && read16(bytes + 12) == 0x8100) l2 = 18;
  if (length < l2 + 20) return -1;
  header = 4 * (bytes[l2] & 0x0F);
  if (header < 20 || length < l2 + header + 4) return -1;
  return ((long long)read16(bytes + l2 + 16) << 32) | ((long long)read16(bytes + l2 + 18) << 16) |
         read16(bytes + l2 + header + 2);
}

int hfh_ref_rx_frame(int port, int source, int frame, int mac_error, int enabled) {
  struct port_state *state = port_of(port);
  int i;
  rx_check(hfh_ref_pcap_data(source, frame), hfh_ref_pcap_length(source, frame), mac_error,
           enabled, &state->table, &state->rx);

  /* forwarded bytes also become the port's framing input */
  for (i = 0; i < state->rx.forwarded; i++)
    state->payload[i] = state->rx.frame[state->rx.payload_offset + i];
  state->payload_length = state->rx.forwarded;
  return state->rx.reason;
}

int hfh_ref_rx_forwarded(int port) { return port_of(port)->rx.forwarded; }

int hfh_ref_rx_payload_bytes(int port) { return port_of(port)->rx.payload_bytes; }

int hfh_ref_rx_error(int port) { return port_of(port)->rx.error; }

int hfh_ref_rx_channel(int port) { return port_of(port)->rx.channel; }

int hfh_ref_rx_line(int port) { return port_of(port)->rx.line; }

int hfh_ref_rx_payload_offset(int port) { return port_of(port)->rx.payload_offset; }

/* framing profiles */

void hfh_ref_profile_set(int slot, int header_bytes, int session_offset, int session_bytes,
                         int session_big_endian, int sequence_offset, int sequence_bytes,
                         int sequence_big_endian, int count_offset, int count_bytes,
                         int count_big_endian, int length_offset, int length_bytes,
                         int length_big_endian, int length_adjust, int packet_sequencing,
                         long long first_sequence) {
  struct profile *profile;
  if (slot < 0 || slot >= HFH_REF_PROFILES) {
    fprintf(stderr, "hfh_ref: profile %d out of range\n", slot);
    abort();
  }
  profile = &profiles[slot];
  profile->header_bytes = header_bytes;
  profile->session_offset = session_offset;
  profile->session_bytes = session_bytes;
  profile->session_big_endian = session_big_endian;
  profile->sequence_offset = sequence_offset;
  profile->sequence_bytes = sequence_bytes;
  profile->sequence_big_endian = sequence_big_endian;
  profile->count_offset = count_offset;
  profile->count_bytes = count_bytes;
  profile->count_big_endian = count_big_endian;
  profile->length_offset = length_offset;
  profile->length_bytes = length_bytes;
  profile->length_big_endian = length_big_endian;
  profile->length_adjust = (int16_t)length_adjust;
  profile->packet_sequencing = packet_sequencing;
  profile->first_sequence = (uint64_t)first_sequence;
}

static uint64_t read_field(const uint8_t *bytes, int width, int big_endian) {
  uint64_t value = 0;
  int i;
  for (i = 0; i < width; i++) {
    int byte = big_endian ? bytes[i] : bytes[width - 1 - i];
    value = (value << 8) | (uint64_t)byte;
  }
  return value;
}

static void write_field(uint8_t *bytes, int width, int big_endian, uint64_t value) {
  int i;
  for (i = 0; i < width; i++) {
    uint8_t byte = (uint8_t)(value >> (8 * i));
    if (big_endian)
      bytes[width - 1 - i] = byte;
    else
      bytes[i] = byte;
  }
}

static uint64_t position_mask(int sequence_bytes) {
  return sequence_bytes >= 8 ? ~(uint64_t)0 : (((uint64_t)1 << (8 * sequence_bytes)) - 1);
}

/* packet builder */

static uint8_t random_byte(struct port_state *state) {
  state->random ^= state->random << 13;
  state->random ^= state->random >> 7;
  state->random ^= state->random << 17;
  return (uint8_t)(state->random >> 24);
}

static void payload_room(struct port_state *state, int bytes) {
  if (state->payload_length + bytes > HFH_REF_MAX_PAYLOAD) {
    fprintf(stderr, "hfh_ref: packet over %d bytes\n", HFH_REF_MAX_PAYLOAD);
    abort();
  }
}

void hfh_ref_packet_begin(int port, int slot, int seed) {
  struct port_state *state = port_of(port);
  struct profile *profile = &profiles[slot];
  int i;
  state->random = 0x9E3779B97F4A7C15ull ^ (uint64_t)(uint32_t)seed;
  state->packet_slot = slot;
  state->payload_length = profile->header_bytes;
  for (i = 0; i < profile->header_bytes; i++) state->payload[i] = random_byte(state);
}

void hfh_ref_packet_header(int port, long long sequence, int count) {
  struct port_state *state = port_of(port);
  struct profile *profile = &profiles[state->packet_slot];
  write_field(state->payload + profile->sequence_offset, profile->sequence_bytes,
              profile->sequence_big_endian, (uint64_t)sequence);
  if (profile->count_bytes > 0)
    write_field(state->payload + profile->count_offset, profile->count_bytes,
                profile->count_big_endian, (uint64_t)(uint32_t)count);
}

/* appends body_bytes bytes whose length field says length, 0 if the field cannot hold it */
int hfh_ref_packet_message(int port, int length, int body_bytes) {
  struct port_state *state = port_of(port);
  struct profile *profile = &profiles[state->packet_slot];
  int field = length - profile->length_adjust;
  int limit = profile->length_bytes == 1 ? 0xFF : 0xFFFF;
  uint8_t *message = state->payload + state->payload_length;
  int i;
  if (field < 0 || field > limit) return 0;
  payload_room(state, body_bytes + 8);
  for (i = 0; i < body_bytes; i++) message[i] = random_byte(state);
  if (profile->length_offset + profile->length_bytes <= body_bytes) {
    write_field(message + profile->length_offset, profile->length_bytes,
                profile->length_big_endian, (uint64_t)field);
  } else {
    uint8_t scratch[8];
    write_field(scratch, profile->length_bytes, profile->length_big_endian, (uint64_t)field);
    for (i = 0; i < profile->length_bytes; i++)
      if (profile->length_offset + i < body_bytes) message[profile->length_offset + i] = scratch[i];
  }
  state->payload_length += body_bytes;
  return 1;
}

void hfh_ref_packet_raw(int port, int bytes) {
  struct port_state *state = port_of(port);
  int i;
  payload_room(state, bytes);
  for (i = 0; i < bytes; i++) state->payload[state->payload_length + i] = random_byte(state);
  state->payload_length += bytes;
}

int hfh_ref_packet_bytes(int port) { return port_of(port)->payload_length; }

/* copies of built packets, kept until their outputs have been checked */
#define SAVED_PACKETS 1024

static uint8_t *saved_data[SAVED_PACKETS];
static int saved_length[SAVED_PACKETS];
static int saved_serial[SAVED_PACKETS];

void hfh_ref_packet_save(int port, int serial) {
  struct port_state *state = port_of(port);
  int slot = serial & (SAVED_PACKETS - 1);
  saved_data[slot] = (uint8_t *)realloc(saved_data[slot], (size_t)state->payload_length + 1);
  memcpy(saved_data[slot], state->payload, (size_t)state->payload_length);
  saved_length[slot] = state->payload_length;
  saved_serial[slot] = serial;
}

int hfh_ref_packet_saved_byte(int serial, int offset) {
  int slot = serial & (SAVED_PACKETS - 1);
  if (saved_serial[slot] != serial || !saved_data[slot]) {
    fprintf(stderr, "hfh_ref: packet %d is no longer saved\n", serial);
    abort();
  }
  if (offset < 0 || offset >= saved_length[slot]) return -1;
  return saved_data[slot][offset];
}

/* framing */

static void frame_add(struct frame_result *result, int kind, uint64_t position, int index,
                      int length, int start, int end) {
  struct descriptor *descriptor;
  if (result->count == HFH_REF_MAX_DESCRIPTORS) {
    fprintf(stderr, "hfh_ref: packet over %d descriptors\n", HFH_REF_MAX_DESCRIPTORS);
    abort();
  }
  descriptor = &result->descriptor[result->count++];
  memset(descriptor, 0, sizeof(*descriptor));
  descriptor->kind = kind;
  descriptor->position = position;
  descriptor->index = index;
  descriptor->length = length;
  descriptor->start = start;
  descriptor->end = end;
}

/* splits bytes [0, declared) as if the packet ends without error */
static void frame_split(const struct profile *profile, const uint8_t *bytes, int declared,
                        struct frame_result *result) {
  uint64_t mask = position_mask(profile->sequence_bytes);
  uint64_t sequence;
  int has_count = profile->count_bytes > 0;
  int count = 0;
  int position = profile->header_bytes;
  int index = 0;
  int i;

  result->count = 0;
  result->drop = HFH_REF_ACCEPT;
  result->session_low = 0;
  result->session_high = 0;
  if (declared < profile->header_bytes) {
    result->drop = HFH_REF_DROP_FRAME_SPLIT;
    return;
  }

  for (i = 0; i < profile->session_bytes; i++) {
    uint64_t byte = bytes[profile->session_offset + i];
    if (i < 8)
      result->session_low |= byte << (8 * i);
    else
      result->session_high |= (int)(byte << (8 * (i - 8)));
  }
  sequence = read_field(bytes + profile->sequence_offset, profile->sequence_bytes,
                        profile->sequence_big_endian) &
             mask;
  if (has_count)
    count = (int)read_field(bytes + profile->count_offset, profile->count_bytes,
                            profile->count_big_endian);

  /* heartbeat */
  if ((has_count && count == 0) || (!has_count && declared == profile->header_bytes)) {
    if (declared != profile->header_bytes) {
      result->drop = HFH_REF_DROP_FRAME_COUNT;
      return;
    }
    frame_add(result, HFH_REF_KIND_HEARTBEAT, sequence, 0, 0, declared, declared - 1);
    result->descriptor[0].first = 1;
    result->descriptor[0].last = 1;
    return;
  }

  /* messages */
  for (;;) {
    int field;
    int length;
    uint64_t message_position;
    if (has_count && index == count) {
      if (position < declared)
        result->drop = HFH_REF_DROP_FRAME_COUNT;
      else
        result->descriptor[result->count - 1].last = 1;
      break;
    }
    if (position == declared) {
      if (has_count)
        result->drop = HFH_REF_DROP_FRAME_COUNT;
      else
        result->descriptor[result->count - 1].last = 1;
      break;
    }
    if (position + profile->length_offset + profile->length_bytes > declared) {
      result->drop = HFH_REF_DROP_FRAME_SPLIT;
      break;
    }
    field = (int)read_field(bytes + position + profile->length_offset, profile->length_bytes,
                            profile->length_big_endian);
    length = field + profile->length_adjust;
    if (length < profile->length_offset + profile->length_bytes ||
        position + length > declared) {
      result->drop = HFH_REF_DROP_FRAME_SPLIT;
      break;
    }
    message_position = profile->packet_sequencing ? sequence : ((sequence + index) & mask);
    frame_add(result, HFH_REF_KIND_MESSAGE, message_position, index, length, position,
              position + length - 1);
    if (index == 0) result->descriptor[0].first = 1;
    position += length;
    index++;
  }
}

int hfh_ref_frame_packet(int port, int slot, int declared, int delivered, int error) {
  struct port_state *state = port_of(port);
  struct profile *profile;
  struct frame_result *result = &state->frame;
  int released;
  int error_start;
  int i;
  if (slot < 0 || slot >= HFH_REF_PROFILES || declared < 0 || declared > HFH_REF_MAX_PAYLOAD ||
      delivered < 1 || delivered > declared) {
    fprintf(stderr, "hfh_ref: framing of %d of %d bytes with profile %d not modelled\n", delivered,
            declared, slot);
    abort();
  }
  profile = &profiles[slot];
  for (i = state->payload_length; i < declared; i++) state->payload[i] = 0;
  frame_split(profile, state->payload, declared, result);
  result->packet_mode = profile->packet_sequencing;
  result->drop_optional = 0;

  /* a message that ends in the beat flagged with an error is dropped with the rest */
  if (error) {
    error_start = ((delivered - 1) / HFH_REF_STREAM_BYTES) * HFH_REF_STREAM_BYTES;
    released = 0;
    while (released < result->count && result->descriptor[released].end < error_start) released++;
    result->count = released;
    if (result->drop != HFH_REF_ACCEPT) result->drop_optional = 1;
  }

  if ((error || result->drop != HFH_REF_ACCEPT) && result->count > 0) {
    int end = result->descriptor[result->count - 1].end;
    frame_add(result, HFH_REF_KIND_NONE, 0, 0, 0, end + 1, delivered - 1);
    result->descriptor[result->count - 1].aborted = 1;
  }
  return result->count;
}

static struct descriptor *descriptor_of(int port, int descriptor) {
  struct port_state *state = port_of(port);
  if (descriptor < 0 || descriptor >= state->frame.count) {
    fprintf(stderr, "hfh_ref: descriptor %d of port %d does not exist\n", descriptor, port);
    abort();
  }
  return &state->frame.descriptor[descriptor];
}

int hfh_ref_frame_drop(int port) { return port_of(port)->frame.drop; }

int hfh_ref_frame_drop_optional(int port) { return port_of(port)->frame.drop_optional; }

int hfh_ref_frame_kind(int port, int descriptor) { return descriptor_of(port, descriptor)->kind; }

long long hfh_ref_frame_position(int port, int descriptor) {
  return (long long)descriptor_of(port, descriptor)->position;
}

int hfh_ref_frame_index(int port, int descriptor) { return descriptor_of(port, descriptor)->index; }

int hfh_ref_frame_length(int port, int descriptor) {
  return descriptor_of(port, descriptor)->length;
}

int hfh_ref_frame_start(int port, int descriptor) { return descriptor_of(port, descriptor)->start; }

int hfh_ref_frame_end(int port, int descriptor) { return descriptor_of(port, descriptor)->end; }

int hfh_ref_frame_first(int port, int descriptor) { return descriptor_of(port, descriptor)->first; }

int hfh_ref_frame_last(int port, int descriptor) { return descriptor_of(port, descriptor)->last; }

int hfh_ref_frame_aborted(int port, int descriptor) {
  return descriptor_of(port, descriptor)->aborted;
}

long long hfh_ref_frame_session_low(int port) { return (long long)port_of(port)->frame.session_low; }

int hfh_ref_frame_session_high(int port) { return port_of(port)->frame.session_high; }
