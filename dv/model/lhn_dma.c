#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lhn_model.h"

#define DMA_IDS 256

/* TYPES */
typedef struct {
  uint64_t line;
  int performed;
  long long performed_cycle;
} dma_write_t;

typedef struct {
  dma_write_t *writes; /* indexed by sequence number in issue order */
  int count;
  int cap;
  int first_open; /* every write below it is performed */
} dma_chain_t;

/* A version of a line that a DMA write produced, checked at its first reader. */
typedef struct {
  uint64_t line;
  uint32_t version;
  int id;
  int seq;
} dma_tag_t;

/* Strobes of the partial writes accepted on one line and not yet matched to a memory write. */
typedef struct {
  uint64_t line;
  uint64_t *strobes;
  int count;
  int cap;
  int merged; /* served over dirty data, so their own strobes never showed */
} dma_strobes_t;

static dma_chain_t chains[DMA_IDS];
static dma_strobes_t *partials;
static int partial_count;
static int partial_cap;
static long long strobes_matched;
static dma_tag_t *tags;
static int tag_count;
static int tag_cap;
static long long checked_readers;
static long long merges_checked;
static long long merges_several; /* of them, with more than one partial write waiting on the line */
static long long cycle_now;

/* SETUP */
void lhn_dma_reset(void) {
  for (int id = 0; id < DMA_IDS; id++) {
    free(chains[id].writes);
    memset(&chains[id], 0, sizeof(chains[id]));
  }
  for (int i = 0; i < partial_count; i++) free(partials[i].strobes);
  free(partials);
  partials = NULL;
  partial_count = 0;
  partial_cap = 0;
  strobes_matched = 0;
  free(tags);
  tags = NULL;
  tag_count = 0;
  tag_cap = 0;
  checked_readers = 0;
  merges_checked = 0;
  merges_several = 0;
}

void lhn_dma_cycle(long long cycle) { cycle_now = cycle; }

static dma_write_t *chain_write(int id, int seq) {
  if (id < 0 || id >= DMA_IDS || seq < 0 || seq >= chains[id].count) return NULL;
  return &chains[id].writes[seq];
}

/* WRITES */
void lhn_dma_write_issued(int id, int seq, long long line) {
  char text[160];
  if (id < 0 || id >= DMA_IDS) return;
  dma_chain_t *chain = &chains[id];
  if (seq != chain->count) {
    snprintf(text, sizeof(text), "DMA write ID %d registered as number %d, number %d due", id, seq, chain->count);
    lhn_model_error(text);
    return;
  }
  if (chain->count == chain->cap) {
    chain->cap = chain->cap ? chain->cap * 2 : 16;
    chain->writes = (dma_write_t *)realloc(chain->writes, sizeof(dma_write_t) * chain->cap);
  }
  dma_write_t *write = &chain->writes[chain->count++];
  write->line = (uint64_t)line;
  write->performed = 0;
  write->performed_cycle = -1;
}

void lhn_dma_performed(uint64_t line, uint32_t version, int id, int seq) {
  dma_write_t *write = chain_write(id, seq);
  if (!write) return;
  write->performed = 1;
  write->performed_cycle = cycle_now;
  dma_chain_t *chain = &chains[id];
  while (chain->first_open < chain->count && chain->writes[chain->first_open].performed) chain->first_open++;

  if (tag_count == tag_cap) {
    tag_cap = tag_cap ? tag_cap * 2 : 64;
    tags = (dma_tag_t *)realloc(tags, sizeof(dma_tag_t) * tag_cap);
  }
  dma_tag_t *tag = &tags[tag_count++];
  tag->line = line;
  tag->version = version;
  tag->id = id;
  tag->seq = seq;
}

int lhn_dma_write_performed(int id, int seq) {
  dma_write_t *write = chain_write(id, seq);
  return write ? write->performed : 0;
}

/* READERS */
/* A reader that sees a DMA write must also see every earlier write of that AXI ID,
 * because each write of an ID becomes visible only after its predecessor did. Writes
 * are performed in the store order at their memory write, which comes before their
 * release, so a missing predecessor is one that had not even reached memory. */
void lhn_dma_observed(uint64_t line, uint32_t version) {
  char text[256];
  for (int i = 0; i < tag_count;) {
    dma_tag_t *tag = &tags[i];
    if (tag->line != line || tag->version > version) {
      i++;
      continue;
    }
    dma_chain_t *chain = &chains[tag->id];
    checked_readers++;
    if (chain->first_open < tag->seq) {
      dma_write_t *missing = &chain->writes[chain->first_open];
      snprintf(text, sizeof(text),
               "a reader of line 0x%011llx sees DMA write %d of ID %d, but write %d of that ID (line 0x%011llx) "
               "has not reached memory",
               (unsigned long long)line, tag->seq, tag->id, chain->first_open, (unsigned long long)missing->line);
      lhn_model_error(text);
    }
    tags[i] = tags[--tag_count];
  }
}

/* PARTIAL-WRITE STROBES */
static dma_strobes_t *strobes_of(uint64_t line, int make) {
  line &= (1ULL << 42) - 1;
  for (int i = 0; i < partial_count; i++)
    if (partials[i].line == line) return &partials[i];
  if (!make) return NULL;
  if (partial_count == partial_cap) {
    partial_cap = partial_cap ? partial_cap * 2 : 64;
    partials = (dma_strobes_t *)realloc(partials, sizeof(dma_strobes_t) * partial_cap);
  }
  dma_strobes_t *record = &partials[partial_count++];
  memset(record, 0, sizeof(*record));
  record->line = line;
  return record;
}

void lhn_home_dma_strobes(long long line, long long strb) {
  dma_strobes_t *record = strobes_of((uint64_t)line, 1);
  if (record->count == record->cap) {
    record->cap = record->cap ? record->cap * 2 : 4;
    record->strobes = (uint64_t *)realloc(record->strobes, sizeof(uint64_t) * record->cap);
  }
  record->strobes[record->count++] = (uint64_t)strb;
}

int lhn_dma_strobes_take(uint64_t line, uint64_t strb) {
  dma_strobes_t *record = strobes_of(line, 0);
  if (!record) return 0;
  for (int i = 0; i < record->count; i++) {
    if (record->strobes[i] != strb) continue;
    record->strobes[i] = record->strobes[--record->count];
    strobes_matched++;
    return 1;
  }
  return 0;
}

int lhn_dma_strobes_only(uint64_t line, uint64_t *strb) {
  dma_strobes_t *record = strobes_of(line, 0);
  if (!record || record->count - record->merged != 1 || record->merged) return 0;
  *strb = record->strobes[0];
  return 1;
}

void lhn_dma_strobes_merged(uint64_t line) {
  dma_strobes_t *record = strobes_of(line, 0);
  if (record) record->merged++;
}

/* MERGE POISON */
/* A partial write merged over dirty data writes the whole line. A word keeps the poison of the
 * dirty data unless the DMA wrote all eight of its bytes, which clears it. */
void lhn_dma_merge_wuser(uint64_t line, uint64_t dma_strb, int waiting, int dirty_poison, int wuser) {
  int expected = 0;
  for (int w = 0; w < 8; w++)
    if ((dma_strb >> (8 * w) & 0xFF) != 0xFF) expected |= dirty_poison & (1 << w);
  merges_checked++;
  if (waiting > 1) merges_several++;
  if ((wuser & 0xFF) == expected) return;
  char text[256];
  snprintf(text, sizeof(text),
           "merged memory write of line 0x%011llx carries WUSER 0x%02x, 0x%02x due (dirty data poison 0x%02x, DMA "
           "strobes 0x%016llx, %d partial writes waiting)",
           (unsigned long long)line, wuser & 0xFF, expected, dirty_poison & 0xFF, (unsigned long long)dma_strb,
           waiting);
  lhn_model_error(text);
}

/* RESULTS */
int lhn_dma_final_check(void) {
  int writes = 0;
  int open = 0;
  for (int id = 0; id < DMA_IDS; id++) {
    writes += chains[id].count;
    open += chains[id].count - chains[id].first_open;
  }
  int unmatched = 0;
  for (int i = 0; i < partial_count; i++) {
    int left = partials[i].count - partials[i].merged;
    char text[160];
    if (left <= 0) continue;
    unmatched += left;
    snprintf(text, sizeof(text), "%d DMA partial writes of line 0x%011llx never reached memory with their own strobes",
             left, (unsigned long long)partials[i].line);
    lhn_model_error(text);
  }
  if (writes || merges_checked)
    printf("LHN-DMA final check: %d DMA writes, %d not in memory, %lld reads of DMA data checked for same-ID order, "
           "%lld partial-write strobe patterns matched, %d never written, %lld merged writes checked for WUSER "
           "(%lld with several partial writes waiting)\n",
           writes, open, checked_readers, strobes_matched, unmatched, merges_checked, merges_several);
  fflush(stdout);
  return open + unmatched;
}
