#include "lhn_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define WORDS 8
#define HISTORY_MAX 64
#define NO_OP (-1)

/* TYPES */
typedef struct {
  uint64_t data[WORDS];
  uint64_t strb;
  int written; /* in memory, waiting for the last copy to be invalidated */
  int id;      /* AXI ID and number in its issue order, -1 when untagged */
  int seq;
} dma_write_t;

typedef struct {
  uint64_t line;
  uint8_t state[LHN_MODEL_AGENTS];
  int8_t request[LHN_MODEL_AGENTS];
  int8_t grant[LHN_MODEL_AGENTS];
  uint64_t latest[WORDS];
  uint64_t memory[WORDS];
  uint32_t stores; /* versions after the initial content */
  uint32_t history_count;
  uint32_t history_cap;
  uint32_t history_head;
  uint64_t (*history)[WORDS];
  long long *history_cycle;
  dma_write_t *dma;
  int dma_count;
  int dma_cap;
  int dirty_poison; /* poison of the last dirty snoop data, -1 when none came since the last merge */
} line_t;

typedef struct {
  int num_agents;
  int moesi;
  int direct_transfer;
  int filter_sets;
  int moesi_seen;
  int direct_transfer_seen;
  int requests_seen; /* agents report their requests, so grants are checked per request */
  long long cycle;
  int errors;
  int max_prints;
  int printed;
  line_t **lines;
  int line_count;
  int line_cap;
  int *table;
  uint32_t table_cap;
} model_t;

static model_t model = {LHN_MODEL_AGENTS, 0, 0, 4096, 0, 0, 0, 0, 0, 100, 0, NULL, 0, 0, NULL, 0};

static const char *state_name[] = {"I", "S", "E", "M", "O", "?", "?", "?"};
static const char *op_name[] = {"ReadShared", "ReadUnique", "Upgrade", "WriteBack", "Evict", "Atomic", "?", "?"};

/* REPORTING */
static void report(int agent, uint64_t line, const char *format, ...) {
  va_list args;
  model.errors++;
  if (model.printed >= model.max_prints) return;
  model.printed++;
  printf("LHN-REF ERROR cycle %lld", model.cycle);
  if (agent >= 0) printf(" agent %d", agent);
  printf(" line 0x%011llx: ", (unsigned long long)line);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  if (model.printed == model.max_prints) printf("LHN-REF further errors are counted, not printed\n");
  fflush(stdout);
}

void lhn_model_error(const char *what) {
  model.errors++;
  if (model.printed >= model.max_prints) return;
  model.printed++;
  printf("LHN-REF ERROR cycle %lld: %s\n", model.cycle, what);
  fflush(stdout);
}

/* VALUES */
static void initial_value(uint64_t line, uint64_t *value) {
  for (uint64_t w = 0; w < WORDS; w++) value[w] = ((line << 3) | w) * 0x9E3779B97F4A7C15ULL;
}

static void unpack(const uint32_t *words, uint64_t *value) {
  for (int w = 0; w < WORDS; w++) value[w] = (uint64_t)words[2 * w] | ((uint64_t)words[2 * w + 1] << 32);
}

static void pack(const uint64_t *value, uint32_t *words) {
  for (int w = 0; w < WORDS; w++) {
    words[2 * w] = (uint32_t)value[w];
    words[2 * w + 1] = (uint32_t)(value[w] >> 32);
  }
}

static uint64_t byte_mask(uint64_t strb, int word) {
  uint64_t mask = 0;
  for (int b = 0; b < 8; b++)
    if ((strb >> (word * 8 + b)) & 1) mask |= 0xffULL << (b * 8);
  return mask;
}

/* First differing word under the strobes, or -1 when equal. */
static int first_difference(const uint64_t *expected, const uint64_t *seen, uint64_t strb) {
  for (int w = 0; w < WORDS; w++) {
    uint64_t mask = byte_mask(strb, w);
    if ((expected[w] & mask) != (seen[w] & mask)) return w;
  }
  return -1;
}

static void merge(uint64_t *target, const uint64_t *data, uint64_t strb) {
  for (int w = 0; w < WORDS; w++) {
    uint64_t mask = byte_mask(strb, w);
    target[w] = (target[w] & ~mask) | (data[w] & mask);
  }
}

/* LINE TABLE */
static uint32_t hash_line(uint64_t line) {
  line ^= line >> 29;
  line *= 0xBF58476D1CE4E5B9ULL;
  line ^= line >> 32;
  return (uint32_t)line;
}

static void table_insert(int index) {
  uint32_t slot = hash_line(model.lines[index]->line) & (model.table_cap - 1);
  while (model.table[slot] >= 0) slot = (slot + 1) & (model.table_cap - 1);
  model.table[slot] = index;
}

static void table_grow(void) {
  free(model.table);
  model.table_cap = model.table_cap ? model.table_cap * 2 : 4096;
  model.table = (int *)malloc(sizeof(int) * model.table_cap);
  for (uint32_t i = 0; i < model.table_cap; i++) model.table[i] = -1;
  for (int i = 0; i < model.line_count; i++) table_insert(i);
}

static line_t *find_line(uint64_t line) {
  if (!model.table_cap) return NULL;
  uint32_t slot = hash_line(line) & (model.table_cap - 1);
  while (model.table[slot] >= 0) {
    if (model.lines[model.table[slot]]->line == line) return model.lines[model.table[slot]];
    slot = (slot + 1) & (model.table_cap - 1);
  }
  return NULL;
}

static line_t *get_line(uint64_t line) {
  line &= (1ULL << 42) - 1;
  line_t *record = find_line(line);
  if (record) return record;

  record = (line_t *)calloc(1, sizeof(line_t));
  record->line = line;
  for (int a = 0; a < LHN_MODEL_AGENTS; a++) {
    record->request[a] = NO_OP;
    record->grant[a] = NO_OP;
  }
  initial_value(line, record->latest);
  memcpy(record->memory, record->latest, sizeof(record->latest));
  record->dirty_poison = -1;

  if (model.line_count == model.line_cap) {
    model.line_cap = model.line_cap ? model.line_cap * 2 : 1024;
    model.lines = (line_t **)realloc(model.lines, sizeof(line_t *) * model.line_cap);
  }
  model.lines[model.line_count++] = record;
  if ((uint32_t)model.line_count * 2 > model.table_cap)
    table_grow();
  else
    table_insert(model.line_count - 1);
  return record;
}

/* GLOBAL STORE ORDER */
static void push_version(line_t *record, const uint64_t *value) {
  if (record->history_count == record->history_cap && record->history_cap < HISTORY_MAX) {
    uint32_t cap = record->history_cap ? record->history_cap * 2 : 2;
    record->history = (uint64_t(*)[WORDS])realloc(record->history, sizeof(uint64_t) * WORDS * cap);
    record->history_cycle = (long long *)realloc(record->history_cycle, sizeof(long long) * cap);
    record->history_cap = cap;
  }
  uint32_t slot;
  if (record->history_count < record->history_cap) {
    slot = (record->history_head + record->history_count) % record->history_cap;
    record->history_count++;
  } else {
    slot = record->history_head;
    record->history_head = (record->history_head + 1) % record->history_cap;
  }
  memcpy(record->history[slot], value, sizeof(uint64_t) * WORDS);
  record->history_cycle[slot] = model.cycle;
  memcpy(record->latest, value, sizeof(record->latest));
  record->stores++;
}

/* Value of version v, or NULL when it has left the history. */
static const uint64_t *version_value(line_t *record, uint32_t v, long long *cycle, uint64_t *scratch) {
  if (v == 0) {
    initial_value(record->line, scratch);
    if (cycle) *cycle = -1;
    return scratch;
  }
  uint32_t first = record->stores - record->history_count + 1;
  if (v < first || v > record->stores) return NULL;
  uint32_t slot = (record->history_head + (v - first)) % record->history_cap;
  if (cycle) *cycle = record->history_cycle[slot];
  return record->history[slot];
}

/* Which version a wrong value matches, for the message. */
static void describe_version(line_t *record, const uint64_t *seen, uint64_t strb, char *text, size_t size) {
  uint64_t scratch[WORDS];
  for (uint32_t v = record->stores + 1; v-- > 0;) {
    const uint64_t *value = version_value(record, v, NULL, scratch);
    if (!value) break;
    if (first_difference(value, seen, strb) < 0) {
      snprintf(text, size, ", seen is version %u of %u", v, record->stores);
      return;
    }
  }
  snprintf(text, size, ", seen matches no kept version (latest is %u)", record->stores);
}

static int check_value(int agent, line_t *record, const uint64_t *expected, const uint64_t *seen, uint64_t strb,
                       const char *what) {
  int w = first_difference(expected, seen, strb);
  if (w < 0) return 1;
  char version[96];
  describe_version(record, seen, strb, version, sizeof(version));
  report(agent, record->line, "%s: word %d expected 0x%016llx seen 0x%016llx%s", what, w,
         (unsigned long long)expected[w], (unsigned long long)seen[w], version);
  return 0;
}

/* DIRECTORY */
static uint32_t holders(line_t *record) {
  uint32_t mask = 0;
  for (int a = 0; a < LHN_MODEL_AGENTS; a++)
    if (record->state[a] != LHN_ST_I) mask |= 1u << a;
  return mask;
}

static int dirty_holder(line_t *record) {
  for (int a = 0; a < LHN_MODEL_AGENTS; a++)
    if (record->state[a] == LHN_ST_M || record->state[a] == LHN_ST_O) return a;
  return -1;
}

/* Another agent that holds a copy, or -1. */
static int other_holder(line_t *record, int agent) {
  for (int a = 0; a < LHN_MODEL_AGENTS; a++)
    if (a != agent && record->state[a] != LHN_ST_I) return a;
  return -1;
}

static void check_single_writer(line_t *record, int agent) {
  int first = -1;
  for (int a = 0; a < LHN_MODEL_AGENTS; a++) {
    int s = record->state[a];
    if (s != LHN_ST_M && s != LHN_ST_E && s != LHN_ST_O) continue;
    if (first >= 0) {
      report(agent, record->line, "single writer broken: agent %d in %s and agent %d in %s", first,
             state_name[record->state[first]], a, state_name[s]);
      return;
    }
    first = a;
  }
  if (first >= 0 && record->state[first] != LHN_ST_O) {
    int other = other_holder(record, first);
    if (other >= 0)
      report(agent, record->line, "single writer broken: agent %d in %s while agent %d holds %s", first,
             state_name[record->state[first]], other, state_name[record->state[other]]);
  }
}

/* A DMA write in memory is performed once no agent can read the old value. */
static void perform_dma_writes(line_t *record) {
  if (holders(record)) return;
  int kept = 0;
  for (int i = 0; i < record->dma_count; i++) {
    if (record->dma[i].written) {
      uint64_t value[WORDS];
      memcpy(value, record->latest, sizeof(value));
      merge(value, record->dma[i].data, record->dma[i].strb);
      push_version(record, value);
      if (record->dma[i].id >= 0) lhn_dma_performed(record->line, record->stores, record->dma[i].id, record->dma[i].seq);
    } else {
      record->dma[kept++] = record->dma[i];
    }
  }
  record->dma_count = kept;
}

static int agent_ok(int agent, long long line) {
  if (agent >= 0 && agent < model.num_agents) return 1;
  report(agent, (uint64_t)line, "agent number outside the %d configured agents", model.num_agents);
  return 0;
}

/* SETUP */
void lhn_model_configure(int num_agents, int moesi, int direct_transfer, int filter_sets) {
  if (num_agents < 1 || num_agents > LHN_MODEL_AGENTS) {
    lhn_model_error("configure: agent count out of range");
    num_agents = LHN_MODEL_AGENTS;
  }
  model.num_agents = num_agents;
  model.moesi = moesi != 0;
  model.direct_transfer = direct_transfer != 0;
  model.filter_sets = filter_sets;
  lhn_home_configure(num_agents, filter_sets);
  model.moesi_seen |= model.moesi;
  model.direct_transfer_seen |= model.direct_transfer;
}

void lhn_model_reset(void) {
  for (int i = 0; i < model.line_count; i++) {
    free(model.lines[i]->history);
    free(model.lines[i]->history_cycle);
    free(model.lines[i]->dma);
    free(model.lines[i]);
  }
  free(model.lines);
  free(model.table);
  model.lines = NULL;
  model.table = NULL;
  model.line_count = 0;
  model.line_cap = 0;
  model.table_cap = 0;
  model.errors = 0;
  model.printed = 0;
  model.cycle = 0;
  model.requests_seen = 0;
  model.moesi_seen = model.moesi;
  model.direct_transfer_seen = model.direct_transfer;
  lhn_dma_reset();
}

void lhn_model_cycle(long long cycle) {
  model.cycle = cycle;
  lhn_dma_cycle(cycle);
}

void lhn_model_max_prints(int count) { model.max_prints = count; }

/* AGENT EVENTS */
void lhn_model_agent_request(int agent, long long line, int op) {
  if (!agent_ok(agent, line)) return;
  line_t *record = get_line((uint64_t)line);
  int state = record->state[agent];
  model.requests_seen = 1;

  if (record->request[agent] != NO_OP && record->request[agent] != op) {
    report(agent, record->line, "%s while its %s on the line is outstanding", op_name[op & 7],
           op_name[record->request[agent] & 7]);
    return;
  }

  switch (op) {
    case LHN_REQ_READ_SHARED:
    case LHN_REQ_READ_UNIQUE:
    case LHN_REQ_UPGRADE:
      record->request[agent] = (int8_t)op;
      break;
    case LHN_REQ_WRITE_BACK:
      if (state != LHN_ST_M && state != LHN_ST_O)
        report(agent, record->line, "WriteBack from state %s (agents write back M and O only)", state_name[state & 7]);
      break;
    case LHN_REQ_EVICT:
      if (state != LHN_ST_S && state != LHN_ST_E)
        report(agent, record->line, "Evict from state %s (agents evict S and E only)", state_name[state & 7]);
      break;
    case LHN_REQ_ATOMIC:
      break;
    default:
      report(agent, record->line, "request with unknown opcode %d", op);
  }
}

void lhn_model_agent_fill(int agent, long long line, const uint32_t *value, int granted) {
  if (!agent_ok(agent, line)) return;
  line_t *record = get_line((uint64_t)line);
  uint64_t seen[WORDS];
  unpack(value, seen);
  int op = record->request[agent];

  if (op == NO_OP) {
    if (model.requests_seen)
      report(agent, record->line, "CompData(%s) with no read request outstanding", state_name[granted & 7]);
    else if (granted != LHN_ST_S && granted != LHN_ST_E && granted != LHN_ST_M)
      report(agent, record->line, "CompData granted %s", state_name[granted & 7]);
  } else {
    int legal = op == LHN_REQ_READ_SHARED ? (granted == LHN_ST_S || granted == LHN_ST_E)
                                          : (granted == LHN_ST_E || granted == LHN_ST_M);
    if (!legal) report(agent, record->line, "%s granted %s", op_name[op], state_name[granted & 7]);
  }

  if (granted == LHN_ST_E || granted == LHN_ST_M) {
    int other = other_holder(record, agent);
    if (other >= 0)
      report(agent, record->line, "granted %s while agent %d holds %s", state_name[granted], other,
             state_name[record->state[other]]);
  }

  /* A clean exclusive copy can be dropped with an Evict, so memory must already be current. */
  if (granted == LHN_ST_E) check_value(agent, record, record->latest, record->memory, ~0ULL, "E granted over stale memory");

  check_value(agent, record, record->latest, seen, ~0ULL, "CompData is not the latest store");
  lhn_dma_observed(record->line, record->stores);
  record->request[agent] = NO_OP;
  record->grant[agent] = (int8_t)granted;
}

void lhn_model_agent_comp(int agent, long long line, int granted) {
  if (!agent_ok(agent, line)) return;
  line_t *record = get_line((uint64_t)line);
  int op = record->request[agent];
  int state = record->state[agent];

  if (op == NO_OP && model.requests_seen) {
    report(agent, record->line, "Comp(%s) with no request outstanding", state_name[granted & 7]);
    return;
  }
  if (op != NO_OP && op != LHN_REQ_UPGRADE) report(agent, record->line, "%s answered by Comp without data", op_name[op]);
  if (granted != LHN_ST_M) report(agent, record->line, "Upgrade granted %s", state_name[granted & 7]);
  if (state != LHN_ST_S && state != LHN_ST_O)
    report(agent, record->line, "Comp(M) to an agent in %s, whose copy was invalidated", state_name[state & 7]);
  int other = other_holder(record, agent);
  if (other >= 0)
    report(agent, record->line, "Comp(M) while agent %d holds %s", other, state_name[record->state[other]]);

  record->request[agent] = NO_OP;
  record->grant[agent] = (int8_t)granted;
}

void lhn_model_agent_state(int agent, long long line, int state) {
  if (!agent_ok(agent, line)) return;
  line_t *record = get_line((uint64_t)line);
  int old = record->state[agent];
  int grant = record->grant[agent];

  if (state < LHN_ST_I || state > LHN_ST_O) {
    report(agent, record->line, "state code %d is not a state", state);
    return;
  }
  if (state == old) return;

  /* Raising a state needs a grant, except the silent E to M change. Without request
   * reports an Upgrade's Comp is not seen, so S and O may then rise to M. */
  int granted_here = grant == state || (grant == LHN_ST_E && state == LHN_ST_M);
  if (!model.requests_seen && state == LHN_ST_M && (old == LHN_ST_S || old == LHN_ST_O)) grant = LHN_ST_M;
  switch (old) {
    case LHN_ST_I:
      if (!granted_here) report(agent, record->line, "I to %s without a grant", state_name[state]);
      break;
    case LHN_ST_S:
      if (state != LHN_ST_I && !(state == LHN_ST_M && grant == LHN_ST_M))
        report(agent, record->line, "S to %s without a grant", state_name[state]);
      break;
    case LHN_ST_E:
      if (state == LHN_ST_O) report(agent, record->line, "E to O (a clean copy cannot become owned)");
      break;
    case LHN_ST_M:
      if (state == LHN_ST_E) report(agent, record->line, "M to E would lose the dirty data");
      break;
    case LHN_ST_O:
      if (state == LHN_ST_E || (state == LHN_ST_M && grant != LHN_ST_M))
        report(agent, record->line, "O to %s without a grant", state_name[state]);
      break;
  }
  if (state == LHN_ST_O && !model.moesi_seen) report(agent, record->line, "O state in MESI mode");

  record->state[agent] = (uint8_t)state;
  if (state == LHN_ST_I || state == grant || (grant == LHN_ST_E && state == LHN_ST_M)) record->grant[agent] = NO_OP;
  check_single_writer(record, agent);
  if (state == LHN_ST_I) perform_dma_writes(record);
}

void lhn_model_agent_store(int agent, long long line, const uint32_t *value) {
  if (!agent_ok(agent, line)) return;
  line_t *record = get_line((uint64_t)line);
  uint64_t stored[WORDS];
  unpack(value, stored);

  if (record->state[agent] != LHN_ST_M)
    report(agent, record->line, "store in state %s", state_name[record->state[agent]]);
  int other = other_holder(record, agent);
  if (other >= 0)
    report(agent, record->line, "store while agent %d holds %s", other, state_name[record->state[other]]);
  push_version(record, stored);
}

void lhn_model_agent_load(int agent, long long line, const uint32_t *value) {
  if (!agent_ok(agent, line)) return;
  line_t *record = get_line((uint64_t)line);
  uint64_t seen[WORDS];
  unpack(value, seen);

  if (record->state[agent] == LHN_ST_I) report(agent, record->line, "load from an agent in I");
  check_value(agent, record, record->latest, seen, ~0ULL, "load is not the latest store");
  lhn_dma_observed(record->line, record->stores);
}

/* A store performed at the home, such as an atomic, while no agent holds the line. */
void lhn_model_home_store(long long line, const uint32_t *value) {
  line_t *record = get_line((uint64_t)line);
  uint64_t stored[WORDS];
  unpack(value, stored);
  int holder = other_holder(record, -1);
  if (holder >= 0)
    report(-1, record->line, "store at the home while agent %d holds %s", holder, state_name[record->state[holder]]);
  push_version(record, stored);
}

/* MEMORY AND DMA EVENTS */
void lhn_model_mem_write(long long line, const uint32_t *value, long long strb) {
  lhn_model_mem_write_wuser(line, value, strb, -1);
}

/* Dirty data on DAT in, the base of a DMA partial write that merges over it. */
void lhn_model_dirty_data(long long line, int poison) { get_line((uint64_t)line)->dirty_poison = poison & 0xFF; }

/* A memory write that matches a waiting DMA write is that write. A partial one written with
 * every strobe set was merged over dirty data, and its WUSER is then checked against the
 * strobes of the write that the data identifies, however many partial writes wait on the line. */
void lhn_model_mem_write_wuser(long long line, const uint32_t *value, long long strb, int poison) {
  line_t *record = get_line((uint64_t)line);
  uint64_t written[WORDS];
  uint64_t mask = (uint64_t)strb;
  unpack(value, written);

  int waiting = 0;
  for (int i = 0; i < record->dma_count; i++)
    if (!record->dma[i].written && record->dma[i].strb != ~0ULL) waiting++;

  for (int i = 0; i < record->dma_count; i++) {
    dma_write_t *dma = &record->dma[i];
    if (dma->written) continue;
    uint64_t expected[WORDS];
    memcpy(expected, record->latest, sizeof(expected));
    merge(expected, dma->data, dma->strb);
    if (first_difference(expected, written, mask) < 0) {
      if (poison >= 0 && mask == ~0ULL && dma->strb != ~0ULL) {
        if (record->dirty_poison < 0)
          report(-1, record->line, "DMA partial write merged with every strobe set, but no dirty data came");
        else
          lhn_dma_merge_wuser(record->line, dma->strb, waiting, record->dirty_poison, poison);
        record->dirty_poison = -1;
      }
      dma->written = 1;
      merge(record->memory, written, mask);
      perform_dma_writes(record);
      return;
    }
  }

  check_value(-1, record, record->latest, written, mask, "memory write is not the latest store");
  merge(record->memory, written, mask);
}

void lhn_model_dma_write(long long line, const uint32_t *value, long long strb) {
  lhn_model_dma_write_id(line, value, strb, -1, 0);
}

void lhn_model_dma_write_id(long long line, const uint32_t *value, long long strb, int id, int seq) {
  line_t *record = get_line((uint64_t)line);
  if (id >= 0) lhn_dma_write_issued(id, seq, (long long)record->line);
  if (record->dma_count == record->dma_cap) {
    record->dma_cap = record->dma_cap ? record->dma_cap * 2 : 2;
    record->dma = (dma_write_t *)realloc(record->dma, sizeof(dma_write_t) * record->dma_cap);
  }
  dma_write_t *dma = &record->dma[record->dma_count++];
  unpack(value, dma->data);
  dma->strb = (uint64_t)strb;
  dma->written = 0;
  dma->id = id;
  dma->seq = seq;
}

/* A DMA read may return any version from the one current at issue to the latest. When several of them agree
 * in the bytes read, the read is taken to have seen the oldest, because its data proves no more than that. */
void lhn_model_dma_read(long long line, const uint32_t *value, long long strb, long long issue_cycle) {
  line_t *record = get_line((uint64_t)line);
  uint64_t seen[WORDS];
  uint64_t scratch[WORDS];
  int matched = 0;
  uint32_t oldest = 0;
  unpack(value, seen);

  for (uint32_t v = record->stores + 1; v-- > 0;) {
    long long cycle;
    const uint64_t *old = version_value(record, v, &cycle, scratch);
    if (!old) break;
    if (first_difference(old, seen, (uint64_t)strb) < 0) {
      matched = 1;
      oldest = v;
    }
    if (cycle <= issue_cycle) break;
  }
  if (matched) {
    lhn_dma_observed(record->line, oldest);
    return;
  }
  check_value(-1, record, record->latest, seen, (uint64_t)strb, "DMA read is older than its issue");
}

/* RESULTS */
int lhn_model_errors(void) { return model.errors; }

int lhn_model_final_check(void) {
  for (int i = 0; i < model.line_count; i++) {
    line_t *record = model.lines[i];
    for (int a = 0; a < LHN_MODEL_AGENTS; a++) {
      if (record->request[a] != NO_OP)
        report(a, record->line, "%s never answered", op_name[record->request[a] & 7]);
      if (record->grant[a] != NO_OP)
        report(a, record->line, "granted %s but the agent never reported the state", state_name[record->grant[a] & 7]);
    }
    for (int d = 0; d < record->dma_count; d++)
      report(-1, record->line, "DMA write %s", record->dma[d].written ? "in memory but never performed" : "never reached memory");
    check_single_writer(record, -1);
    if (dirty_holder(record) < 0)
      check_value(-1, record, record->latest, record->memory, ~0ULL, "memory is stale at quiescence");
  }
  lhn_dma_final_check();
  if (!model.requests_seen)
    printf("LHN-REF note: no agent requests were reported, so grants were checked by state and holders only\n");
  printf("LHN-REF final check: %d lines, %d errors\n", model.line_count, model.errors);
  fflush(stdout);
  return model.errors;
}

/* QUERIES */
int lhn_model_state_of(int agent, long long line) {
  if (agent < 0 || agent >= LHN_MODEL_AGENTS) return LHN_ST_I;
  line_t *record = find_line((uint64_t)line & ((1ULL << 42) - 1));
  return record ? (int)record->state[agent] : (int)LHN_ST_I;
}

int lhn_model_moesi_seen(void) { return model.moesi_seen; }

int lhn_model_direct_transfer_seen(void) { return model.direct_transfer_seen; }

int lhn_model_line_count(void) { return model.line_count; }

void lhn_model_line_get(int index, long long *line, int *holder_mask) {
  if (index < 0 || index >= model.line_count) {
    *line = 0;
    *holder_mask = 0;
    return;
  }
  *line = (long long)model.lines[index]->line;
  *holder_mask = (int)holders(model.lines[index]);
}

void lhn_model_latest(long long line, uint32_t *value) { pack(get_line((uint64_t)line)->latest, value); }

void lhn_model_initial(long long line, uint32_t *value) {
  uint64_t words[WORDS];
  initial_value((uint64_t)line & ((1ULL << 42) - 1), words);
  pack(words, value);
}

/* A read or Upgrade refused with CompErr during a removal changes nothing. */
void lhn_model_agent_comp_err(int agent, long long line) {
  if (!agent_ok(agent, line)) return;
  line_t *record = get_line((uint64_t)line);
  if (record->request[agent] == NO_OP) report(agent, record->line, "CompErr with no request outstanding");
  record->request[agent] = NO_OP;
}
