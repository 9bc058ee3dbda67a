#include "hfh_ref.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

struct pcap_source {
  int frames;
  int *length;
  uint8_t **data;
};

#define PCAP_MAX_SOURCES 16

static struct pcap_source sources[PCAP_MAX_SOURCES];
static int source_count;

static uint32_t pcap_word(const uint8_t *bytes, int swapped) {
  if (swapped)
    return ((uint32_t)bytes[0] << 24) | ((uint32_t)bytes[1] << 16) | ((uint32_t)bytes[2] << 8) |
           bytes[3];
  return ((uint32_t)bytes[3] << 24) | ((uint32_t)bytes[2] << 16) | ((uint32_t)bytes[1] << 8) |
         bytes[0];
}

int hfh_ref_pcap_open(const char *path) {
  FILE *file = fopen(path, "rb");
  uint8_t header[24];
  uint8_t record[16];
  uint32_t magic;
  int swapped;
  struct pcap_source *source;
  if (!file) {
    fprintf(stderr, "hfh_ref: cannot open %s\n", path);
    return -1;
  }
  if (source_count == PCAP_MAX_SOURCES || fread(header, 1, 24, file) != 24) {
    fprintf(stderr, "hfh_ref: %s is not a pcap file\n", path);
    fclose(file);
    return -1;
  }
  magic = pcap_word(header, 0);
  if (magic == 0xA1B2C3D4u || magic == 0xA1B23C4Du) {
    swapped = 0;
  } else if (magic == 0xD4C3B2A1u || magic == 0x4D3CB2A1u) {
    swapped = 1;
  } else {
    fprintf(stderr, "hfh_ref: %s has no pcap magic\n", path);
    fclose(file);
    return -1;
  }
  if (pcap_word(header + 20, swapped) != 1) {
    fprintf(stderr, "hfh_ref: %s is not an Ethernet capture\n", path);
    fclose(file);
    return -1;
  }

  source = &sources[source_count];
  memset(source, 0, sizeof(*source));
  while (fread(record, 1, 16, file) == 16) {
    uint32_t captured = pcap_word(record + 8, swapped);
    uint32_t original = pcap_word(record + 12, swapped);
    if (captured != original || captured == 0 || captured > HFH_REF_MAX_FRAME) {
      fprintf(stderr, "hfh_ref: %s frame %d is cut or empty\n", path, source->frames);
      fclose(file);
      return -1;
    }
    source->length = (int *)realloc(source->length, sizeof(int) * (source->frames + 1));
    source->data = (uint8_t **)realloc(source->data, sizeof(uint8_t *) * (source->frames + 1));
    source->data[source->frames] = (uint8_t *)malloc(captured);
    if (fread(source->data[source->frames], 1, captured, file) != captured) {
      fprintf(stderr, "hfh_ref: %s ends inside frame %d\n", path, source->frames);
      fclose(file);
      return -1;
    }
    source->length[source->frames] = (int)captured;
    source->frames++;
  }
  fclose(file);
  return source_count++;
}

static struct pcap_source *source_of(int source, int frame) {
  if (source < 0 || source >= source_count || frame < 0 || frame >= sources[source].frames) {
    fprintf(stderr, "hfh_ref: pcap frame %d of source %d does not exist\n", frame, source);
    abort();
  }
  return &sources[source];
}

int hfh_ref_pcap_frames(int source) {
  if (source < 0 || source >= source_count) return -1;
  return sources[source].frames;
}

int hfh_ref_pcap_length(int source, int frame) { return source_of(source, frame)->length[frame]; }

int hfh_ref_pcap_byte(int source, int frame, int offset) {
  struct pcap_source *entry = source_of(source, frame);
  if (offset < 0 || offset >= entry->length[frame]) return -1;
  return entry->data[frame][offset];
}

const uint8_t *hfh_ref_pcap_data(int source, int frame) {
  return source_of(source, frame)->data[frame];
}
