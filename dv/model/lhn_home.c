#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lhn_atomic_ref.h"
#include "lhn_maint.h"
#include "lhn_model.h"

#define AGENTS LHN_MODEL_AGENTS
#define TRACKERS 128      /* largest NUM_TRACKERS */
#define RESERVED_TRACKERS 4 /* the last four serve back-invalidations only */
#define TXNS 256
#define FILTER_CHECK_DELAY 32    /* cycles after release, for a corrective pass to reach the row */
#define FILTER_RECHECK_DELAY 400 /* a differing view is read again while the line stays idle */
#define CHECK_QUEUE 8192
#define NO_AGENT (-1)
#define MODE_WINDOW 64 /* cycles after a MODE write in which a transaction may still be decided in the old modes */
#define WALK_QUIET 400 /* cycles after the last answer of a removal back-invalidation before it counts as done */
#define WAYS 16
#define FLUSH_SLACK 10000 /* a flush ends within 16 cycles a set and this many more */
#define VICTIM_LAG 4000    /* cycles a back-invalidation's snoop may trail the release of its read */
#define VICTIM_SETTLE 400  /* quiet cycles before a read after which an entry is taken as the one in the filter */
#define OPEN_LINES 256

/* TYPES */
typedef struct {
  int fstate;
  int owner;
  uint32_t presence;
  int evicting;
} entry_t;

typedef struct {
  uint64_t line;
  entry_t entry;
  int active;       /* tracker of the active transaction, or -1 */
  int generation;   /* counts starts, so queued checks of an older idle period are dropped */
  int recheck;       /* the last view differed */
  entry_t view;      /* that view */
  entry_t first_pass; /* written by the last transaction's first pass, before any corrective pass */
  int evicting_open; /* started on a tombstone whose hand-over the ports do not show */
  int dma_pending[3]; /* accepted DMA bursts not yet started: read, full-line write, partial write */
  int dma_either;     /* full-line writes taken without holders while a partial write waited */
  int dma_unknown_either; /* dirty DMA transactions under unknown presence that a read or a partial write explains */
  int entry_optional; /* its last transaction saw the set get a quarantined way, so it may keep no entry */
  long long freed;    /* last cycle its entry went from a held or evicting way to none */
  int victim_wanted;  /* a read that found no entry still waits for its back-invalidation */
  long long wanted_since; /* REQ flit of that read */
  long long wanted_done;  /* release of that read with its entry, or 0 */
  int walk_mark;          /* the evicting flag was learned while a walk may have been running */
  uint32_t removal_held;  /* agents in removal that held the line since their removal began */
  long long victim_read;  /* first memory read of the agent read that wants a victim, or 0 */
  long long set_view;     /* cycle of the view of its set at that memory read, or 0 */
  int set_marked;         /* that view had an evicting way or the read's own line */
  long long back_inval_start; /* last start of a back-invalidation on the line */
  entry_t last_view;      /* last view compared, and its cycle */
  long long last_view_cycle;
  long long touched;      /* last start, release or entry change */
} home_line_t;

typedef struct {
  home_line_t *record;
  int generation;
  int recheck;
  long long due;
} check_t;

typedef struct {
  check_t slot[CHECK_QUEUE];
  int head;
  int count;
} check_queue_t;

enum { EXPECT_NONE, EXPECT_DATA, EXPECT_COMP_M, EXPECT_GO_WRITE, EXPECT_COMP_I, EXPECT_ATOMIC, EXPECT_COMP_ERR };
enum { READ_NONE, READ_ALWAYS, READ_IF_NO_DATA };
enum { DMA_NONE, DMA_READ, DMA_FULL, DMA_PARTIAL, DMA_READ_OR_PARTIAL };
enum { FIRST_MEM_READ = 8, FIRST_MEM_WRITE = 9 }; /* first messages besides the snoop opcodes */

typedef struct {
  int tgt;
  int op;
  int keep_dirty;
  int fwd_agent;
  int fwd_txn;
} snoop_seen_t;

typedef struct {
  int active;
  int bound;
  int back_inval;
  int agent;
  int txn;
  int op;
  uint64_t line;
  int moesi;
  int direct;
  long long start_cycle;
  entry_t start;

  /* prediction */
  int row;
  uint32_t targets;
  uint32_t fixed;    /* targets of a U snoop that the slice never leaves out (the requester) */
  int u_open;        /* targets are U, and agents that joined or left it near the start may be left out */
  int snoop_op;
  int keep_dirty;
  int response;
  int read_rule;
  int grant_shared; /* ReadShared: S when the entry showed another holder */
  int atomic_legal;
  int atomic_idx;   /* half of the line that holds the target */

  /* seen at the ports */
  uint32_t snooped;
  uint32_t answered;
  uint8_t answer_state[AGENTS];
  int answer_owner; /* agent that answered O */
  int data_answers;
  int dirty_answers;
  int forwarded;
  int reads;
  int read_data; /* memory reads whose last R beat came */
  uint32_t answered_at_read;
  int writes;
  int write_acks;
  int response_seen;
  int data_flits;
  int granted;
  int acked;
  int write_data;
  int cancelled;
  int go_write;
  int early_count;
  snoop_seen_t early[AGENTS];
  int fresh;          /* no message seen yet */
  int dma;            /* DMA_NONE or the kind of DMA request served */
  int dma_maybe;      /* kind of a waiting DMA request that could also explain the messages */
  uint32_t answered_at_write;
  int strobes_seen;  /* the memory write's last W beat came */
  int strobes_checked;
  uint64_t strobes;
  uint8_t write_poison;
  int ahead;         /* the view differed just before the start */
  entry_t ahead_view;
  entry_t ahead_prior; /* first-pass entry of the transaction before */
  int ahead_victim;    /* the entry carried a victim's evicting flag that no walk can have set */
  int unknown;         /* the entry was unknown presence at the start */
  uint32_t walk_agents; /* holders being removed, which a removal back-invalidation snoops alone */
  long long last_answer;
  int mode_alt;        /* 1: the modes before the last MODE write may apply, 2: they do */
  int entry_optional;
  int line_lost;       /* the tag word of the line's way was broken while the transaction ran */
} trk_t;

typedef struct {
  int open;
  int op;
  uint64_t line;
  int atomic_op;
  int atomic_size;
  int offset; /* addr[5:0] */
  long long req_cycle;
  int data_owed; /* an Atomic released its line before its CompData left */
  int owed_htrk;
  int owed_idx;
} request_t;

/* COVER POINTS */
enum {
  COV_RS_MISS,
  COV_RS_SHARED,
  COV_RS_OWNER, /* four of these, one per mode */
  COV_RU_MISS = COV_RS_OWNER + 4,
  COV_RU_SHARED,
  COV_RU_OWNER_ONLY, /* two, direct transfer off and on */
  COV_RU_OWNED_SHARERS = COV_RU_OWNER_ONLY + 2,
  COV_UP_SHARER,
  COV_UP_UNIQUE,
  COV_UP_LOST,
  COV_WB_UNIQUE,
  COV_WB_OWNED,
  COV_WB_STALE_PRESENT,
  COV_WB_STALE_ABSENT,
  COV_EV_SHARED,
  COV_EV_UNIQUE,
  COV_EV_OWNED_SHARER,
  COV_EV_OWNED_OWNER,
  COV_EV_STALE,
  COV_CROSS_WRITEBACK, /* a snoop answered from a pending WriteBack */
  COV_CROSS_EVICT,     /* a snoop found a pending Evict */
  COV_CORRECTIVE,
  COV_FORWARDED,
  COV_WRITE_CANCEL,
  COV_BACK_INVAL_SNOOP,
  COV_BACK_INVAL_DIRTY,
  COV_VICTIM_MARKED,
  COV_TOMBSTONE,
  COV_RETRY,
  COV_CREDIT_GRANT,
  COV_AT_HOLDERS,
  COV_AT_MISS,
  COV_AT_COMP_ERR,
  COV_DMA_READ_MEMORY,
  COV_DMA_READ_OWNER,
  COV_DMA_READ_DIRTY,
  COV_DMA_FULL_MISS,
  COV_DMA_FULL_HOLDERS,
  COV_DMA_PARTIAL_MISS,
  COV_DMA_PARTIAL_HOLDERS,
  COV_DMA_PARTIAL_DIRTY,
  COV_DMA_WRITE_EVICTING,
  COV_REMOVAL_COMP_ERR,
  COV_REMOVAL_BACK_INVAL,
  COV_UNKNOWN_READ,
  COV_UNKNOWN_UPGRADE,
  COV_UNKNOWN_EVICTION,
  COV_UNKNOWN_ATOMIC,
  COV_UNKNOWN_DMA_READ,
  COV_UNKNOWN_DMA_WRITE,
  COV_DMA_OWN_STROBES,
  COV_COUNT
};

static const char *cover_name[COV_COUNT] = {
    "ReadShared miss",
    "ReadShared Shared",
    "ReadShared owner, MESI",
    "ReadShared owner, MOESI",
    "ReadShared owner, MESI DCT",
    "ReadShared owner, MOESI DCT",
    "ReadUnique miss",
    "ReadUnique Shared",
    "ReadUnique only owner",
    "ReadUnique only owner, DCT",
    "ReadUnique Owned with sharers",
    "Upgrade from a sharer",
    "Upgrade from Unique",
    "Upgrade after invalidation",
    "WriteBack from Unique",
    "WriteBack from Owned",
    "WriteBack stale, still present",
    "WriteBack stale, absent",
    "Evict from Shared",
    "Evict from Unique",
    "Evict of a sharer under Owned",
    "Evict of the Owned owner",
    "Evict stale",
    "crossing: snoop answered from a WriteBack",
    "crossing: snoop found an Evict",
    "corrective pass",
    "owner forwarded CompData",
    "WriteData cancelled",
    "back-invalidation with snoops",
    "back-invalidation with dirty data",
    "victim marked evicting",
    "tombstone",
    "Retry",
    "CreditGrant",
    "Atomic on holders",
    "Atomic miss",
    "Atomic CompErr",
    "DMA read from memory",
    "DMA read from the owner",
    "DMA read with dirty data",
    "DMA full-line write, no holder",
    "DMA full-line write on holders",
    "DMA partial write, no holder",
    "DMA partial write on holders",
    "DMA partial write over dirty data",
    "DMA write on an evicting entry",
    "CompErr during removal",
    "removal back-invalidation",
    "unknown presence, read",
    "unknown presence, Upgrade",
    "unknown presence, WriteBack or Evict",
    "unknown presence, Atomic",
    "unknown presence, DMA read",
    "unknown presence, DMA write",
    "DMA partial write with its own strobes",
};
static const char *dma_name[] = {"?", "DMA read", "DMA full-line write", "DMA partial write"};

/* MODEL STATE */
typedef struct {
  int num_agents;
  int filter_sets;
  int num_trackers;
  int moesi;
  int direct;
  long long cycle;
  int errors;
  trk_t trk[TRACKERS];
  request_t req[AGENTS][TXNS];
  home_line_t **lines;
  int line_count;
  int line_cap;
  int *table;
  uint32_t table_cap;
  long long cover[COV_COUNT];
  check_queue_t checks;
  check_queue_t rechecks;
  long long filter_checks;
  long long filter_skips;
  long long views_ahead; /* differing views taken after the next transaction's pass */
  long long victims_checked;
  long long policy_checks; /* victims checked against a settled single sharer */
  long long flag_checks;   /* views of a victim set or victim line after its read's memory read */
  uint64_t set_views[CHECK_QUEUE]; /* reads whose set is viewed at their memory read */
  int set_view_count;
  long long entries_at_data; /* CompData flits checked against the filter view */
  long long late_atomic_data; /* Atomic CompData flits after the release of their line */
  int draining;
  int prev_moesi;
  int prev_direct;
  long long mode_cycle;
  int policy;             /* victim_policy of MODE */
  long long policy_cycle; /* access cycle of the last write that changed it */
  long long flush_cycle; /* last FLUSH_CTRL write of 1, or -1 */
  int installed;         /* filter view at the CompData about to be reported: 1 holds the requester, 0 not, -1 unknown */
  int installed_agent;
  int installed_txn;
} home_t;

static home_t home = {
    .num_agents = AGENTS, .filter_sets = 4096, .num_trackers = TRACKERS, .flush_cycle = -1, .installed = -1};

static const char *state_name[] = {"I", "S", "E", "M", "O", "?", "?", "?"};
static const char *fstate_name[] = {"Invalid", "Shared", "Unique", "Owned"};
static const char *op_name[] = {"ReadShared", "ReadUnique", "Upgrade", "WriteBack", "Evict", "Atomic", "?", "?"};
static const char *response_name[] = {"Comp", "GoWrite", "Retry", "CreditGrant", "CompErr", "?", "?", "?"};
static const char *snoop_name[] = {"SnpShared", "SnpSharedFwd", "SnpUnique", "SnpUniqueFwd",
                                   "SnpData", "SnpInvalidate", "?", "?"};

/* REPORTING */
static void describe(const trk_t *t, char *text, size_t size) {
  if (t->back_inval)
    snprintf(text, size, "back-invalidation line 0x%011llx", (unsigned long long)t->line);
  else if (t->dma)
    snprintf(text, size, "%s line 0x%011llx", dma_name[t->dma & 3], (unsigned long long)t->line);
  else if (t->bound)
    snprintf(text, size, "agent %d txn %d %s line 0x%011llx", t->agent, t->txn, op_name[t->op & 7],
             (unsigned long long)t->line);
  else
    snprintf(text, size, "transaction on line 0x%011llx", (unsigned long long)t->line);
}

static void fail(const trk_t *t, const char *format, ...) {
  char text[512];
  char name[128];
  va_list args;
  int used;
  home.errors++;
  name[0] = 0;
  if (t) describe(t, name, sizeof(name));
  used = snprintf(text, sizeof(text), "home cycle %lld", home.cycle);
  if (t >= home.trk && t < home.trk + TRACKERS)
    used += snprintf(text + used, sizeof(text) - used, " tracker %d %s", (int)(t - home.trk), name);
  else if (t)
    used += snprintf(text + used, sizeof(text) - used, " %s", name);
  used += snprintf(text + used, sizeof(text) - used, ": ");
  va_start(args, format);
  vsnprintf(text + used, sizeof(text) - used, format, args);
  va_end(args);
  lhn_model_error(text);
}

static void entry_text(const entry_t *e, char *text, size_t size) {
  if (e->fstate == LHN_FS_INVALID)
    snprintf(text, size, "%s", e->evicting ? "tombstone" : "Invalid");
  else if (e->fstate == LHN_FS_SHARED)
    snprintf(text, size, "Shared(0x%08x)%s", e->presence, e->evicting ? " evicting" : "");
  else
    snprintf(text, size, "%s(%d, 0x%08x)%s", fstate_name[e->fstate & 3], e->owner, e->presence,
             e->evicting ? " evicting" : "");
}

/* LINE TABLE */
static uint32_t hash_line(uint64_t line) {
  line ^= line >> 29;
  line *= 0xBF58476D1CE4E5B9ULL;
  line ^= line >> 32;
  return (uint32_t)line;
}

static void table_insert(int index) {
  uint32_t slot = hash_line(home.lines[index]->line) & (home.table_cap - 1);
  while (home.table[slot] >= 0) slot = (slot + 1) & (home.table_cap - 1);
  home.table[slot] = index;
}

static home_line_t *find_line(uint64_t line) {
  if (!home.table_cap) return NULL;
  uint32_t slot = hash_line(line) & (home.table_cap - 1);
  while (home.table[slot] >= 0) {
    if (home.lines[home.table[slot]]->line == line) return home.lines[home.table[slot]];
    slot = (slot + 1) & (home.table_cap - 1);
  }
  return NULL;
}

static home_line_t *get_line(uint64_t line) {
  line &= (1ULL << 42) - 1;
  home_line_t *record = find_line(line);
  if (record) return record;

  record = (home_line_t *)calloc(1, sizeof(home_line_t));
  record->line = line;
  record->active = -1;
  if (home.line_count == home.line_cap) {
    home.line_cap = home.line_cap ? home.line_cap * 2 : 1024;
    home.lines = (home_line_t **)realloc(home.lines, sizeof(home_line_t *) * home.line_cap);
  }
  home.lines[home.line_count++] = record;
  if ((uint32_t)home.line_count * 2 > home.table_cap) {
    free(home.table);
    home.table_cap = home.table_cap ? home.table_cap * 2 : 4096;
    home.table = (int *)malloc(sizeof(int) * home.table_cap);
    for (uint32_t i = 0; i < home.table_cap; i++) home.table[i] = -1;
    for (int i = 0; i < home.line_count; i++) table_insert(i);
  } else {
    table_insert(home.line_count - 1);
  }
  return record;
}

/* ENTRY HELPERS */
static uint32_t holders_of(const entry_t *e) { return e->fstate == LHN_FS_INVALID ? 0 : e->presence; }

static int owned_by_other(const entry_t *e, int agent) {
  return (e->fstate == LHN_FS_UNIQUE || e->fstate == LHN_FS_OWNED) && e->owner != agent;
}

/* A flush walks every set within 16 cycles a set. */
static int flush_running(void) {
  return home.flush_cycle >= 0 && home.cycle - home.flush_cycle <= 16LL * home.filter_sets + FLUSH_SLACK;
}

static int entries_equal(const entry_t *a, const entry_t *b) {
  if (a->fstate != b->fstate || a->evicting != b->evicting) return 0;
  if (a->fstate == LHN_FS_INVALID) return 1;
  if (a->presence != b->presence) return 0;
  return a->fstate == LHN_FS_SHARED || a->owner == b->owner;
}

/* Entry from a presence vector and an owner, keeping the evicting flag. */
static entry_t make_entry(uint32_t presence, int owner, int unique, int evicting) {
  entry_t e = {LHN_FS_INVALID, 0, 0, evicting};
  if (!presence) return e;
  e.presence = presence;
  if (unique) {
    e.fstate = LHN_FS_UNIQUE;
    e.owner = owner;
  } else if (owner != NO_AGENT) {
    e.fstate = LHN_FS_OWNED;
    e.owner = owner;
  } else {
    e.fstate = LHN_FS_SHARED;
  }
  return e;
}

static void cover(int point) { home.cover[point]++; }

static int occupied(const entry_t *e) { return e->fstate != LHN_FS_INVALID || e->evicting; }

static void store_entry(home_line_t *record, entry_t e) {
  if (occupied(&record->entry) && !occupied(&e)) record->freed = home.cycle;
  record->touched = home.cycle;
  if (record->victim_wanted && holders_of(&e) && !record->wanted_done) record->wanted_done = home.cycle;
  record->entry = e;
}

/* A read that finds no holder may need a victim. */
static void want_victim(home_line_t *record, long long since) {
  if (record->victim_wanted && !record->wanted_done) return;
  record->victim_wanted = 1;
  record->wanted_since = since;
  record->wanted_done = 0;
  record->victim_read = 0;
  record->set_view = 0;
}

/* UNKNOWN PRESENCE */
/* Every request snoops U with SnpUnique and reads memory only when no data came. */
static void predict_unknown(trk_t *t) {
  t->targets = maint_everyone_at(t->start_cycle) | maint_everyone_edge(t->start_cycle);
  t->fixed = 1u << t->agent;
  t->u_open = 1;
  t->snoop_op = LHN_SNP_UNIQUE;
  t->keep_dirty = 0;
  t->grant_shared = 0;
  t->read_rule = READ_IF_NO_DATA;
  switch (t->op) {
    case LHN_REQ_READ_SHARED:
    case LHN_REQ_READ_UNIQUE:
      t->response = EXPECT_DATA;
      t->row = COV_UNKNOWN_READ;
      break;
    case LHN_REQ_UPGRADE:
      t->response = EXPECT_DATA;
      t->row = COV_UNKNOWN_UPGRADE;
      break;
    case LHN_REQ_WRITE_BACK:
    case LHN_REQ_EVICT:
      t->response = EXPECT_COMP_I;
      t->read_rule = READ_NONE;
      t->row = COV_UNKNOWN_EVICTION;
      break;
    default:
      t->response = EXPECT_ATOMIC;
      t->row = COV_UNKNOWN_ATOMIC;
      if (!t->atomic_legal) {
        t->response = EXPECT_COMP_ERR;
        t->targets = 0;
        t->u_open = 0;
        t->read_rule = READ_NONE;
        t->row = COV_AT_COMP_ERR;
      }
  }
}

static int set_has_room(uint64_t line) {
  int set = maint_set_of(line);
  int used = maint_quarantined_ways(set);
  for (int i = 0; i < home.line_count; i++) {
    const home_line_t *r = home.lines[i];
    if (r->line != line && maint_set_of(r->line) == set && (r->entry.fstate != LHN_FS_INVALID || r->entry.evicting))
      used++;
  }
  return used < 16;
}

/* Reads end Unique(Q), the others Invalid. A quarantined set without a free way keeps no entry. */
static entry_t unknown_entry(const trk_t *t) {
  int evicting = maint_quarantined_ways(maint_set_of(t->line)) ? 0 : t->start.evicting;
  int keeps = t->op == LHN_REQ_READ_SHARED || t->op == LHN_REQ_READ_UNIQUE || t->op == LHN_REQ_UPGRADE;
  if (t->response == EXPECT_COMP_ERR && !t->dma) return t->start;
  if (t->dma || !keeps || (maint_quarantined_ways(maint_set_of(t->line)) && !maint_state_error(t->line) && !set_has_room(t->line)))
    return make_entry(0, NO_AGENT, 0, evicting);
  return make_entry(1u << t->agent, t->agent, 1, evicting);
}

/* A back-invalidation of the walker for removed agents snoops only them and leaves the others. */
static int walk_complete(const trk_t *t) {
  if (!t->active || !t->back_inval || !t->walk_agents) return 0;
  if (!t->snooped || t->answered != t->snooped || (t->snooped & ~t->walk_agents)) return 0;
  if (t->snooped == holders_of(&t->start)) return 0;
  if (t->dirty_answers && t->write_acks < 1) return 0;
  return t->writes == t->write_acks;
}

static entry_t walk_entry(const trk_t *t) {
  const entry_t *e = &t->start;
  uint32_t left = holders_of(e) & ~t->snooped;
  int owner = e->fstate == LHN_FS_OWNED && (left >> e->owner & 1) ? e->owner : NO_AGENT;
  int unique = e->fstate == LHN_FS_UNIQUE && (left >> e->owner & 1);
  return make_entry(left, unique ? e->owner : owner, unique, e->evicting);
}

/* DECISION TABLE */
static void predict(trk_t *t) {
  const entry_t *e = &t->start;
  uint32_t q = 1u << t->agent;
  uint32_t holders = holders_of(e);
  uint32_t others = holders & ~q;
  int owner_other = owned_by_other(e, t->agent);

  t->targets = 0;
  t->u_open = 0;
  t->snoop_op = -1;
  t->keep_dirty = 0;
  t->read_rule = READ_NONE;
  t->grant_shared = others != 0;

  if (maint_refusal(t->agent, t->txn, t->op) == MAINT_REFUSE) {
    t->response = EXPECT_COMP_ERR;
    t->row = COV_REMOVAL_COMP_ERR;
    return;
  }
  if (t->unknown) {
    predict_unknown(t);
    return;
  }

  switch (t->op) {
    case LHN_REQ_READ_SHARED:
      t->response = EXPECT_DATA;
      if (owner_other) {
        t->targets = 1u << e->owner;
        t->snoop_op = t->direct ? LHN_SNP_SHARED_FWD : LHN_SNP_SHARED;
        t->keep_dirty = t->moesi;
        t->read_rule = READ_IF_NO_DATA;
        t->row = COV_RS_OWNER + t->moesi + 2 * t->direct;
      } else {
        t->read_rule = READ_ALWAYS;
        t->row = others ? COV_RS_SHARED : COV_RS_MISS;
      }
      break;

    case LHN_REQ_UPGRADE:
      if ((holders & q) && (e->fstate == LHN_FS_SHARED || e->fstate == LHN_FS_OWNED)) {
        t->response = EXPECT_COMP_M;
        t->targets = others;
        t->snoop_op = LHN_SNP_INVALIDATE;
        t->row = COV_UP_SHARER;
        break;
      }
      if (e->fstate == LHN_FS_UNIQUE && e->owner == t->agent) {
        t->response = EXPECT_COMP_M;
        t->row = COV_UP_UNIQUE;
        break;
      }
      /* served as ReadUnique */
      /* fall through */
    case LHN_REQ_READ_UNIQUE:
      t->response = EXPECT_DATA;
      if (!others) {
        t->read_rule = READ_ALWAYS;
        t->row = COV_RU_MISS;
      } else if (!owner_other) {
        t->targets = others;
        t->snoop_op = LHN_SNP_UNIQUE;
        t->read_rule = READ_ALWAYS;
        t->row = COV_RU_SHARED;
      } else if (others == (1u << e->owner)) {
        t->targets = others;
        t->snoop_op = t->direct ? LHN_SNP_UNIQUE_FWD : LHN_SNP_UNIQUE;
        t->read_rule = READ_IF_NO_DATA;
        t->row = COV_RU_OWNER_ONLY + t->direct;
      } else {
        t->targets = others;
        t->snoop_op = LHN_SNP_UNIQUE;
        t->read_rule = READ_IF_NO_DATA;
        t->row = COV_RU_OWNED_SHARERS;
      }
      if (t->op == LHN_REQ_UPGRADE) t->row = COV_UP_LOST;
      break;

    case LHN_REQ_WRITE_BACK:
      if ((e->fstate == LHN_FS_UNIQUE || e->fstate == LHN_FS_OWNED) && e->owner == t->agent) {
        t->response = EXPECT_GO_WRITE;
        t->row = e->fstate == LHN_FS_UNIQUE ? COV_WB_UNIQUE : COV_WB_OWNED;
      } else {
        t->response = EXPECT_COMP_I;
        t->row = (holders & q) ? COV_WB_STALE_PRESENT : COV_WB_STALE_ABSENT;
      }
      break;

    case LHN_REQ_EVICT:
      t->response = EXPECT_COMP_I;
      if (!(holders & q))
        t->row = COV_EV_STALE;
      else if (e->fstate == LHN_FS_SHARED)
        t->row = COV_EV_SHARED;
      else if (e->fstate == LHN_FS_UNIQUE)
        t->row = COV_EV_UNIQUE;
      else
        t->row = e->owner == t->agent ? COV_EV_OWNED_OWNER : COV_EV_OWNED_SHARER;
      break;

    case LHN_REQ_ATOMIC:
      if (!t->atomic_legal) {
        t->response = EXPECT_COMP_ERR;
        t->row = COV_AT_COMP_ERR;
        break;
      }
      t->response = EXPECT_ATOMIC;
      t->targets = holders;
      t->snoop_op = LHN_SNP_UNIQUE;
      t->read_rule = holders ? READ_IF_NO_DATA : READ_ALWAYS;
      t->row = holders ? COV_AT_HOLDERS : COV_AT_MISS;
      break;

    default:
      t->response = EXPECT_NONE;
      fail(t, "%s is not modelled at the home", op_name[t->op & 7]);
  }
}

/* Entry the first pass writes, from the table. */
static entry_t table_entry(const trk_t *t) {
  const entry_t *e = &t->start;
  if (t->dma && t->unknown) return unknown_entry(t);
  if (t->dma == DMA_READ) return *e;
  if (t->dma) return make_entry(0, NO_AGENT, 0, e->evicting);
  uint32_t q = 1u << t->agent;
  uint32_t holders = holders_of(e);

  if (t->unknown) return unknown_entry(t);
  if (t->response == EXPECT_COMP_ERR) return *e;

  switch (t->op) {
    case LHN_REQ_READ_SHARED:
      if (!(holders & ~q)) return make_entry(q, t->agent, 1, e->evicting);
      if (owned_by_other(e, t->agent) && t->moesi) return make_entry(holders | q, e->owner, 0, e->evicting);
      return make_entry(holders | q, NO_AGENT, 0, e->evicting);
    case LHN_REQ_READ_UNIQUE:
    case LHN_REQ_UPGRADE:
      return make_entry(q, t->agent, 1, e->evicting);
    case LHN_REQ_WRITE_BACK:
      if (t->response == EXPECT_GO_WRITE) return make_entry(holders & ~q, NO_AGENT, 0, e->evicting);
      if (!(holders & q)) return *e;
      break;
    case LHN_REQ_EVICT:
      if (!(holders & q)) return *e;
      break;
    case LHN_REQ_ATOMIC:
      if (t->response != EXPECT_ATOMIC) return *e;
      return make_entry(0, NO_AGENT, 0, e->evicting);
    default:
      return *e;
  }

  /* WriteBack or Evict of a present agent */
  holders &= ~q;
  if (e->fstate == LHN_FS_OWNED && e->owner != t->agent) return make_entry(holders, e->owner, 0, e->evicting);
  return make_entry(holders, NO_AGENT, 0, e->evicting);
}

/* A DMA read leaves the entry as it was, less a snooped owner that answered I. */
static entry_t dma_read_entry(const trk_t *t) {
  entry_t e = t->start;
  if (!t->targets || !(t->answered & t->targets) || t->answer_state[e.owner & 31] != LHN_ST_I) return e;
  uint32_t rest = holders_of(&e) & ~(1u << e.owner);
  return make_entry(rest, NO_AGENT, 0, e.evicting);
}

/* Entry after the answers, as the corrective pass rewrites it. */
static entry_t final_entry(const trk_t *t) {
  const entry_t *e = &t->start;
  if (walk_complete(t)) return walk_entry(t);
  if (t->back_inval) {
    entry_t gone = {LHN_FS_INVALID, 0, 0, 0};
    return gone;
  }
  if (t->unknown) return unknown_entry(t);
  if (!t->targets || t->op == LHN_REQ_ATOMIC || t->dma != DMA_NONE) return t->dma == DMA_READ ? dma_read_entry(t) : table_entry(t);

  uint32_t q = 1u << t->agent;
  uint32_t presence = holders_of(e);
  for (int a = 0; a < AGENTS; a++)
    if ((t->answered >> a & 1) && t->answer_state[a] == LHN_ST_I) presence &= ~(1u << a);

  int requester_unique = t->op != LHN_REQ_READ_SHARED || !t->grant_shared;
  if (requester_unique) return make_entry(q, t->agent, 1, e->evicting);
  return make_entry(presence | q, t->answer_owner, 0, e->evicting);
}

/* Targets still due. An agent that joined or left U near the start and has no snoop yet may be one that the
 * slice left out. AGENT_OUT may be seen after the start, so the edge is taken again at each use. */
static uint32_t due_targets(const trk_t *t) {
  if (!t->u_open) return t->targets;
  return t->targets & ~(maint_everyone_edge(t->start_cycle) & ~t->snooped & ~t->fixed);
}

/* Every snoop of the decision has left once a step that waits for the answers comes, so an agent near a
 * change of U that was not snooped then was left out. */
static void settle_targets(trk_t *t) {
  t->targets = due_targets(t);
  t->u_open = 0;
}

/* SNOOP CHECK */
static void check_snoop(trk_t *t, const snoop_seen_t *s) {
  uint32_t bit = 1u << s->tgt;
  int fwd = s->op == LHN_SNP_SHARED_FWD || s->op == LHN_SNP_UNIQUE_FWD;

  if (!(t->targets & bit)) {
    char text[64];
    entry_text(&t->start, text, sizeof(text));
    fail(t, "%s to agent %d, which is not a target (entry %s, targets 0x%08x)", snoop_name[s->op & 7], s->tgt,
         text, t->targets);
    return;
  }
  /* A transaction decided just before a MODE write shows the old modes in its first snoop. */
  if ((s->op != t->snoop_op || s->keep_dirty != t->keep_dirty) && t->mode_alt == 1 && t->bound && !t->back_inval) {
    t->mode_alt = 2;
    t->moesi = home.prev_moesi;
    t->direct = home.prev_direct;
    predict(t);
  }
  if (s->op != t->snoop_op)
    fail(t, "%s to agent %d, %s due", snoop_name[s->op & 7], s->tgt, snoop_name[t->snoop_op & 7]);
  if (s->keep_dirty != t->keep_dirty)
    fail(t, "%s to agent %d with KeepDirty %d, %d due", snoop_name[s->op & 7], s->tgt, s->keep_dirty,
         t->keep_dirty);
  if (fwd && (s->fwd_agent != t->agent || s->fwd_txn != t->txn))
    fail(t, "%s names agent %d txn %d", snoop_name[s->op & 7], s->fwd_agent, s->fwd_txn);
  if (!fwd && (s->fwd_agent || s->fwd_txn))
    fail(t, "%s to agent %d carries fwd_agent %d fwd_txn %d, which it does not use", snoop_name[s->op & 7], s->tgt,
         s->fwd_agent, s->fwd_txn);
}

/* MEMORY CHECKS */
static int write_allowed(const trk_t *t) {
  if (t->back_inval) return t->dirty_answers > 0;
  if (t->dma) return t->dma == DMA_READ ? t->dirty_answers > 0 : 1;
  if (t->unknown && t->op != LHN_REQ_ATOMIC)
    return t->op != LHN_REQ_READ_UNIQUE && t->op != LHN_REQ_UPGRADE && t->dirty_answers > 0;
  switch (t->op) {
    case LHN_REQ_READ_SHARED:
      return t->dirty_answers > 0;
    case LHN_REQ_WRITE_BACK:
      return t->response == EXPECT_GO_WRITE && t->write_data && !t->cancelled;
    case LHN_REQ_ATOMIC:
      return t->response == EXPECT_ATOMIC && t->write_data;
    default:
      return 0;
  }
}

static void check_write(trk_t *t) {
  if (t->dma >= DMA_FULL && t->writes) settle_targets(t);
  if (t->dma >= DMA_FULL && t->writes && (t->answered_at_write & t->targets) != t->targets)
    fail(t, "memory write before the answers of agents 0x%08x", t->targets & ~t->answered_at_write);
  if (t->writes > 1) fail(t, "memory write %d, one at most is due", t->writes);
  else if (t->writes && !write_allowed(t))
    fail(t, "memory write that is not due (%d dirty answers%s)", t->dirty_answers,
         (t->op == LHN_REQ_WRITE_BACK || t->op == LHN_REQ_ATOMIC) && !t->back_inval ? ", no WriteData with data"
                                                                                   : "");
}

static void check_read(trk_t *t) {
  if (t->back_inval) {
    if (t->reads) fail(t, "memory read by a back-invalidation");
    return;
  }
  if (t->reads > 1) fail(t, "memory read %d, one at most is due", t->reads);
  switch (t->read_rule) {
    case READ_NONE:
      if (t->reads) fail(t, "memory read that is not due");
      break;
    case READ_IF_NO_DATA:
      if (t->reads) settle_targets(t);
      if (t->reads && (t->data_answers || t->forwarded))
        fail(t, "memory read although %s", t->forwarded ? "the owner forwarded" : "snoop data came");
      else if (t->reads && (t->answered_at_read & t->targets) != t->targets)
        fail(t, "memory read issued before the answers of agents 0x%08x",
             t->targets & ~t->answered_at_read);
      break;
    default:
      break;
  }
}

/* All predicted snoops sent and answered before the home completes. */
static void check_answers_in(trk_t *t, const char *what) {
  settle_targets(t);
  uint32_t missing = t->targets & ~t->snooped;
  uint32_t waiting = t->snooped & ~t->answered;
  if (missing) fail(t, "%s sent without the %s to agents 0x%08x", what, snoop_name[t->snoop_op & 7], missing);
  else if (waiting) fail(t, "%s sent before the answers of agents 0x%08x", what, waiting);
}

/* RELEASE */
static void queue_check(check_queue_t *queue, home_line_t *record, long long delay) {
  if (queue->count == CHECK_QUEUE) {
    home.filter_skips++;
    return;
  }
  check_t *c = &queue->slot[(queue->head + queue->count++) % CHECK_QUEUE];
  c->record = record;
  c->generation = record->generation;
  c->recheck = record->recheck;
  c->due = home.cycle + delay;
}

static void schedule_filter_check(home_line_t *record) {
  record->recheck = 0;
  queue_check(&home.checks, record, FILTER_CHECK_DELAY);
}

static void release(trk_t *t, int forced, const char *when) {
  home_line_t *record = get_line(t->line);
  entry_t expected = final_entry(t);
  if (t->line_lost) {
    entry_t gone = {LHN_FS_INVALID, 0, 0, 0};
    expected = gone;
  }

  if (forced) {
    char what[256] = "";
    int used = 0;
    if ((due_targets(t) & ~t->snooped) && (t->bound || t->back_inval))
      used += snprintf(what + used, sizeof(what) - used, " snoops to 0x%08x", due_targets(t) & ~t->snooped);
    if (t->snooped & ~t->answered)
      used += snprintf(what + used, sizeof(what) - used, " answers from 0x%08x", t->snooped & ~t->answered);
    if (!t->bound && !t->back_inval) used += snprintf(what + used, sizeof(what) - used, " a response naming the request");
    if (t->response == EXPECT_DATA && !t->forwarded && t->data_flits < 2)
      used += snprintf(what + used, sizeof(what) - used, " CompData");
    if ((t->response == EXPECT_COMP_M || t->response == EXPECT_COMP_I || t->response == EXPECT_GO_WRITE) &&
        !t->response_seen)
      used += snprintf(what + used, sizeof(what) - used, " the response");
    if ((t->response == EXPECT_DATA || t->response == EXPECT_COMP_M) && !t->acked)
      used += snprintf(what + used, sizeof(what) - used, " CompAck");
    if (t->response == EXPECT_ATOMIC && !t->go_write)
      used += snprintf(what + used, sizeof(what) - used, " GoWrite");
    if ((t->response == EXPECT_GO_WRITE || t->response == EXPECT_ATOMIC) && !t->write_data)
      used += snprintf(what + used, sizeof(what) - used, " WriteData");
    if (t->response == EXPECT_ATOMIC && !t->response_seen)
      used += snprintf(what + used, sizeof(what) - used, " CompData");
    if (t->response == EXPECT_ATOMIC && !t->writes)
      used += snprintf(what + used, sizeof(what) - used, " a memory write");
    else
    if (write_allowed(t) && !t->writes) used += snprintf(what + used, sizeof(what) - used, " a memory write");
    else if (t->writes > t->write_acks) used += snprintf(what + used, sizeof(what) - used, " the B response");
    if (t->read_rule == READ_ALWAYS && !t->reads)
      used += snprintf(what + used, sizeof(what) - used, " a memory read");
    if (t->dma == DMA_READ && t->reads > t->read_data)
      used += snprintf(what + used, sizeof(what) - used, " the memory R data");
    fail(t, "not complete %s, still waiting for%s", when, what);
  }
  if (t->bound && t->read_rule == READ_IF_NO_DATA && !t->reads && !t->data_answers && !t->forwarded &&
      t->response == EXPECT_DATA)
    fail(t, "CompData without snoop data or a memory read");
  if (t->dma == DMA_READ && t->dirty_answers) cover(COV_DMA_READ_DIRTY);
  if (t->dma == DMA_PARTIAL && t->dirty_answers) cover(COV_DMA_PARTIAL_DIRTY);

  if (t->unknown) maint_resolved(t->line);
  /* DMA requests and atomics never allocate, so a miss of theirs wants no victim. */
  if ((t->dma || (t->bound && t->op == LHN_REQ_ATOMIC)) && record->victim_wanted && !record->wanted_done &&
      record->wanted_since >= t->start_cycle)
    record->victim_wanted = 0;
  if (t->back_inval && t->walk_agents && !forced && expected.fstate != LHN_FS_INVALID) cover(COV_REMOVAL_BACK_INVAL);
  record->first_pass = expected;
  if (t->bound && !t->back_inval) {
    entry_t planned = table_entry(t);
    if (!entries_equal(&planned, &expected)) cover(COV_CORRECTIVE);
    record->first_pass = planned;
  }
  store_entry(record, expected);
  record->entry_optional = t->entry_optional && expected.fstate != LHN_FS_INVALID;
  record->active = -1;
  schedule_filter_check(record);
  t->active = 0;
}

static void try_release(trk_t *t) {
  if (!t->active) return;
  if (!t->bound && !t->back_inval) return;
  if ((t->snooped & due_targets(t)) != due_targets(t) || t->answered != t->snooped) return;
  if (write_allowed(t) && t->write_acks < 1) return;
  if (t->writes > t->write_acks) return;
  if (t->dma == DMA_READ && (t->reads ? t->read_data < t->reads : !t->data_answers)) return;
  if (t->dma >= DMA_FULL && !t->write_acks) return;
  if (!t->back_inval && !t->dma) {
    switch (t->response) {
      case EXPECT_DATA:
        if (!(t->forwarded || t->data_flits >= 2) || !t->acked) return;
        break;
      case EXPECT_COMP_M:
        if (!t->response_seen || !t->acked) return;
        break;
      case EXPECT_GO_WRITE:
        if (!t->write_data) return;
        break;
      case EXPECT_COMP_I:
        if (!t->response_seen) return;
        break;
      case EXPECT_ATOMIC:
        if (!t->write_data || !t->writes) return;
        break;
      default:
        return;
    }
  }
  /* The line of an Atomic is released after the B response of its memory write, and the old value may still
   * wait for a DAT-out credit. Its CompData is then matched by agent and txn, because the tracker may serve
   * another transaction by the time it leaves. */
  if (t->response == EXPECT_ATOMIC && !t->response_seen) {
    request_t *r = &home.req[t->agent][t->txn];
    r->data_owed = 1;
    r->owed_htrk = (int)(t - home.trk);
    r->owed_idx = t->atomic_idx;
    r->line = t->line;
  }
  release(t, 0, NULL);
}

/* The entry without the agents that a removal walk snoops, as its pass writes it. */
static entry_t entry_without(const entry_t *e, uint32_t gone) {
  uint32_t left = holders_of(e) & ~gone;
  int owner = e->fstate == LHN_FS_OWNED && (left >> e->owner & 1) ? e->owner : NO_AGENT;
  int unique = e->fstate == LHN_FS_UNIQUE && (left >> e->owner & 1);
  return make_entry(left, unique ? e->owner : owner, unique, e->evicting);
}

/* A view that differed while the line looked idle must be the row the next transaction's first pass wrote. For a
 * back-invalidation that may be a removal walk, whose pass leaves the other holders. The walk covers the agents that
 * had drained when its round began, which may be some of those in removal. */
static void check_ahead(trk_t *t) {
  if (!t->ahead) return;
  entry_t planned = t->back_inval ? final_entry(t) : table_entry(t);
  entry_t seen = t->ahead_view;

  /* A victim keeps its flag until its back-invalidation writes the way, so a held view without it is wrong. */
  if (t->ahead_victim && holders_of(&seen) && !seen.evicting) {
    char text[64];
    char before[64];
    entry_text(&seen, text, sizeof(text));
    entry_text(&t->start, before, sizeof(before));
    fail(t, "filter entry was %s before the first message, and the victim entry %s lost its evicting flag", text,
         before);
    t->ahead = 0;
    return;
  }

  entry_t prior = t->ahead_prior;
  uint32_t gone = holders_of(&t->start) & ~holders_of(&seen);
  entry_t walked = entry_without(&t->start, gone);
  planned.evicting = 0;
  seen.evicting = 0;
  prior.evicting = 0;
  walked.evicting = 0;
  home.views_ahead++;
  if (t->back_inval && gone && !(gone & ~t->walk_agents) && entries_equal(&seen, &walked)) {
    t->ahead = 0;
    return;
  }
  if (!entries_equal(&seen, &planned) && !entries_equal(&seen, &prior)) {
    char expected[64];
    char text[64];
    char before[64];
    entry_text(&seen, text, sizeof(text));
    entry_text(&planned, expected, sizeof(expected));
    entry_text(&t->start, before, sizeof(before));
    fail(t, "filter entry was %s before the first message, %s left by the last transaction, %s by this one's "
         "first pass", text, before, expected);
  }
  t->ahead = 0;
}

static void take_view(trk_t *t, home_line_t *record) {
  t->ahead = record->recheck;
  t->ahead_victim = record->entry.evicting && !record->walk_mark && holders_of(&record->entry);
  t->ahead_view = record->view;
  t->ahead_prior = record->first_pass;
  record->recheck = 0;
}

/* VICTIM CHECKS */
static int open_request_on(uint64_t line, long long *earliest) {
  int open = 0;
  for (int a = 0; a < AGENTS; a++)
    for (int x = 0; x < TXNS; x++)
      if (home.req[a][x].open && home.req[a][x].line == line) {
        if (earliest && (!open || home.req[a][x].req_cycle < *earliest)) *earliest = home.req[a][x].req_cycle;
        open = 1;
      }
  return open;
}

/* Idle, with nothing waiting, since well before cycle since, so the model's entry is the filter's. A victim
 * is already marked active by its back-invalidation. */
static int settled_since(const home_line_t *r, long long since, int victim) {
  if ((r->active >= 0 && !victim) || r->touched >= since - VICTIM_SETTLE || r->recheck || r->walk_mark) return 0;
  if (r->dma_pending[0] || r->dma_pending[1] || r->dma_pending[2]) return 0;
  if (maint_state_error(r->line)) return 0;
  return !open_request_on(r->line, NULL);
}

/* A single sharer is an entry with exactly one presence bit, whatever its state: Shared by one agent, Unique,
 * or Owned with no other sharer. */
static int single_sharer(const entry_t *e) { return __builtin_popcount(holders_of(e)) == 1; }

static int several_sharers(const entry_t *e) { return __builtin_popcount(holders_of(e)) >= 2; }

/* Victim policy 0 (2 and 3 act as 0) prefers an entry with a single sharer. The ports do not show when the
 * read chose, so the check is made only where nothing could have changed in between: the policy was written
 * before the read's REQ flit, the victim and a single-sharer line of the set stayed settled, and no other
 * read of the set could have taken a way first. A read that has its own entry may still have the snoops of
 * its back-invalidation queued, so it counts as well. */
static void check_victim_policy(trk_t *t, home_line_t *victim, home_line_t *read, long long since) {
  int set = maint_set_of(t->line);
  const home_line_t *single = NULL;
  if (home.policy == 1 || home.policy_cycle >= since) return;
  if (maint_removing() || maint_quarantined_ways(set)) return;
  for (int i = 0; i < home.line_count; i++) {
    const home_line_t *r = home.lines[i];
    if (r == victim || r == read || maint_set_of(r->line) != set) continue;
    if (r->victim_wanted) return;
    if (!holders_of(&r->entry) && open_request_on(r->line, NULL)) return;
    if (!single && single_sharer(&r->entry) && !r->entry.evicting && settled_since(r, since, 0)) single = r;
  }
  if (!settled_since(victim, since, 1) || (!single && !single_sharer(&t->start))) return;
  home.policy_checks++;
  if (!single || !several_sharers(&t->start)) return;
  char text[64];
  entry_text(&t->start, text, sizeof(text));
  fail(t, "victim policy %d took line 0x%011llx (%s) for the read of line 0x%011llx, while line 0x%011llx had a "
       "single sharer (agent %d) from before the read's REQ flit at cycle %lld",
       home.policy, (unsigned long long)victim->line, text, (unsigned long long)read->line,
       (unsigned long long)single->line, __builtin_ctz(single->entry.presence), since);
}

/* A read issues its memory read once it has taken its victim, so a view of the victim line taken after that
 * read must show the evicting flag while the entry has holders. The read is known to be the one that took the
 * victim only when it is the only read of the set that wants one, no other request of the set is open on a line
 * without an entry, no DMA burst of the set waits, and no other back-invalidation of the set started lately. */
static void check_victim_flag(trk_t *t, home_line_t *victim, home_line_t *read, int set) {
  if (!read->victim_read) return;
  if (maint_quarantined_ways(set) || maint_state_error(victim->line)) return;
  for (int i = 0; i < home.line_count; i++) {
    const home_line_t *r = home.lines[i];
    if (r == victim || maint_set_of(r->line) != set) continue;
    if (r->dma_pending[0] || r->dma_pending[1] || r->dma_pending[2]) return;
    if (r == read) continue;
    if (r->victim_wanted) return;
    if (!holders_of(&r->entry) && open_request_on(r->line, NULL)) return;
    if (r->back_inval_start && home.cycle - r->back_inval_start <= VICTIM_LAG) return;
  }
  if (read->set_view >= read->victim_read) {
    home.flag_checks++;
    if (!read->set_marked)
      fail(t, "no way of set %d was evicting or held line 0x%011llx at cycle %lld, the memory read of the read "
           "whose victim line 0x%011llx is now back-invalidated", set, (unsigned long long)read->line,
           read->set_view, (unsigned long long)victim->line);
  }
  if (victim->last_view_cycle <= read->victim_read || !holders_of(&victim->last_view)) return;
  home.flag_checks++;
  if (victim->last_view.evicting) return;
  char text[64];
  entry_text(&victim->last_view, text, sizeof(text));
  fail(t, "victim line 0x%011llx showed %s without the evicting flag at cycle %lld, after the memory read of the "
       "read of line 0x%011llx that took it at cycle %lld",
       (unsigned long long)victim->line, text, victim->last_view_cycle, (unsigned long long)read->line,
       read->victim_read);
}

/* Outside a flush and a removal walk, a back-invalidation serves one read that found no entry in a full
 * set, and its victim is a held way. The ports do not show when the read chose it, so the set counts as
 * full when every way may have been in use at some point since the read's REQ flit. */
static void check_victim(trk_t *t, home_line_t *victim) {
  int set = maint_set_of(t->line);
  home_line_t *read = NULL;
  uint64_t open_lines[OPEN_LINES];
  int open_count = 0;
  int used = maint_quarantined_ways(set);

  if (flush_running()) return;
  if (t->unknown || (holders_of(&t->start) & maint_removing())) return;
  if (!holders_of(&t->start)) {
    char text[64];
    entry_text(&t->start, text, sizeof(text));
    fail(t, "victim entry is %s, and a free way or a tombstone is never a victim", text);
    return;
  }

  for (int i = 0; i < home.line_count; i++) {
    home_line_t *r = home.lines[i];
    if (r == victim || !r->victim_wanted || maint_set_of(r->line) != set) continue;
    if (r->wanted_done && home.cycle - r->wanted_done > VICTIM_LAG) {
      r->victim_wanted = 0;
      continue;
    }
    if (!read || r->wanted_since < read->wanted_since) read = r;
  }
  if (!read) {
    fail(t, "no read without an entry waits in set %d, so no victim is due", set);
    return;
  }
  check_victim_flag(t, victim, read, set);
  read->victim_wanted = 0;
  home.victims_checked++;
  {
    long long since = read->wanted_since;
    open_request_on(read->line, &since);
    if (since > read->wanted_since) since = read->wanted_since;
    check_victim_policy(t, victim, read, since);
  }

  /* Ways that may have been in use since the read's REQ flit */
  for (int a = 0; a < AGENTS; a++)
    for (int x = 0; x < TXNS; x++)
      if (home.req[a][x].open && open_count < OPEN_LINES && maint_set_of(home.req[a][x].line) == set)
        open_lines[open_count++] = home.req[a][x].line;
  for (int i = 0; i < home.line_count; i++) {
    const home_line_t *r = home.lines[i];
    if (maint_set_of(r->line) != set) continue;
    int busy = occupied(&r->entry) || r->active >= 0 || (r->freed && r->freed >= read->wanted_since) ||
               r->dma_pending[0] || r->dma_pending[1] || r->dma_pending[2];
    for (int k = 0; k < open_count && !busy; k++) busy = open_lines[k] == r->line;
    used += busy;
  }
  if (used < WAYS)
    fail(t, "set %d had at most %d of %d ways in use since the REQ flit of the read of line 0x%011llx at cycle %lld, "
         "and a victim is taken only when no way is free", set, used, WAYS, (unsigned long long)read->line,
         read->wanted_since);
}

/* TRANSACTION START */
static trk_t *tracker(int htrk) {
  if (htrk < 0 || htrk >= home.num_trackers) {
    fail(NULL, "tracker number %d", htrk);
    return NULL;
  }
  return &home.trk[htrk];
}

static void dma_resolve(trk_t *t);
static void dma_check_strobes(trk_t *t);

/* The transaction of tracker h on a line, started by its first home message. */
static trk_t *touch(int htrk, uint64_t line, const char *what) {
  trk_t *t = tracker(htrk);
  if (!t) return NULL;
  line &= (1ULL << 42) - 1;
  if (t->active && t->line == line) return t;
  if (t->active) dma_resolve(t);
  if (t->active && walk_complete(t)) release(t, 0, NULL);
  if (t->active) {
    fail(t, "tracker sends %s for line 0x%011llx before it released", what, (unsigned long long)line);
    release(t, 1, "when its tracker was reused");
  }

  home_line_t *record = get_line(line);
  if (record->active >= 0) dma_resolve(&home.trk[record->active]);
  if (record->active >= 0 && walk_complete(&home.trk[record->active])) release(&home.trk[record->active], 0, NULL);
  if (record->active >= 0) {
    trk_t *old = &home.trk[record->active];
    char text[128];
    describe(old, text, sizeof(text));
    fail(NULL, "tracker %d sends %s for line 0x%011llx while tracker %d (%s) is active there", htrk, what,
         (unsigned long long)line, record->active, text);
    release(old, 1, "when the next transaction started");
  }

  memset(t, 0, sizeof(*t));
  t->active = 1;
  t->fresh = 1;
  t->line = line;
  t->agent = NO_AGENT;
  t->answer_owner = NO_AGENT;
  t->moesi = home.moesi;
  t->direct = home.direct;
  t->mode_alt = home.cycle - home.mode_cycle <= MODE_WINDOW && home.mode_cycle > 0;
  t->start_cycle = home.cycle;
  t->start = record->entry;
  t->back_inval = htrk >= home.num_trackers - RESERVED_TRACKERS;
  record->removal_held = maint_removing() ? record->removal_held | (holders_of(&record->entry) & maint_removing()) : 0;
  record->active = htrk;
  record->generation++;
  take_view(t, record);
  if (record->entry.fstate == LHN_FS_INVALID && record->entry.evicting) record->evicting_open = 1;

  if (!t->back_inval) t->unknown = maint_unknown(line, t->start.fstate != LHN_FS_INVALID || t->start.evicting);
  if (t->back_inval) {
    t->walk_agents = holders_of(&t->start) & maint_removing();
    t->targets = holders_of(&t->start);
    t->snoop_op = LHN_SNP_UNIQUE;
    /* A back-invalidation of a line whose state word is bad can only snoop U. */
    if (maint_state_error(line)) {
      t->unknown = 1;
      t->walk_agents = 0;
      t->targets = maint_everyone_at(t->start_cycle) | maint_everyone_edge(t->start_cycle);
      t->fixed = 0;
      t->u_open = 1;
    }
    t->response = EXPECT_NONE;
    cover(COV_BACK_INVAL_SNOOP);
    if (!t->start.evicting) cover(COV_VICTIM_MARKED);
    check_victim(t, record);
    record->back_inval_start = home.cycle;
    /* The snoop pass writes the reading transaction's entry into the way. */
    entry_t gone = {LHN_FS_INVALID, 0, 0, 0};
    record->entry = gone;
    check_ahead(t);
  }
  record->touched = home.cycle;
  return t;
}

static void bind(trk_t *t, int agent, int txn, const char *what) {
  if (t->back_inval) {
    fail(t, "%s to agent %d txn %d from a back-invalidation tracker", what, agent, txn);
    return;
  }
  if (t->dma) {
    fail(t, "%s to agent %d txn %d from a tracker that serves a DMA request", what, agent, txn);
    return;
  }
  if (t->bound) {
    if (t->agent != agent || t->txn != txn)
      fail(t, "%s to agent %d txn %d, another request", what, agent, txn);
    return;
  }
  request_t *r = &home.req[agent][txn];
  if (!r->open) {
    fail(t, "%s to agent %d txn %d, which has no request", what, agent, txn);
    return;
  }
  if (r->line != t->line) {
    fail(t, "%s to agent %d txn %d, whose request is for line 0x%011llx", what, agent, txn,
         (unsigned long long)r->line);
    return;
  }
  t->bound = 1;
  t->agent = agent;
  t->txn = txn;
  t->op = r->op;
  t->atomic_legal = lhn_atomic_legal(r->atomic_op, r->atomic_size, r->offset);
  t->atomic_idx = r->offset >> 5 & 1;
  r->open = 0;
  predict(t);
  cover(t->row);
  /* The early snoops go first, because they tell a transaction decided in the old modes. */
  for (int i = 0; i < t->early_count; i++) check_snoop(t, &t->early[i]);
  check_ahead(t);
  check_read(t);
  check_write(t);
  dma_check_strobes(t);
}

/* DMA REQUESTS */
static void dma_predict(trk_t *t) {
  const entry_t *e = &t->start;
  uint32_t holders = holders_of(e);
  t->response = EXPECT_NONE;
  t->keep_dirty = 0;
  t->targets = 0;
  t->u_open = 0;
  t->snoop_op = -1;
  t->read_rule = READ_NONE;
  if (t->unknown) {
    t->targets = maint_everyone() | maint_everyone_edge(t->start_cycle);
    t->fixed = 0;
    t->u_open = 1;
    t->snoop_op = t->dma == DMA_FULL ? LHN_SNP_INVALIDATE : LHN_SNP_UNIQUE;
    t->read_rule = t->dma == DMA_READ ? READ_IF_NO_DATA : READ_NONE;
    t->row = t->dma == DMA_READ ? COV_UNKNOWN_DMA_READ : COV_UNKNOWN_DMA_WRITE;
    return;
  }
  switch (t->dma) {
    case DMA_READ:
      if (e->fstate == LHN_FS_UNIQUE || e->fstate == LHN_FS_OWNED) {
        t->targets = 1u << e->owner;
        t->snoop_op = LHN_SNP_DATA;
        t->read_rule = READ_IF_NO_DATA;
        t->row = COV_DMA_READ_OWNER;
      } else {
        t->read_rule = READ_ALWAYS;
        t->row = COV_DMA_READ_MEMORY;
      }
      break;
    case DMA_FULL:
      t->targets = holders;
      t->snoop_op = LHN_SNP_INVALIDATE;
      t->row = holders ? COV_DMA_FULL_HOLDERS : COV_DMA_FULL_MISS;
      break;
    default:
      t->targets = holders;
      t->snoop_op = LHN_SNP_UNIQUE;
      t->row = holders ? COV_DMA_PARTIAL_HOLDERS : COV_DMA_PARTIAL_MISS;
      break;
  }
  if (t->dma != DMA_READ && e->evicting) cover(COV_DMA_WRITE_EVICTING);
}

/* Under unknown presence a DMA read and a partial write both open with SnpUnique to U. A
 * memory read or a write without dirty data tells them apart. With dirty data they behave
 * alike, so the partial write is taken and the read is kept as the other one's stand-in. */
static int unknown_pick(trk_t *t) {
  home_line_t *record = get_line(t->line);
  int kind;
  if (t->reads)
    kind = DMA_READ;
  else if ((t->writes || t->strobes_seen) && !t->dirty_answers)
    kind = DMA_PARTIAL;
  else if (t->dirty_answers && record->dma_pending[0] && record->dma_pending[2]) {
    record->dma_unknown_either++;
    kind = DMA_PARTIAL;
  } else
    kind = record->dma_pending[2] || !record->dma_pending[0] ? DMA_PARTIAL : DMA_READ;
  return kind;
}

static void dma_bind(trk_t *t, int kind) {
  home_line_t *record = get_line(t->line);
  t->dma_maybe = DMA_NONE;
  if (kind == DMA_READ_OR_PARTIAL) kind = unknown_pick(t);
  /* A dirty transaction taken as a partial write may have been the read, or the other way. */
  if ((kind == DMA_READ || kind == DMA_PARTIAL) && record->dma_pending[kind - 1] <= 0 && record->dma_unknown_either &&
      record->dma_pending[kind == DMA_READ ? 2 : 0] > 0) {
    record->dma_unknown_either--;
    record->dma_pending[kind - 1]++;
    record->dma_pending[kind == DMA_READ ? 2 : 0]--;
  }
  if (record->dma_pending[kind - 1] <= 0) {
    fail(t, "messages of a %s, and none is waiting on the line", dma_name[kind & 3]);
    return;
  }
  record->dma_pending[kind - 1]--;
  if (!record->dma_pending[2]) record->dma_either = 0;
  if (!record->dma_pending[0] && !record->dma_pending[2]) record->dma_unknown_either = 0;
  t->bound = 1;
  t->dma = kind;
  dma_predict(t);
  cover(t->row);
  check_ahead(t);
  for (int i = 0; i < t->early_count; i++) check_snoop(t, &t->early[i]);
  check_read(t);
  check_write(t);
  dma_check_strobes(t);
}

/* An agent request whose first home message could be this one. */
static int agent_may_start(uint64_t line, int first, int unknown) {
  for (int a = 0; a < AGENTS; a++) {
    for (int x = 0; x < TXNS; x++) {
      const request_t *r = &home.req[a][x];
      if (!r->open || r->line != line) continue;
      /* under unknown presence every agent request opens with SnpUnique to U */
      if (unknown && first == LHN_SNP_UNIQUE) return 1;
      if (first == FIRST_MEM_READ && r->op != LHN_REQ_WRITE_BACK && r->op != LHN_REQ_EVICT) return 1;
      if (first == LHN_SNP_UNIQUE &&
          (r->op == LHN_REQ_READ_UNIQUE || r->op == LHN_REQ_UPGRADE || r->op == LHN_REQ_ATOMIC))
        return 1;
      if (first == LHN_SNP_INVALIDATE && r->op == LHN_REQ_UPGRADE) return 1;
    }
  }
  return 0;
}

/* The first message of a transaction names no requester. SnpData and a memory write
 * before any snoop come only from DMA requests. For the others, a waiting agent request
 * on the line may explain them too, and the choice waits for a message that names the
 * agent or for the line or tracker to be taken by another transaction. */
static void dma_first(trk_t *t, int first) {
  int kind = DMA_NONE;
  if (!t->fresh) return;
  t->fresh = 0;
  if (t->bound || t->back_inval) return;
  home_line_t *record = get_line(t->line);
  switch (first) {
    case LHN_SNP_DATA:
    case FIRST_MEM_READ:
      kind = record->dma_pending[0] || (record->dma_unknown_either && record->dma_pending[2]) ? DMA_READ : DMA_NONE;
      break;
    case LHN_SNP_INVALIDATE:
      /* Without holders the two writes look alike, so a full-line write taken
       * earlier may have been the partial one. */
      if (!record->dma_pending[1] && record->dma_pending[2] && record->dma_either) {
        record->dma_either--;
        record->dma_pending[1]++;
        record->dma_pending[2]--;
      }
      kind = record->dma_pending[1] ? DMA_FULL : DMA_NONE;
      break;
    case LHN_SNP_UNIQUE:
      if (t->unknown && (record->dma_pending[0] || record->dma_pending[2]))
        kind = (record->dma_pending[0] && record->dma_pending[2]) || record->dma_unknown_either ? DMA_READ_OR_PARTIAL
               : record->dma_pending[0]                                                      ? DMA_READ
                                                                                             : DMA_PARTIAL;
      else
        kind = record->dma_pending[2] || (record->dma_unknown_either && record->dma_pending[0]) ? DMA_PARTIAL : DMA_NONE;
      break;
    case FIRST_MEM_WRITE:
      kind = record->dma_pending[1] ? DMA_FULL
             : record->dma_pending[2] || (record->dma_unknown_either && record->dma_pending[0]) ? DMA_PARTIAL
                                                                                               : DMA_NONE;
      if (kind == DMA_FULL && record->dma_pending[2] && !holders_of(&t->start)) record->dma_either++;
      break;
    default:
      return;
  }
  if (first == LHN_SNP_DATA && kind == DMA_NONE) {
    fail(t, "SnpData with no DMA read waiting on the line");
    return;
  }
  if (first == FIRST_MEM_WRITE && kind == DMA_NONE) {
    fail(t, "memory write as the first message, with no DMA write waiting on the line");
    return;
  }
  if (kind == DMA_NONE) return;
  if ((first == LHN_SNP_DATA || first == FIRST_MEM_WRITE || !agent_may_start(t->line, first, t->unknown)) &&
      kind != DMA_READ_OR_PARTIAL)
    dma_bind(t, kind);
  else
    t->dma_maybe = kind;
}

/* An open transaction that no agent message claimed is taken as the DMA request. */
static void dma_resolve(trk_t *t) {
  if (!t->active || t->bound || t->back_inval || !t->dma_maybe) return;
  dma_bind(t, t->dma_maybe);
  try_release(t);
}

/* A memory read of this tracker may be a DMA request's, and proves no agent admission. It is
 * asked right after the read reached the model, which may already have released a DMA read. */
int lhn_home_tracker_dma(int htrk) {
  if (htrk < 0 || htrk >= TRACKERS) return 0;
  const trk_t *t = &home.trk[htrk];
  return t->dma != DMA_NONE || (t->active && t->dma_maybe != DMA_NONE);
}

void lhn_home_dma(int kind, long long line) {
  if (kind < DMA_READ || kind > DMA_PARTIAL) return;
  get_line((uint64_t)line & ((1ULL << 42) - 1))->dma_pending[kind - 1]++;
}

/* A request ends at a home message that no snoop or memory job of its own precedes. */
static trk_t *start_request(int htrk, int agent, int txn, const char *what) {
  if (agent < 0 || agent >= AGENTS || txn < 0 || txn >= TXNS) {
    fail(NULL, "%s to agent %d txn %d", what, agent, txn);
    return NULL;
  }
  trk_t *t = tracker(htrk);
  if (t && t->active && t->bound && t->agent == agent && t->txn == txn) return t;
  request_t *r = &home.req[agent][txn];
  if (!r->open) {
    fail(NULL, "%s to agent %d txn %d, which has no request waiting", what, agent, txn);
    return NULL;
  }
  t = touch(htrk, r->line, what);
  if (t) bind(t, agent, txn, what);
  return t;
}

/* SETUP */
void lhn_home_configure(int num_agents, int filter_sets) {
  home.num_agents = num_agents;
  home.filter_sets = filter_sets;
  maint_configure(num_agents, filter_sets);
}

void lhn_home_trackers(int num_trackers) {
  if (num_trackers <= RESERVED_TRACKERS || num_trackers > TRACKERS) {
    fail(NULL, "%d trackers configured, the model takes %d to %d", num_trackers, RESERVED_TRACKERS + 1, TRACKERS);
    return;
  }
  home.num_trackers = num_trackers;
}

void lhn_home_reset(void) {
  for (int i = 0; i < home.line_count; i++) free(home.lines[i]);
  free(home.lines);
  free(home.table);
  home.lines = NULL;
  home.table = NULL;
  home.line_count = 0;
  home.line_cap = 0;
  home.table_cap = 0;
  memset(home.trk, 0, sizeof(home.trk));
  memset(home.req, 0, sizeof(home.req));
  home.moesi = 0;
  home.direct = 0;
  home.prev_moesi = 0;
  home.prev_direct = 0;
  home.mode_cycle = 0;
  home.policy = 0;
  home.policy_cycle = -1;
  home.flush_cycle = -1;
  home.installed = -1;
  /* Queued checks point at the line records just freed. */
  memset(&home.checks, 0, sizeof(home.checks));
  memset(&home.rechecks, 0, sizeof(home.rechecks));
  home.set_view_count = 0;
  maint_reset();
}

void lhn_home_cycle(long long cycle) {
  home.cycle = cycle;
  maint_cycle(cycle);
  for (int h = home.num_trackers - RESERVED_TRACKERS; h < home.num_trackers; h++)
    if (walk_complete(&home.trk[h]) && cycle - home.trk[h].last_answer > WALK_QUIET) release(&home.trk[h], 0, NULL);
}

void lhn_home_mode(int moesi, int direct_transfer) {
  int pending = 0;
  for (int a = 0; a < AGENTS && !pending; a++)
    for (int x = 0; x < TXNS && !pending; x++) pending = home.req[a][x].open;

  /* Requests open at the write may have been decided in the old modes. */
  if (pending && ((moesi != 0) != home.moesi || (direct_transfer != 0) != home.direct)) {
    home.prev_moesi = home.moesi;
    home.prev_direct = home.direct;
    home.mode_cycle = home.cycle;
  }
  home.moesi = moesi != 0;
  home.direct = direct_transfer != 0;
}

void lhn_home_policy(int policy) {
  policy &= 3;
  if ((policy == 1) != (home.policy == 1)) home.policy_cycle = home.cycle;
  home.policy = policy;
}

/* The ports do not show when a flush ends, so every write of 1 restarts the window. A flush started by an earlier
 * write ends within the window of that write, and a write during a flush, which the slice ignores, only widens it. */
void lhn_home_flush(void) { home.flush_cycle = home.cycle; }

/* REQUESTS */
void lhn_home_request(int agent, int txn, int op, long long line) {
  if (agent < 0 || agent >= AGENTS || txn < 0 || txn >= TXNS) return;
  request_t *r = &home.req[agent][txn];
  if (r->data_owed)
    fail(NULL, "agent %d txn %d %s line 0x%011llx while its Atomic on line 0x%011llx still waits for CompData", agent,
         txn, op_name[op & 7], (unsigned long long)line, (unsigned long long)r->line);
  r->data_owed = 0;
  r->open = 1;
  r->op = op;
  r->line = (uint64_t)line & ((1ULL << 42) - 1);
  r->atomic_op = 0;
  r->atomic_size = 0;
  r->offset = 0;
  r->req_cycle = home.cycle;
  maint_request(agent, txn, op);
  if (op == LHN_REQ_READ_SHARED || op == LHN_REQ_READ_UNIQUE || op == LHN_REQ_UPGRADE) {
    home_line_t *record = get_line(r->line);
    if (!holders_of(&record->entry) && record->active < 0) want_victim(record, home.cycle);
  }
}

void lhn_home_atomic(int agent, int txn, int atomic_op, int size_log2, int offset) {
  if (agent < 0 || agent >= AGENTS || txn < 0 || txn >= TXNS) return;
  request_t *r = &home.req[agent][txn];
  r->atomic_op = atomic_op;
  r->atomic_size = size_log2;
  r->offset = offset & 63;
}

/* SNOOPS */
void lhn_home_snoop(int htrk, int tgt, int op, long long line, int keep_dirty, int fwd_agent, int fwd_txn);
void lhn_home_answer(int src, int htrk, int kind, int state, int dirty, int fwded);

/* A transaction never snoops an agent twice or reads memory twice, so a tracker that does so
 * on the same line has been reused, and a DMA request that waited for its choice was served. */
static void dma_reused(int htrk, uint64_t line, int again) {
  trk_t *t = tracker(htrk);
  if (!t || !t->active || t->line != (line & ((1ULL << 42) - 1)) || !again) return;
  /* A DMA read that starts with its memory read sends no snoop, so snoops seen after that
   * read, with their answers when these carried no data, open the tracker's next transaction. */
  snoop_seen_t moved[AGENTS];
  uint32_t answered = 0;
  uint8_t states[AGENTS];
  int count = 0;
  if (!t->bound && !t->back_inval && !t->unknown && t->dma_maybe == DMA_READ && !t->data_answers &&
      !t->forwarded) {
    count = t->early_count;
    memcpy(moved, t->early, sizeof(moved[0]) * count);
    answered = t->answered;
    memcpy(states, t->answer_state, sizeof(states));
    t->early_count = 0;
    t->snooped = 0;
    t->answered = 0;
  }
  dma_resolve(t);
  for (int i = 0; i < count; i++)
    lhn_home_snoop(htrk, moved[i].tgt, moved[i].op, (long long)line, moved[i].keep_dirty, moved[i].fwd_agent,
                   moved[i].fwd_txn);
  for (int a = 0; a < AGENTS; a++)
    if (answered >> a & 1) lhn_home_answer(a, htrk, LHN_ANSWER_RESP, states[a], 0, 0);
}

void lhn_home_snoop(int htrk, int tgt, int op, long long line, int keep_dirty, int fwd_agent, int fwd_txn) {
  /* An agent request that reads memory never sends SnpInvalidate, so after a memory read that
   * a DMA read may own, SnpInvalidate opens the tracker's next transaction. */
  if (htrk >= 0 && htrk < TRACKERS) {
    const trk_t *old = &home.trk[htrk];
    int invalidate_after_read = op == LHN_SNP_INVALIDATE && old->active && !old->bound && old->reads &&
                                old->dma_maybe == DMA_READ;
    dma_reused(htrk, (uint64_t)line, ((old->snooped >> (tgt & 31)) & 1) || invalidate_after_read);
  }
  trk_t *t = touch(htrk, (uint64_t)line, snoop_name[op & 7]);
  if (!t) return;
  snoop_seen_t s = {tgt, op, keep_dirty, fwd_agent, fwd_txn};
  uint32_t bit = 1u << (tgt & 31);

  if (t->snooped & bit) fail(t, "second snoop to agent %d", tgt);
  if (maint_is_out(tgt)) fail(t, "%s to agent %d, which is out", snoop_name[op & 7], tgt);
  t->snooped |= bit;
  dma_first(t, op);

  for (int x = 0; x < TXNS; x++) {
    request_t *r = &home.req[tgt & 31][x];
    if (!r->open || r->line != t->line) continue;
    if (r->op == LHN_REQ_WRITE_BACK) cover(COV_CROSS_WRITEBACK);
    if (r->op == LHN_REQ_EVICT) cover(COV_CROSS_EVICT);
  }

  if (op == LHN_SNP_SHARED_FWD || op == LHN_SNP_UNIQUE_FWD) {
    if (fwd_agent >= 0 && fwd_agent < AGENTS && fwd_txn >= 0 && fwd_txn < TXNS) bind(t, fwd_agent, fwd_txn, snoop_name[op & 7]);
  }
  if (t->bound || t->back_inval)
    check_snoop(t, &s);
  else if (t->early_count < AGENTS) {
    t->early[t->early_count++] = s;
  }
}

/* Answers: kind 0 SnpResp, 1 SnpRespFwded, 2 SnpRespData (both flits in). */
void lhn_home_answer(int src, int htrk, int kind, int state, int dirty, int fwded) {
  trk_t *t = tracker(htrk);
  if (!t) return;
  uint32_t bit = 1u << (src & 31);
  if (!t->active || !(t->snooped & bit) || (t->answered & bit)) {
    fail(t->active ? t : NULL, "answer from agent %d to tracker %d, which has no snoop waiting", src, htrk);
    return;
  }
  t->answered |= bit;
  t->last_answer = home.cycle;
  t->answer_state[src & 31] = (uint8_t)state;
  if (state == LHN_ST_O) t->answer_owner = src;
  if (kind == LHN_ANSWER_DATA) {
    t->data_answers++;
    if (dirty) t->dirty_answers++;
  }
  if (kind == LHN_ANSWER_FWDED || (kind == LHN_ANSWER_DATA && fwded)) {
    t->forwarded = 1;
    cover(COV_FORWARDED);
  }
  if (t->back_inval && dirty) cover(COV_BACK_INVAL_DIRTY);
  if (t->bound || t->back_inval) {
    check_read(t);
    try_release(t);
  }
}

/* HOME RESPONSES */
/* An unclaimed transaction that a WriteBack or Evict may have started: one under unknown
 * presence, which snoops and never reads memory. */
static int may_be_eviction(const trk_t *t) {
  return !t->bound && !t->back_inval && t->unknown && !t->reads;
}

void lhn_home_response(int tgt, int txn, int htrk, int op, int state) {
  switch (op) {
    case LHN_RSP_COMP:
    case LHN_RSP_GO_WRITE:
    case LHN_RSP_COMP_ERR:
      break;
    case LHN_RSP_RETRY:
      /* A retried request never reached the pipeline. Its resend opens it again. */
      if (tgt >= 0 && tgt < AGENTS && txn >= 0 && txn < TXNS) home.req[tgt][txn].open = 0;
      cover(COV_RETRY);
      return;
    case LHN_RSP_CREDIT_GRANT:
      cover(COV_CREDIT_GRANT);
      return;
    default:
      fail(NULL, "response opcode %d to agent %d txn %d is not modelled", op, tgt, txn);
      return;
  }
  if (tgt < 0 || tgt >= AGENTS || txn < 0 || txn >= TXNS) return;
  request_t *r = &home.req[tgt][txn];
  trk_t *bound = tracker(htrk);
  if (bound && bound->active && bound->bound && bound->agent == tgt && bound->txn == txn) r = NULL;
  if (r && !r->open) {
    fail(NULL, "%s to agent %d txn %d, which has no request waiting", response_name[op], tgt, txn);
    return;
  }

  /* A request refused during a removal takes no tracker and may pass an active transaction on its line. */
  if (r && op == LHN_RSP_COMP_ERR && maint_refusal(tgt, txn, r->op) != MAINT_SERVE) {
    if (htrk != 0) fail(NULL, "CompErr to agent %d txn %d names tracker %d, zero due", tgt, txn, htrk);
    if (state != LHN_ST_I) fail(NULL, "CompErr to agent %d txn %d carries state %s", tgt, txn, state_name[state & 7]);
    cover(COV_REMOVAL_COMP_ERR);
    r->open = 0;
    return;
  }
  if (r && op == LHN_RSP_COMP_ERR && (r->op == LHN_REQ_WRITE_BACK || r->op == LHN_REQ_EVICT)) {
    fail(NULL, "CompErr to agent %d txn %d %s line 0x%011llx, which is served during a removal too", tgt, txn,
         op_name[r->op & 7], (unsigned long long)r->line);
    r->open = 0;
    return;
  }

  /* Under unknown presence a WriteBack or Evict snoops first, so its Comp(I) ends that transaction.
   * A Comp from another tracker is a stale one served after it, and the open transaction was a DMA read's. */
  if (r && r->open && op == LHN_RSP_COMP && r->op != LHN_REQ_UPGRADE) {
    home_line_t *record = find_line(r->line);
    if (record && record->active >= 0 && record->active == htrk && may_be_eviction(&home.trk[record->active])) {
      htrk = record->active;
      r = NULL;
    }
  }

  /* Comp(I) names no tracker the agent uses, so it is taken as a transaction of its own. */
  trk_t instant;
  trk_t *t;
  if (r && (op == LHN_RSP_COMP_ERR || (op == LHN_RSP_COMP && r->op != LHN_REQ_UPGRADE))) {
    home_line_t *record = get_line(r->line);
    if (record->active >= 0) dma_resolve(&home.trk[record->active]);
    if (record->active >= 0 && walk_complete(&home.trk[record->active])) release(&home.trk[record->active], 0, NULL);
    if (record->active >= 0) {
      trk_t *old = &home.trk[record->active];
      char text[128];
      describe(old, text, sizeof(text));
      fail(NULL, "Comp to agent %d txn %d %s line 0x%011llx while tracker %d (%s) is active there", tgt, txn,
           op_name[r->op & 7], (unsigned long long)r->line, record->active, text);
      release(old, 1, "when the next transaction started");
    }
    memset(&instant, 0, sizeof(instant));
    t = &instant;
    t->line = r->line;
    t->start = record->entry;
    record->generation++;
    if (record->entry.fstate == LHN_FS_INVALID && record->entry.evicting) record->evicting_open = 1;
    t->moesi = home.moesi;
    t->direct = home.direct;
    t->answer_owner = NO_AGENT;
    t->bound = 1;
    t->agent = tgt;
    t->txn = txn;
    t->op = r->op;
    t->atomic_legal = lhn_atomic_legal(r->atomic_op, r->atomic_size, r->offset);
    t->active = 1;
    t->unknown = maint_unknown(t->line, t->start.fstate != LHN_FS_INVALID || t->start.evicting);
    take_view(t, record);
    predict(t);
    cover(t->row);
    check_ahead(t);
  } else {
    t = start_request(htrk, tgt, txn, response_name[op]);
    if (!t || !t->bound) return;
  }

  if (op == LHN_RSP_COMP_ERR) {
    if (t->response != EXPECT_COMP_ERR)
      fail(t, "CompErr, %s due", t->response == EXPECT_ATOMIC ? "GoWrite for a legal Atomic" : "another response");
    if (htrk != 0) fail(t, "CompErr names tracker %d, zero due", htrk);
  } else if (t->response == EXPECT_COMP_ERR) {
    fail(t, "%s, CompErr due%s", response_name[op],
         t->row == COV_REMOVAL_COMP_ERR ? " because the agent is being removed" : " for an illegal Atomic");
  } else if (op == LHN_RSP_GO_WRITE && t->response == EXPECT_ATOMIC) {
    check_answers_in(t, "GoWrite");
    if (!t->data_answers && !t->reads) fail(t, "GoWrite before the line came from a snoop or a memory read");
    if (t->go_write) fail(t, "second GoWrite");
    t->go_write = 1;
    return;
  } else if (op == LHN_RSP_GO_WRITE) {
    if (t->response != EXPECT_GO_WRITE)
      fail(t, "GoWrite, %s due", t->response == EXPECT_COMP_I ? "Comp(I) as a stale WriteBack" : "another response");
  } else if (t->response == EXPECT_COMP_M) {
    if (state != LHN_ST_M) fail(t, "Comp(%s), Comp(M) due", state_name[state & 7]);
    check_answers_in(t, "Comp(M)");
  } else if (t->response == EXPECT_COMP_I) {
    if (state != LHN_ST_I) fail(t, "Comp(%s), Comp(I) due", state_name[state & 7]);
  } else {
    fail(t, "Comp(%s), %s due", state_name[state & 7],
         t->response == EXPECT_DATA ? "CompData"
         : (t->response == EXPECT_GO_WRITE || t->response == EXPECT_ATOMIC) ? "GoWrite"
                                                                             : "nothing");
  }
  if (t->response_seen) fail(t, "second response");
  t->response_seen = 1;
  t->granted = state;

  if (t == &instant) {
    home_line_t *record = get_line(t->line);
    store_entry(record, table_entry(t));
    record->first_pass = record->entry;
    schedule_filter_check(record);
    r->open = 0;
  } else {
    try_release(t);
  }
}

/* CompData flits from the home. */
void lhn_home_installed(int tgt, int txn, int installed) {
  home.installed = installed;
  home.installed_agent = tgt;
  home.installed_txn = txn;
}

void lhn_home_data(int tgt, int txn, int htrk, int state, int idx) {
  int installed = home.installed_agent == tgt && home.installed_txn == txn ? home.installed : -1;
  home.installed = -1;
  if (tgt >= 0 && tgt < AGENTS && txn >= 0 && txn < TXNS && home.req[tgt][txn].data_owed) {
    request_t *r = &home.req[tgt][txn];
    char text[96];
    snprintf(text, sizeof(text), "Atomic of agent %d txn %d line 0x%011llx", tgt, txn, (unsigned long long)r->line);
    r->data_owed = 0;
    home.late_atomic_data++;
    if (htrk != r->owed_htrk) fail(NULL, "%s: CompData names tracker %d, the Atomic had tracker %d", text, htrk, r->owed_htrk);
    if (state != LHN_ST_I) fail(NULL, "%s: CompData(%s), CompData(I) due", text, state_name[state & 7]);
    if (idx != r->owed_idx) fail(NULL, "%s: CompData flit idx %d, idx %d due (addr[5])", text, idx, r->owed_idx);
    return;
  }
  trk_t *t = start_request(htrk, tgt, txn, "CompData");
  if (!t || !t->bound) return;

  if (t->response == EXPECT_ATOMIC) {
    if (!t->write_data) fail(t, "CompData(%s) before the operand WriteData", state_name[state & 7]);
    if (state != LHN_ST_I) fail(t, "CompData(%s), CompData(I) due", state_name[state & 7]);
    if (idx != t->atomic_idx) fail(t, "CompData flit idx %d, idx %d due (addr[5])", idx, t->atomic_idx);
    if (t->response_seen) fail(t, "second CompData flit, one is due");
    t->response_seen = 1;
    t->granted = state;
    t->data_flits++;
    try_release(t);
    return;
  }

  if (idx == 0) {
    if (t->response != EXPECT_DATA) {
      fail(t, "CompData(%s), %s due", state_name[state & 7],
           t->response == EXPECT_COMP_M ? "Comp(M)" : t->response == EXPECT_GO_WRITE ? "GoWrite" : "Comp(I)");
    } else {
      int due;
      if (t->op == LHN_REQ_READ_SHARED)
        due = t->grant_shared ? LHN_ST_S : LHN_ST_E;
      else
        due = t->dirty_answers ? LHN_ST_M : LHN_ST_E;
      if (state != due) fail(t, "CompData(%s), CompData(%s) due", state_name[state & 7], state_name[due]);
      if (t->forwarded) fail(t, "CompData from the home after the owner forwarded");
      check_answers_in(t, "CompData");
      /* A read that took a victim sends CompData only after its own entry is in the filter. */
      if (installed >= 0) home.entries_at_data++;
      if (installed == 0 && !t->unknown && !t->entry_optional && !t->line_lost && !maint_state_error(t->line) &&
          !maint_quarantined_ways(maint_set_of(t->line)))
        fail(t, "CompData(%s) while the filter holds no entry of the line with agent %d", state_name[state & 7],
             t->agent);
      if (t->read_rule == READ_ALWAYS && !t->reads) fail(t, "CompData before its memory read");
    }
    if (t->response_seen) fail(t, "second CompData");
    t->response_seen = 1;
    t->granted = state;
  }
  t->data_flits++;
  try_release(t);
}

/* AGENT MESSAGES TO THE HOME */
void lhn_home_comp_ack(int src, int htrk) {
  trk_t *t = tracker(htrk);
  if (!t) return;
  if (!t->active || !t->bound || t->agent != src) {
    fail(t->active ? t : NULL, "CompAck from agent %d to tracker %d, which waits for none from it", src, htrk);
    return;
  }
  if (t->response != EXPECT_DATA && t->response != EXPECT_COMP_M) fail(t, "CompAck after a response that takes none");
  if (t->acked) fail(t, "second CompAck");
  t->acked = 1;
  try_release(t);
}

void lhn_home_write_data(int src, int htrk, int cancel, int idx) {
  trk_t *t = tracker(htrk);
  if (!t) return;
  int sent = t->response == EXPECT_ATOMIC ? t->go_write : t->response == EXPECT_GO_WRITE && t->response_seen;
  if (!t->active || !t->bound || t->agent != src || !sent) {
    fail(t->active ? t : NULL, "WriteData from agent %d to tracker %d, which sent it no GoWrite", src, htrk);
    return;
  }
  if (t->write_data) fail(t, "second WriteData");
  t->write_data = 1;
  /* The operand is one flit in the half that holds the target, and is never cancelled. */
  if (t->response == EXPECT_ATOMIC && idx != t->atomic_idx)
    fail(t, "operand WriteData flit idx %d, idx %d due (addr[5])", idx, t->atomic_idx);
  if (t->response == EXPECT_ATOMIC && cancel) fail(t, "operand WriteData with cancel set");
  t->cancelled = t->response == EXPECT_GO_WRITE && cancel != 0;
  if (t->cancelled) cover(COV_WRITE_CANCEL);
  check_write(t);
  try_release(t);
}

/* MEMORY PORT */
void lhn_home_mem_read(int id, long long line) {
  if (id >= 0 && id < TRACKERS) dma_reused(id, (uint64_t)line, home.trk[id].reads != 0);
  trk_t *t = touch(id, (uint64_t)line, "a memory read");
  if (!t) return;
  /* A read that found the entry gone after its REQ flit may need a victim too. */
  if (!t->reads && !t->back_inval && !holders_of(&t->start)) want_victim(get_line(t->line), home.cycle);
  dma_first(t, FIRST_MEM_READ);
  {
    home_line_t *record = get_line(t->line);
    if (!t->reads && !t->back_inval && !holders_of(&t->start) && !t->dma && t->dma_maybe == DMA_NONE &&
        record->victim_wanted && !record->victim_read) {
      record->victim_read = home.cycle;
      if (home.set_view_count < CHECK_QUEUE) home.set_views[home.set_view_count++] = record->line;
    }
  }
  if (t->dma_maybe == DMA_READ_OR_PARTIAL) t->dma_maybe = DMA_READ;
  if (!t->reads) t->answered_at_read = t->answered;
  t->reads++;
  if (t->bound || t->back_inval) check_read(t);
  if (t->dma) try_release(t);
}

void lhn_home_mem_write(int id, long long line) {
  trk_t *t = tracker(id);
  if (!t) return;
  line = (long long)((uint64_t)line & ((1ULL << 42) - 1));
  /* Neither a DMA read nor an agent read writes memory without dirty data, so such a write on the line of a
   * read still waiting for its choice comes from the tracker's next transaction, and the read was the DMA one.
   * The snoops seen after that read belong to the next transaction too (a DMA partial write that got the
   * tracker of a DMA read of its line, after the read's last R beat). */
  if (t->active && t->line == (uint64_t)line && !t->bound && !t->back_inval && !t->unknown &&
      t->dma_maybe == DMA_READ && t->reads && !t->dirty_answers)
    dma_reused(id, (uint64_t)line, 1);
  if (!t->active || t->line != (uint64_t)line) {
    home_line_t *record = get_line((uint64_t)line);
    if (!record->dma_pending[1] && !record->dma_pending[2]) {
      fail(NULL, "memory write by tracker %d for line 0x%011llx, which has no transaction there", id,
           (unsigned long long)line);
      return;
    }
    t = touch(id, (uint64_t)line, "a memory write");
    if (!t) return;
    dma_first(t, FIRST_MEM_WRITE);
  }
  /* Agent reads and upgrades never write memory, so a write settles a waiting choice. Under
   * unknown presence a read with dirty data and an eviction write memory too. */
  if (!t->bound && t->dma_maybe == DMA_READ_OR_PARTIAL && !t->dirty_answers) t->dma_maybe = DMA_PARTIAL;
  if (!t->bound && t->dma_maybe && !(t->unknown && agent_may_start(t->line, LHN_SNP_UNIQUE, 1))) {
    t->answered_at_write = t->answered;
    dma_bind(t, t->dma_maybe);
  }
  if (!t->writes) t->answered_at_write = t->answered;
  t->writes++;
  if (t->bound || t->back_inval) check_write(t);
}

/* The last R beat of a memory read is in the data buffer. */
void lhn_home_mem_data(int id) {
  trk_t *t = tracker(id);
  if (!t || !t->active || !t->reads) return;
  t->read_data++;
  try_release(t);
}

/* Strobes of a memory write: all ones, except a DMA partial write without dirty data, which
 * carries its own. A word that the DMA wrote whole carries no poison. */
static void dma_check_strobes(trk_t *t) {
  uint64_t own = ~0ULL;
  int known = 1;
  if (!t->strobes_seen || t->strobes_checked || !(t->bound || t->back_inval)) return;
  t->strobes_checked = 1;
  if (t->dma == DMA_FULL && t->strobes != ~0ULL && !holders_of(&t->start)) {
    /* the full-line write taken without holders was the partial one */
    home_line_t *record = get_line(t->line);
    if (record->dma_pending[2] > 0) {
      record->dma_pending[2]--;
      record->dma_pending[1]++;
      if (record->dma_either) record->dma_either--;
      t->dma = DMA_PARTIAL;
    }
  }
  if (t->dma == DMA_PARTIAL && !t->dirty_answers) {
    own = t->strobes;
    if (t->strobes == ~0ULL || !lhn_dma_strobes_take(t->line, t->strobes))
      fail(t, "memory write with strobes 0x%016llx, which no partial write waiting on the line carries",
           (unsigned long long)t->strobes);
    else
      cover(COV_DMA_OWN_STROBES);
  } else {
    if (t->strobes != ~0ULL)
      fail(t, "memory write with strobes 0x%016llx, a full-line write is due%s", (unsigned long long)t->strobes,
           t->dirty_answers ? " because dirty data came" : "");
    if (t->dma == DMA_PARTIAL) {
      known = lhn_dma_strobes_only(t->line, &own);
      lhn_dma_strobes_merged(t->line);
    } else if (t->dma != DMA_FULL)
      known = 0;
  }
  if (!known) return;
  for (int w = 0; w < 8; w++)
    if ((own >> (8 * w) & 0xFF) == 0xFF && (t->write_poison >> w & 1))
      fail(t, "memory write poisons word %d, which the DMA wrote whole", w);
}

void lhn_home_mem_strobes(int id, long long strb, int poison) {
  trk_t *t = tracker(id);
  if (!t) return;
  if (!t->active || !t->writes || t->strobes_seen) {
    fail(t->active ? t : NULL, "last W beat of ID %d, which has no memory write waiting for data", id);
    return;
  }
  t->strobes_seen = 1;
  t->strobes = (uint64_t)strb;
  t->write_poison = (uint8_t)poison;
  dma_check_strobes(t);
}

void lhn_home_mem_b(int id) {
  trk_t *t = tracker(id);
  if (!t || !t->active) return;
  t->write_acks++;
  try_release(t);
}

/* FILTER VIEW */
static int pop_due(check_queue_t *queue, int all, home_line_t **record) {
  while (queue->count) {
    check_t *c = &queue->slot[queue->head];
    if (!all && c->due > home.cycle) return 0;
    queue->head = (queue->head + 1) % CHECK_QUEUE;
    queue->count--;
    if (c->generation != c->record->generation || c->record->active >= 0) {
      home.filter_skips++;
      continue;
    }
    *record = c->record;
    return 1;
  }
  return 0;
}

/* Next idle line whose view is due, or 0. With all set, every queued line is due. */
int lhn_home_check_due(long long *line, int all) {
  home_line_t *record;
  home.draining = all;
  if (pop_due(&home.rechecks, all, &record) || pop_due(&home.checks, all, &record)) {
    *line = (long long)record->line;
    return 1;
  }
  return 0;
}

/* A read that takes a victim issues its memory read once P6 has marked the victim, so at that read some way of
 * the set is evicting or already holds the read's line. The victim line itself is often active then, and its
 * back-invalidation installs the read's entry as soon as it becomes active, so the set is viewed instead. At the
 * memory read the request may still be an Atomic, which takes no victim, so the view is judged only when a
 * back-invalidation is matched to the read (check_victim_flag). */
int lhn_home_set_view_due(long long *line) {
  if (!home.set_view_count) return 0;
  *line = (long long)home.set_views[--home.set_view_count];
  return 1;
}

void lhn_home_set_view(long long line, int marked) {
  int set = maint_set_of((uint64_t)line);
  if (flush_running() || maint_quarantined_ways(set)) return;
  for (int i = 0; i < home.line_count; i++)
    if (maint_set_of(home.lines[i]->line) == set && maint_state_error(home.lines[i]->line)) return;
  home_line_t *record = get_line((uint64_t)line);
  record->set_view = home.cycle;
  record->set_marked = marked;
}

/* Compare the view of one idle line with the model's entry. found is 0 when no way holds the line. */
void lhn_home_filter(long long line, int found, int evicting, int fstate, int owner, long long presence) {
  home_line_t *record = get_line((uint64_t)line);
  entry_t seen = {LHN_FS_INVALID, 0, 0, 0};
  if (record->active >= 0 || maint_state_error(record->line)) {
    home.filter_skips++;
    return;
  }
  if (found) {
    seen.fstate = fstate;
    seen.owner = owner;
    seen.presence = (uint32_t)presence;
    seen.evicting = evicting;
  }
  home.filter_checks++;
  record->last_view = seen;
  record->last_view_cycle = home.cycle;

  /* The victim choice is left to the policy, so a flag set by another line's read is learned here. A
   * transaction that started on a tombstone may have found the way handed over or not. */
  if (record->evicting_open) {
    record->entry.evicting = seen.evicting;
    record->evicting_open = 0;
  }
  /* A removal walk marks only entries that hold an agent in removal, so a flag on a line that no such agent held
   * since its removal began is a victim's. A flush may mark any held entry. */
  if (seen.evicting && !record->entry.evicting) {
    record->entry.evicting = 1;
    record->walk_mark = flush_running() ||
                        ((record->removal_held | holders_of(&record->entry) | holders_of(&seen)) & maint_removing());
    cover(COV_VICTIM_MARKED);
  }

  /* A walk marks its way evicting as a read marks a victim, and its back-invalidation rewrites the entry without
   * the mark. When an earlier transaction already took the walked agents' copies it sends no snoop, so the flag
   * goes without a message. */
  if (found && !seen.evicting && record->entry.evicting && record->walk_mark && seen.fstate != LHN_FS_INVALID) {
    entry_t unmarked = record->entry;
    unmarked.evicting = 0;
    if (entries_equal(&seen, &unmarked)) {
      record->entry.evicting = 0;
      record->walk_mark = 0;
    }
  }
  if (seen.evicting && seen.fstate == LHN_FS_INVALID) cover(COV_TOMBSTONE);

  /* A tombstone's way may already have been handed over. */
  if (!found && record->entry.fstate == LHN_FS_INVALID && record->entry.evicting) {
    record->entry.evicting = 0;
    return;
  }
  if (entries_equal(&seen, &record->entry)) {
    record->recheck = 0;
    record->entry_optional = 0;
    return;
  }
  if (!found && record->entry_optional) {
    entry_t gone = {LHN_FS_INVALID, 0, 0, 0};
    store_entry(record, gone);
    record->entry_optional = 0;
    record->recheck = 0;
    return;
  }

  /* A new pass writes the row before its first message leaves, which can take long under link-credit and
   * read backpressure, and a corrective pass may land after the last message the ports show. A differing
   * view is read again until it matches, the line becomes active, or the test ends. */
  if (!home.draining) {
    record->recheck = 1;
    record->view = seen;
    queue_check(&home.rechecks, record, FILTER_RECHECK_DELAY);
    return;
  }
  char expected[64];
  char text[64];
  entry_text(&record->entry, expected, sizeof(expected));
  entry_text(&seen, text, sizeof(text));
  fail(NULL, "filter entry of idle line 0x%011llx is %s, %s due%s", (unsigned long long)line, text, expected,
       entries_equal(&seen, &record->first_pass) ? " (the corrective pass never came)" : "");
  record->recheck = 0;
  store_entry(record, seen);
}

/* RESULTS */
int lhn_home_final_check(void) {
  int start = home.errors;
  for (int h = 0; h < TRACKERS; h++) dma_resolve(&home.trk[h]);
  for (int h = 0; h < TRACKERS; h++) {
    trk_t *t = &home.trk[h];
    if (walk_complete(t)) release(t, 0, NULL);
    if (t->active) release(t, 1, "at the end of the test");
  }
  for (int i = 0; i < home.line_count; i++)
    for (int k = 0; k < 3; k++)
      if (home.lines[i]->dma_pending[k])
        fail(NULL, "%d %s of line 0x%011llx never served", home.lines[i]->dma_pending[k], dma_name[k + 1],
             (unsigned long long)home.lines[i]->line);
  for (int a = 0; a < AGENTS; a++)
    for (int x = 0; x < TXNS; x++)
    {
      if (home.req[a][x].open)
        fail(NULL, "agent %d txn %d %s line 0x%011llx never served", a, x, op_name[home.req[a][x].op & 7],
             (unsigned long long)home.req[a][x].line);
      if (home.req[a][x].data_owed)
        fail(NULL, "agent %d txn %d Atomic line 0x%011llx never got its CompData", a, x,
             (unsigned long long)home.req[a][x].line);
    }
  printf("LHN-HOME final check: %lld filter entries compared, %lld checks skipped on active lines, %lld differing "
         "views matched the next transaction's first pass, %lld victims checked, %lld of them against a single "
         "sharer, %lld CompData checked against the filter, %d errors\n",
         home.filter_checks, home.filter_skips, home.views_ahead, home.victims_checked, home.policy_checks,
         home.entries_at_data,
         home.errors - start);
  printf("LHN-HOME atomics: %lld CompData flits after the release of their line\n", home.late_atomic_data);
  printf("LHN-HOME victim flags: %lld views of a victim's set or held victim line after its read's memory read checked\n",
         home.flag_checks);
  fflush(stdout);
  return home.errors - start;
}

void lhn_home_cover_report(void) {
  int hit = 0;
  for (int i = 0; i < COV_COUNT; i++) hit += home.cover[i] != 0;
  printf("LHN-HOME cover: %d of %d points hit\n", hit, COV_COUNT);
  for (int i = 0; i < COV_COUNT; i++)
    printf("LHN-HOME cover %-44s %s %lld\n", cover_name[i], home.cover[i] ? "hit " : "miss", home.cover[i]);
  fflush(stdout);
}

int lhn_home_errors(void) { return home.errors; }

long long lhn_home_policy_checks(void) { return home.policy_checks; }

long long lhn_home_flag_checks(void) { return home.flag_checks; }

/* FOR THE MAINTENANCE PART */
/* Every request that reached the home must have had its last response before the agent is out, a WriteBack or
 * Evict that a tracker still serves included. */
int home_agent_busy(int agent) {
  for (int x = 0; x < TXNS; x++) {
    if (!home.req[agent][x].open) continue;
    fail(NULL, "agent %d txn %d %s line 0x%011llx still open", agent, x, op_name[home.req[agent][x].op & 7],
         (unsigned long long)home.req[agent][x].line);
    return 1;
  }
  return 0;
}

void home_forget_entry(uint64_t line) {
  entry_t gone = {LHN_FS_INVALID, 0, 0, 0};
  home_line_t *record = get_line(line);
  if (record->active >= 0) home.trk[record->active].line_lost = 1;
  store_entry(record, gone);
  record->first_pass = gone;
  record->recheck = 0;
}

void home_error(const char *format, ...) {
  char text[400];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  fail(NULL, "%s", text);
}

/* A read in flight when its set gets a quarantined way may end without an entry, because its new pass for a
 * way follows unknown presence. */
void home_quarantine_in_flight(int set) {
  for (int h = 0; h < TRACKERS; h++) {
    trk_t *t = &home.trk[h];
    if (t->active && !t->back_inval && maint_set_of(t->line) == set) t->entry_optional = 1;
  }
}
