#include <stdio.h>
#include <string.h>

#include "lhn_atomic_ref.h"
#include "lhn_model.h"

static int failures;
static int cases;
static long long now;

/* HELPERS */
static void start(int moesi) {
  lhn_model_reset();
  lhn_model_configure(4, moesi, 0, 4096);
  now = 0;
}

static void tick(void) { lhn_model_cycle(++now); }

static void value_of(unsigned seed, uint32_t *words) {
  for (int i = 0; i < LHN_MODEL_LINE_WORDS; i++) words[i] = seed * 0x01000193u + (unsigned)i * 0x9E3779B9u;
}

static void latest(long long line, uint32_t *words) { lhn_model_latest(line, words); }

/* Request, fill with the latest value and report the state. */
static void read_line(int agent, long long line, int op, int granted) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  latest(line, words);
  tick();
  lhn_model_agent_request(agent, line, op);
  tick();
  lhn_model_agent_fill(agent, line, words, granted);
  lhn_model_agent_state(agent, line, granted);
}

static void store(int agent, long long line, unsigned seed) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  value_of(seed, words);
  tick();
  lhn_model_agent_store(agent, line, words);
}

static void load_latest(int agent, long long line) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  latest(line, words);
  tick();
  lhn_model_agent_load(agent, line, words);
}

static void write_home(long long line) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  latest(line, words);
  tick();
  lhn_model_mem_write(line, words, -1);
}

static void expect(const char *name, int expected) {
  int seen = lhn_model_errors();
  cases++;
  if (seen == expected) {
    printf("PASS %-44s errors %d\n", name, seen);
  } else {
    printf("FAIL %-44s errors %d, expected %d\n", name, seen, expected);
    failures++;
  }
}

/* LEGAL SEQUENCES */
static void legal_mesi(void) {
  long long line = 0x123456789ALL;
  start(0);
  read_line(0, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  load_latest(0, line);
  lhn_model_agent_state(0, line, LHN_ST_M);
  store(0, line, 1);
  load_latest(0, line);

  tick();
  lhn_model_agent_request(1, line, LHN_REQ_READ_SHARED);
  lhn_model_agent_state(0, line, LHN_ST_S);
  write_home(line);
  uint32_t words[LHN_MODEL_LINE_WORDS];
  latest(line, words);
  lhn_model_agent_fill(1, line, words, LHN_ST_S);
  lhn_model_agent_state(1, line, LHN_ST_S);
  load_latest(1, line);
  load_latest(0, line);

  tick();
  lhn_model_agent_request(2, line, LHN_REQ_READ_UNIQUE);
  lhn_model_agent_state(0, line, LHN_ST_I);
  lhn_model_agent_state(1, line, LHN_ST_I);
  lhn_model_agent_fill(2, line, words, LHN_ST_E);
  lhn_model_agent_state(2, line, LHN_ST_M);
  store(2, line, 2);

  tick();
  lhn_model_agent_request(2, line, LHN_REQ_WRITE_BACK);
  write_home(line);
  lhn_model_agent_state(2, line, LHN_ST_I);
  lhn_model_final_check();
  expect("legal MESI read, share, own, write back", 0);
}

static void legal_moesi_upgrade(void) {
  long long line = 0x42;
  start(1);
  read_line(0, line, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  store(0, line, 3);

  tick();
  lhn_model_agent_request(1, line, LHN_REQ_READ_SHARED);
  lhn_model_agent_state(0, line, LHN_ST_O);
  uint32_t words[LHN_MODEL_LINE_WORDS];
  latest(line, words);
  lhn_model_agent_fill(1, line, words, LHN_ST_S);
  lhn_model_agent_state(1, line, LHN_ST_S);
  load_latest(0, line);
  load_latest(1, line);

  tick();
  lhn_model_agent_request(1, line, LHN_REQ_UPGRADE);
  lhn_model_agent_state(0, line, LHN_ST_I);
  lhn_model_agent_comp(1, line, LHN_ST_M);
  lhn_model_agent_state(1, line, LHN_ST_M);
  store(1, line, 4);
  load_latest(1, line);
  lhn_model_final_check();
  expect("legal MOESI owned share, then upgrade", 0);
}

/* Agent 1's Upgrade loses its copy to agent 0's Upgrade and gets CompData. */
static void legal_crossed_upgrades(void) {
  long long line = 0x777;
  start(0);
  read_line(0, line, LHN_REQ_READ_SHARED, LHN_ST_S);
  read_line(1, line, LHN_REQ_READ_SHARED, LHN_ST_S);

  tick();
  lhn_model_agent_request(0, line, LHN_REQ_UPGRADE);
  lhn_model_agent_request(1, line, LHN_REQ_UPGRADE);
  lhn_model_agent_state(1, line, LHN_ST_I);
  lhn_model_agent_comp(0, line, LHN_ST_M);
  lhn_model_agent_state(0, line, LHN_ST_M);
  store(0, line, 5);

  tick();
  lhn_model_agent_state(0, line, LHN_ST_I);
  uint32_t words[LHN_MODEL_LINE_WORDS];
  latest(line, words);
  lhn_model_agent_fill(1, line, words, LHN_ST_M);
  lhn_model_agent_state(1, line, LHN_ST_M);
  store(1, line, 6);
  lhn_model_final_check();
  expect("legal crossed upgrades", 0);
}

/* A full-line DMA write reaches memory before the sharer's invalidation. */
static void legal_dma(void) {
  long long line = 0x9000;
  uint32_t words[LHN_MODEL_LINE_WORDS];
  uint32_t old[LHN_MODEL_LINE_WORDS];
  start(0);
  read_line(0, line, LHN_REQ_READ_SHARED, LHN_ST_S);
  latest(line, old);

  value_of(7, words);
  tick();
  lhn_model_dma_write(line, words, -1);
  tick();
  lhn_model_mem_write(line, words, -1);
  load_latest(0, line);
  tick();
  lhn_model_agent_state(0, line, LHN_ST_I);
  tick();
  lhn_model_dma_read(line, words, -1, now);

  /* Partial write merged over a dirty owner */
  long long dirty_line = 0x9001;
  read_line(1, dirty_line, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  store(1, dirty_line, 8);
  uint32_t part[LHN_MODEL_LINE_WORDS];
  uint32_t merged[LHN_MODEL_LINE_WORDS];
  value_of(9, part);
  latest(dirty_line, merged);
  memcpy(merged, part, 8);
  tick();
  lhn_model_dma_write(dirty_line, part, 0xff);
  lhn_model_agent_state(1, dirty_line, LHN_ST_I);
  tick();
  lhn_model_mem_write(dirty_line, merged, -1);
  tick();
  lhn_model_dma_read(dirty_line, merged, -1, now - 1);
  lhn_model_final_check();
  expect("legal DMA writes", 0);
}

/* ILLEGAL SEQUENCES */
static void store_from_e(void) {
  start(0);
  read_line(0, 1, LHN_REQ_READ_SHARED, LHN_ST_E);
  store(0, 1, 1);
  expect("store from E", 1);
}

static void comp_with_sharer(void) {
  start(0);
  read_line(0, 2, LHN_REQ_READ_SHARED, LHN_ST_S);
  read_line(1, 2, LHN_REQ_READ_SHARED, LHN_ST_S);
  tick();
  lhn_model_agent_request(0, 2, LHN_REQ_UPGRADE);
  lhn_model_agent_comp(0, 2, LHN_ST_M);
  expect("Comp(M) while another agent holds S", 1);
  lhn_model_agent_state(0, 2, LHN_ST_M);
  expect("M while another agent holds S", 2);
  store(0, 2, 1);
  expect("store while another agent holds S", 3);
}

static void two_owners(void) {
  start(1);
  read_line(0, 3, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  tick();
  lhn_model_agent_request(1, 3, LHN_REQ_READ_UNIQUE);
  lhn_model_agent_state(0, 3, LHN_ST_O);
  uint32_t words[LHN_MODEL_LINE_WORDS];
  latest(3, words);
  lhn_model_agent_fill(1, 3, words, LHN_ST_M);
  expect("M granted while another agent holds O", 1);
  lhn_model_agent_state(1, 3, LHN_ST_M);
  expect("O and M together", 2);
}

static void stale_load(void) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  start(0);
  read_line(0, 4, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  lhn_model_initial(4, words);
  store(0, 4, 1);
  tick();
  lhn_model_agent_load(0, 4, words);
  expect("load returns the old value", 1);
}

static void load_from_invalid(void) {
  start(0);
  load_latest(2, 5);
  expect("load from an agent in I", 1);
}

static void stale_fill(void) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  start(0);
  read_line(0, 6, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  store(0, 6, 1);
  tick();
  lhn_model_agent_request(1, 6, LHN_REQ_READ_SHARED);
  lhn_model_agent_state(0, 6, LHN_ST_S);
  write_home(6);
  lhn_model_initial(6, words);
  lhn_model_agent_fill(1, 6, words, LHN_ST_S);
  expect("CompData with the old value", 1);
}

static void exclusive_over_sharer(void) {
  start(0);
  read_line(0, 7, LHN_REQ_READ_SHARED, LHN_ST_S);
  uint32_t words[LHN_MODEL_LINE_WORDS];
  latest(7, words);
  tick();
  lhn_model_agent_request(1, 7, LHN_REQ_READ_SHARED);
  lhn_model_agent_fill(1, 7, words, LHN_ST_E);
  expect("E granted while another agent holds S", 1);
}

static void shared_for_read_unique(void) {
  start(0);
  read_line(0, 8, LHN_REQ_READ_UNIQUE, LHN_ST_S);
  expect("ReadUnique granted S", 1);
}

static void exclusive_over_stale_memory(void) {
  start(0);
  read_line(0, 9, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  store(0, 9, 1);
  tick();
  lhn_model_agent_state(0, 9, LHN_ST_I);
  read_line(1, 9, LHN_REQ_READ_SHARED, LHN_ST_E);
  expect("E granted before dirty data reached memory", 1);
}

static void stale_memory_write(void) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  start(0);
  read_line(0, 10, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  store(0, 10, 1);
  value_of(1, words);
  store(0, 10, 2);
  tick();
  lhn_model_mem_write(10, words, -1);
  expect("memory write with an older store", 1);
}

static void stale_memory_at_end(void) {
  start(0);
  read_line(0, 11, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  store(0, 11, 1);
  tick();
  lhn_model_agent_state(0, 11, LHN_ST_I);
  lhn_model_final_check();
  expect("dirty data lost at quiescence", 1);
}

static void upgrade_after_invalidation(void) {
  start(0);
  read_line(0, 12, LHN_REQ_READ_SHARED, LHN_ST_S);
  tick();
  lhn_model_agent_request(0, 12, LHN_REQ_UPGRADE);
  lhn_model_agent_state(0, 12, LHN_ST_I);
  lhn_model_agent_comp(0, 12, LHN_ST_M);
  expect("Comp(M) to an agent whose copy was invalidated", 1);
}

static void raise_without_grant(void) {
  start(0);
  tick();
  lhn_model_agent_state(3, 13, LHN_ST_S);
  expect("I to S without a grant", 1);
}

static void fill_without_request(void) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  start(0);
  tick();
  lhn_model_agent_request(0, 0x99, LHN_REQ_READ_SHARED);
  latest(14, words);
  tick();
  lhn_model_agent_fill(1, 14, words, LHN_ST_S);
  expect("CompData with no request", 1);
}

/* Agents that report no requests: fills and upgrades are checked by state only. */
static void legal_without_requests(void) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  start(0);
  latest(22, words);
  tick();
  lhn_model_agent_fill(0, 22, words, LHN_ST_S);
  lhn_model_agent_state(0, 22, LHN_ST_S);
  lhn_model_agent_fill(1, 22, words, LHN_ST_S);
  lhn_model_agent_state(1, 22, LHN_ST_S);
  tick();
  lhn_model_agent_state(1, 22, LHN_ST_I);
  lhn_model_agent_state(0, 22, LHN_ST_M);
  store(0, 22, 1);
  lhn_model_final_check();
  expect("legal sequence without request reports", 0);
}

static void owned_fill_without_requests(void) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  start(1);
  latest(23, words);
  tick();
  lhn_model_agent_fill(0, 23, words, LHN_ST_O);
  expect("CompData(O) without request reports", 1);
}

static void invalid_to_m_without_requests(void) {
  start(0);
  tick();
  lhn_model_agent_state(0, 24, LHN_ST_M);
  expect("I to M without a fill, no request reports", 1);
}

static void dma_never_written(void) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  start(0);
  value_of(3, words);
  tick();
  lhn_model_dma_write(15, words, -1);
  lhn_model_final_check();
  expect("DMA write never reaches memory", 1);
}

static void dma_read_stale(void) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  start(0);
  read_line(0, 16, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  store(0, 16, 1);
  lhn_model_initial(16, words);
  tick();
  lhn_model_dma_read(16, words, -1, now);
  expect("DMA read older than its issue", 1);
}

static void owned_in_mesi(void) {
  start(0);
  read_line(0, 17, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  tick();
  lhn_model_agent_state(0, 17, LHN_ST_O);
  expect("O state in MESI mode", 1);
}

static void second_request(void) {
  start(0);
  tick();
  lhn_model_agent_request(0, 18, LHN_REQ_READ_SHARED);
  lhn_model_agent_request(0, 18, LHN_REQ_READ_UNIQUE);
  expect("second request on a line", 1);
}

static void upgrade_granted_e(void) {
  start(0);
  read_line(0, 19, LHN_REQ_READ_SHARED, LHN_ST_S);
  tick();
  lhn_model_agent_request(0, 19, LHN_REQ_UPGRADE);
  lhn_model_agent_comp(0, 19, LHN_ST_E);
  expect("Upgrade granted E", 1);
}

static void dirty_to_clean(void) {
  start(0);
  read_line(0, 20, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  tick();
  lhn_model_agent_state(0, 20, LHN_ST_E);
  expect("M to E", 1);
}

static void never_answered(void) {
  start(0);
  tick();
  lhn_model_agent_request(2, 21, LHN_REQ_READ_UNIQUE);
  lhn_model_final_check();
  expect("request never answered", 1);
}

/* HOME MODEL */
static void home_start(int moesi, int direct) {
  start(moesi);
  lhn_home_reset();
  lhn_home_mode(moesi, direct);
}

static void port(void) { lhn_home_cycle(++now); }

/* Both CompData flits and the CompAck. */
static void comp_data(int agent, int txn, int htrk, int state) {
  port();
  lhn_home_data(agent, txn, htrk, state, 0);
  lhn_home_data(agent, txn, htrk, state, 1);
  port();
  lhn_home_comp_ack(agent, htrk);
}

/* ReadShared or ReadUnique served from memory without snoops. */
static void home_read_miss(int agent, int txn, int htrk, long long line, int op, int state) {
  port();
  lhn_home_request(agent, txn, op, line);
  port();
  lhn_home_mem_read(htrk, line);
  comp_data(agent, txn, htrk, state);
}

/* Show the model a view of the line's entry at its next due check, or at once when drain is set. */
static void show(long long line, int drain, int found, int fstate, int owner, long long presence) {
  long long due;
  for (int i = 0; i < 500 && !drain; i++) port();
  while (lhn_home_check_due(&due, drain))
    if (due == line) lhn_home_filter(line, found, 0, fstate, owner, presence);
}

/* Idle the line past the check delay, then drain its checks with the same view. */
static void view(long long line, int found, int fstate, int owner, long long presence) {
  show(line, 0, found, fstate, owner, presence);
  show(line, 1, found, fstate, owner, presence);
}

static void home_legal_reads(void) {
  long long line = 0x5000;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  view(line, 1, LHN_FS_UNIQUE, 0, 0x1);

  /* MESI: the E owner answers S without data, the reader gets S from memory */
  port();
  lhn_home_request(1, 2, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 2, 4, LHN_ST_S);
  view(line, 1, LHN_FS_SHARED, 0, 0x3);

  /* ReadUnique on Shared: SnpUnique to both sharers, memory read with the snoops */
  port();
  lhn_home_request(2, 7, LHN_REQ_READ_UNIQUE, line);
  port();
  lhn_home_snoop(9, 0, LHN_SNP_UNIQUE, line, 0, 0, 0);
  lhn_home_mem_read(9, line);
  port();
  lhn_home_snoop(9, 1, LHN_SNP_UNIQUE, line, 0, 0, 0);
  port();
  lhn_home_answer(1, 9, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  lhn_home_answer(0, 9, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  comp_data(2, 7, 9, LHN_ST_E);
  view(line, 1, LHN_FS_UNIQUE, 2, 0x4);
  lhn_home_final_check();
  expect("home: miss, MESI share, ReadUnique on Shared", 0);
}

static void home_legal_owner(void) {
  long long line = 0x5100;
  home_start(1, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);

  /* MOESI: a dirty owner keeps the line in O and hands a clean copy */
  port();
  lhn_home_request(1, 5, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(6, 0, LHN_SNP_SHARED, line, 1, 0, 0);
  port();
  lhn_home_answer(0, 6, LHN_ANSWER_DATA, LHN_ST_O, 0, 0);
  comp_data(1, 5, 6, LHN_ST_S);
  view(line, 1, LHN_FS_OWNED, 0, 0x3);

  /* Upgrade from the sharer: the owner is only invalidated */
  port();
  lhn_home_request(1, 6, LHN_REQ_UPGRADE, line);
  port();
  lhn_home_snoop(8, 0, LHN_SNP_INVALIDATE, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 8, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  port();
  lhn_home_response(1, 6, 8, LHN_RSP_COMP, LHN_ST_M);
  port();
  lhn_home_comp_ack(1, 8);
  view(line, 1, LHN_FS_UNIQUE, 1, 0x2);

  /* WriteBack of the new owner */
  port();
  lhn_home_request(1, 9, LHN_REQ_WRITE_BACK, line);
  port();
  lhn_home_response(1, 9, 10, LHN_RSP_GO_WRITE, LHN_ST_I);
  port();
  lhn_home_write_data(1, 10, 0, 1);
  port();
  lhn_home_mem_write(10, line);
  port();
  lhn_home_mem_b(10);
  view(line, 0, 0, 0, 0);
  lhn_home_final_check();
  expect("home: MOESI owner, Upgrade under Owned, WriteBack", 0);
}

/* The owner's WriteBack waits behind a ReadShared, which takes the dirty data. */
static void home_legal_crossing(void) {
  long long line = 0x5200;
  home_start(0, 1);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  port();
  lhn_home_request(1, 4, LHN_REQ_READ_SHARED, line);
  lhn_home_request(0, 2, LHN_REQ_WRITE_BACK, line);
  port();
  lhn_home_snoop(5, 0, LHN_SNP_SHARED_FWD, line, 0, 1, 4);
  port();
  lhn_home_answer(0, 5, LHN_ANSWER_DATA, LHN_ST_I, 1, 0);
  port();
  lhn_home_mem_write(5, line);
  comp_data(1, 4, 5, LHN_ST_S);
  port();
  lhn_home_mem_b(5);
  view(line, 1, LHN_FS_SHARED, 0, 0x2);
  port();
  lhn_home_response(0, 2, 0, LHN_RSP_COMP, LHN_ST_I);
  view(line, 1, LHN_FS_SHARED, 0, 0x2);
  lhn_home_final_check();
  expect("home: WriteBack crossing, stale WriteBack", 0);
}

/* MESI with direct transfer: the M owner forwards S and hands its dirty data home. */
static void home_legal_forward(void) {
  long long line = 0x5300;
  home_start(0, 1);
  home_read_miss(2, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  port();
  lhn_home_request(3, 8, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(7, 2, LHN_SNP_SHARED_FWD, line, 0, 3, 8);
  port();
  lhn_home_answer(2, 7, LHN_ANSWER_DATA, LHN_ST_S, 1, 1);
  lhn_home_comp_ack(3, 7);
  port();
  lhn_home_mem_write(7, line);
  port();
  lhn_home_mem_b(7);
  view(line, 1, LHN_FS_SHARED, 0, 0xc);
  lhn_home_final_check();
  expect("home: MESI forward with dirty data to memory", 0);
}

/* ILLEGAL HOME BEHAVIOUR */
static void home_wrong_opcode(void) {
  long long line = 0x6000;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  port();
  lhn_home_request(1, 2, LHN_REQ_READ_UNIQUE, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_DATA, LHN_ST_I, 1, 0);
  comp_data(1, 2, 4, LHN_ST_M);
  expect("home: SnpShared where SnpUnique is due", 1);
}

static void home_missing_target(void) {
  long long line = 0x6100;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 1, 4, LHN_ST_S);
  port();
  lhn_home_request(2, 1, LHN_REQ_READ_UNIQUE, line);
  port();
  lhn_home_snoop(5, 0, LHN_SNP_UNIQUE, line, 0, 0, 0);
  lhn_home_mem_read(5, line);
  port();
  lhn_home_answer(0, 5, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  comp_data(2, 1, 5, LHN_ST_E);
  expect("home: ReadUnique without the snoop to one sharer", 1);
}

static void home_wrong_grant(void) {
  long long line = 0x6200;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 1, 4, LHN_ST_E);
  expect("home: CompData(E) where S is due", 1);
}

static void home_extra_write(void) {
  long long line = 0x6300;
  home_start(0, 0);
  port();
  lhn_home_request(0, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_mem_read(3, line);
  port();
  lhn_home_mem_write(3, line);
  comp_data(0, 1, 3, LHN_ST_E);
  port();
  lhn_home_mem_b(3);
  expect("home: memory write on a ReadShared miss", 1);
}

static void home_missing_write(void) {
  long long line = 0x6400;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_DATA, LHN_ST_S, 1, 0);
  comp_data(1, 1, 4, LHN_ST_S);
  lhn_home_final_check();
  expect("home: MESI dirty data never written to memory", 1);
}

static void home_wrong_entry(void) {
  long long line = 0x6500;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  view(line, 1, LHN_FS_SHARED, 0, 0x1);
  expect("home: filter entry Shared where Unique is due", 1);
}

/* The first view misses a corrective write that lands before the second. */
static void home_late_view(void) {
  long long line = 0x5400;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  show(line, 0, 1, LHN_FS_SHARED, 0, 0x1);
  show(line, 0, 1, LHN_FS_UNIQUE, 0, 0x1);
  show(line, 1, 1, LHN_FS_UNIQUE, 0, 0x1);
  expect("home: a differing view that matches later", 0);
}

/* The next request's pass is in the row before its first message leaves. */
static void home_view_ahead(void) {
  long long line = 0x5500;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  show(line, 0, 1, LHN_FS_SHARED, 0, 0x3);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 1, 4, LHN_ST_S);
  view(line, 1, LHN_FS_SHARED, 0, 0x3);
  expect("home: a view taken after the next request's pass", 0);
}

static void home_wrong_view_ahead(void) {
  long long line = 0x6a00;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  show(line, 0, 1, LHN_FS_SHARED, 0, 0x1);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 1, 4, LHN_ST_S);
  expect("home: a differing view that no pass explains", 1);
}

/* MOESI ReadShared of a clean E owner: the first pass writes Owned, the corrective pass Shared. */
static void corrected_read(long long line) {
  home_start(1, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 1, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 1, 4, LHN_ST_S);
  show(line, 0, 1, LHN_FS_OWNED, 0, 0x3);
}

static void home_late_corrective(void) {
  long long line = 0x5600;
  corrected_read(line);
  port();
  lhn_home_request(1, 2, LHN_REQ_EVICT, line);
  port();
  lhn_home_response(1, 2, 5, LHN_RSP_COMP, LHN_ST_I);
  view(line, 1, LHN_FS_SHARED, 0, 0x1);
  expect("home: corrective pass after the last port message", 0);
}

static void home_missing_corrective(void) {
  corrected_read(0x6b00);
  view(0x6b00, 1, LHN_FS_OWNED, 0, 0x3);
  expect("home: corrective pass never made", 1);
}

static void home_unused_fwd_fields(void) {
  long long line = 0x6c00;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_UNIQUE, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_UNIQUE, line, 0, 1, 1);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 1, 4, LHN_ST_E);
  expect("home: SnpUnique with Fwd fields set", 1);
}

static void home_stale_go_write(void) {
  long long line = 0x6600;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_WRITE_BACK, line);
  port();
  lhn_home_response(1, 1, 4, LHN_RSP_GO_WRITE, LHN_ST_I);
  expect("home: GoWrite to an agent that owns nothing", 1);
}

static void home_keep_dirty(void) {
  long long line = 0x6700;
  home_start(1, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_DATA, LHN_ST_O, 0, 0);
  comp_data(1, 1, 4, LHN_ST_S);
  expect("home: MOESI SnpShared without KeepDirty", 1);
}

static void home_early_read(void) {
  long long line = 0x6800;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_UNIQUE, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_UNIQUE, line, 0, 0, 0);
  lhn_home_mem_read(4, line);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  comp_data(1, 1, 4, LHN_ST_E);
  expect("home: memory read ahead of the owner's answer", 1);
}

static void home_extra_target(void) {
  long long line = 0x6900;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_UPGRADE, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_UNIQUE, line, 0, 0, 0);
  lhn_home_snoop(4, 2, LHN_SNP_UNIQUE, line, 0, 0, 0);
  port();
  lhn_home_answer(2, 4, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 1, 4, LHN_ST_E);
  expect("home: snoop to an agent without a copy", 1);
}

/* ATOMICS AT THE HOME */
static void atomic_request(int agent, int txn, long long line, int op, int size_log2, int offset) {
  port();
  lhn_home_request(agent, txn, LHN_REQ_ATOMIC, line);
  lhn_home_atomic(agent, txn, op, size_log2, offset);
}

/* GoWrite, operand, old value and the whole-line write, once the line is in the buffer. */
static void atomic_finish(int agent, int txn, int htrk, long long line, int state, int idx, int write) {
  port();
  lhn_home_response(agent, txn, htrk, LHN_RSP_GO_WRITE, LHN_ST_I);
  port();
  lhn_home_write_data(agent, htrk, 0, idx);
  port();
  lhn_home_data(agent, txn, htrk, state, idx);
  if (!write) return;
  port();
  lhn_home_mem_write(htrk, line);
  port();
  lhn_home_mem_b(htrk);
}

/* Agents 0 and 1 share the line in MESI. */
static void shared_pair(long long line) {
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  port();
  lhn_home_request(1, 2, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 2, 4, LHN_ST_S);
  view(line, 1, LHN_FS_SHARED, 0, 0x3);
}

/* Sharers, the requester among them, are invalidated and the line read after the last answer. */
static void atomic_on_sharers(long long line) {
  atomic_request(1, 3, line, LHN_AOP_ADD, 3, 40);
  port();
  lhn_home_snoop(6, 0, LHN_SNP_UNIQUE, line, 0, 0, 0);
  lhn_home_snoop(6, 1, LHN_SNP_UNIQUE, line, 0, 0, 0);
  port();
  lhn_home_answer(1, 6, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  lhn_home_answer(0, 6, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  port();
  lhn_home_mem_read(6, line);
  atomic_finish(1, 3, 6, line, LHN_ST_I, 1, 1);
}

static void home_atomic_holders(void) {
  long long line = 0x5600;
  home_start(0, 0);
  shared_pair(line);
  atomic_on_sharers(line);
  view(line, 0, 0, 0, 0);
  lhn_home_final_check();
  expect("home: Atomic on sharers including the requester", 0);
}

static void home_atomic_miss(void) {
  long long line = 0x5700;
  home_start(1, 1);
  atomic_request(2, 4, line, LHN_AOP_CAS, 4, 16);
  port();
  lhn_home_mem_read(7, line);
  atomic_finish(2, 4, 7, line, LHN_ST_I, 0, 1);
  view(line, 0, 0, 0, 0);

  /* misaligned and unsupported, both on a held line */
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  atomic_request(0, 2, line, LHN_AOP_ADD, 2, 2);
  port();
  lhn_home_response(0, 2, 0, LHN_RSP_COMP_ERR, LHN_ST_I);
  atomic_request(1, 5, line, LHN_AOP_SWAP, 4, 0);
  port();
  lhn_home_response(1, 5, 0, LHN_RSP_COMP_ERR, LHN_ST_I);
  view(line, 1, LHN_FS_UNIQUE, 0, 0x1);
  lhn_home_final_check();
  expect("home: Atomic miss, misaligned and unsupported", 0);
}

/* Show one view with the evicting flag. */
static void show_evicting(long long line, int drain, int found, int fstate, int owner, long long presence) {
  long long due;
  for (int i = 0; i < 500 && !drain; i++) port();
  while (lhn_home_check_due(&due, drain))
    if (due == line) lhn_home_filter(line, found, 1, fstate, owner, presence);
}

/* The dirty owner's line is marked as a victim, and the Atomic leaves a tombstone. */
static void home_atomic_tombstone(void) {
  long long line = 0x5800;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  show_evicting(line, 0, 1, LHN_FS_UNIQUE, 0, 0x1);
  show_evicting(line, 1, 1, LHN_FS_UNIQUE, 0, 0x1);
  atomic_request(3, 1, line, LHN_AOP_UMAX, 0, 63);
  port();
  lhn_home_snoop(8, 0, LHN_SNP_UNIQUE, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 8, LHN_ANSWER_DATA, LHN_ST_I, 1, 0);
  atomic_finish(3, 1, 8, line, LHN_ST_I, 1, 1);
  show_evicting(line, 0, 1, LHN_FS_INVALID, 0, 0);
  show_evicting(line, 1, 1, LHN_FS_INVALID, 0, 0);
  lhn_home_final_check();
  expect("home: Atomic on an evicting entry leaves a tombstone", 0);
}

/* The requester, the only holder, is never snooped. The read then also comes before its answer. */
static void home_atomic_requester_unsnooped(void) {
  long long line = 0x6600;
  home_start(0, 0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  atomic_request(0, 2, line, LHN_AOP_OR, 1, 6);
  port();
  lhn_home_mem_read(5, line);
  atomic_finish(0, 2, 5, line, LHN_ST_I, 0, 1);
  expect("home: Atomic without the snoop to the requester", 2);
}

static void home_atomic_no_write(void) {
  long long line = 0x6700;
  home_start(0, 0);
  atomic_request(1, 1, line, LHN_AOP_XOR, 2, 8);
  port();
  lhn_home_mem_read(4, line);
  atomic_finish(1, 1, 4, line, LHN_ST_I, 0, 0);
  lhn_home_final_check();
  expect("home: Atomic without its memory write", 1);
}

static void home_atomic_wrong_state(void) {
  long long line = 0x6800;
  home_start(0, 0);
  atomic_request(1, 1, line, LHN_AOP_SMIN, 3, 0);
  port();
  lhn_home_mem_read(4, line);
  atomic_finish(1, 1, 4, line, LHN_ST_E, 0, 1);
  lhn_home_final_check();
  expect("home: Atomic CompData(E) where I is due", 1);
}

static void home_atomic_entry_kept(void) {
  long long line = 0x6900;
  home_start(0, 0);
  shared_pair(line);
  atomic_on_sharers(line);
  view(line, 1, LHN_FS_UNIQUE, 1, 0x2);
  lhn_home_final_check();
  expect("home: entry left valid after an Atomic", 1);
}

/* The line is released at the B response while the old value waits for DAT out. Its tracker and its line then
 * serve other requests before the CompData leaves. */
static void home_atomic_late_data(int idx, int htrk, int send, const char *name, int errors) {
  long long line = 0x6b00;
  home_start(0, 0);
  atomic_request(1, 2, line, LHN_AOP_ADD, 3, 32);
  port();
  lhn_home_mem_read(4, line);
  port();
  lhn_home_response(1, 2, 4, LHN_RSP_GO_WRITE, LHN_ST_I);
  port();
  lhn_home_write_data(1, 4, 0, 1);
  port();
  lhn_home_mem_write(4, line);
  port();
  lhn_home_mem_b(4);
  home_read_miss(0, 1, 4, 0x6c00, LHN_REQ_READ_SHARED, LHN_ST_E);
  home_read_miss(2, 1, 5, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  if (send) {
    port();
    lhn_home_data(1, 2, htrk, LHN_ST_I, idx);
  }
  lhn_home_final_check();
  expect(name, errors);
}


/* DMA */
/* OPERAND FLIT */
static void home_operand(int idx, int cancel, const char *name, int errors) {
  long long line = 0x6a00;
  home_start(0, 0);
  atomic_request(1, 2, line, LHN_AOP_ADD, 3, 32);
  port();
  lhn_home_mem_read(4, line);
  port();
  lhn_home_response(1, 2, 4, LHN_RSP_GO_WRITE, LHN_ST_I);
  port();
  lhn_home_write_data(1, 4, cancel, idx);
  port();
  lhn_home_data(1, 2, 4, LHN_ST_I, 1);
  port();
  lhn_home_mem_write(4, line);
  port();
  lhn_home_mem_b(4);
  lhn_home_final_check();
  expect(name, errors);
}

/* VICTIMS IN A FULL SET */
/* Lines 0x100 apart fall in set 0 of a 16-set filter. Agent k % 4 reads line k in E. */
static long long set0_line(int k) { return 0x100LL * k; }

static void victim_start(int lines) {
  home_start(0, 0);
  lhn_home_configure(4, 16);
  for (int k = 1; k <= lines; k++) home_read_miss(k % 4, k, k, set0_line(k), LHN_REQ_READ_SHARED, LHN_ST_E);
}

/* Agent 1 reads line 17 on tracker read_trk, and tracker victim_trk back-invalidates the victim line k. */
static int read_trk = 30;
static int victim_trk = 124;

static void victim_read(int victim, int installed, int early_data) {
  port();
  lhn_home_request(1, 40, LHN_REQ_READ_SHARED, set0_line(17));
  port();
  lhn_home_mem_read(read_trk, set0_line(17));
  if (early_data) {
    lhn_home_installed(1, 40, installed);
    comp_data(1, 40, read_trk, LHN_ST_E);
  }
  if (victim) {
    port();
    lhn_home_snoop(victim_trk, victim % 4, LHN_SNP_UNIQUE, set0_line(victim), 0, 0, 0);
    port();
    lhn_home_answer(victim % 4, victim_trk, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  }
  if (!early_data) {
    lhn_home_installed(1, 40, installed);
    comp_data(1, 40, read_trk, LHN_ST_E);
  }
}

static void home_victim_legal(void) {
  victim_start(16);
  victim_read(5, 1, 0);
  lhn_home_final_check();
  expect("home: victim of a full set, CompData after its pass", 0);
}

/* Line 5 is viewed between the read's memory read and the back-invalidation's snoop, with or without its flag. */
static void home_victim_flag(int evicting) {
  victim_start(16);
  for (int i = 0; i < 4100; i++) port();
  port();
  lhn_home_request(1, 40, LHN_REQ_READ_SHARED, set0_line(17));
  port();
  lhn_home_mem_read(read_trk, set0_line(17));
  port();
  lhn_home_filter(set0_line(5), 1, evicting, LHN_FS_UNIQUE, 1, 0x2);
  port();
  lhn_home_snoop(victim_trk, 1, LHN_SNP_UNIQUE, set0_line(5), 0, 0, 0);
  port();
  lhn_home_answer(1, victim_trk, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  lhn_home_installed(1, 40, 1);
  comp_data(1, 40, read_trk, LHN_ST_E);
  lhn_home_final_check();
  expect(evicting ? "home: victim viewed with its flag after the read's memory read"
                  : "home: victim viewed without its flag after the read's memory read",
         !evicting);
}

static void home_victim_not_full(void) {
  victim_start(3);
  victim_read(2, 1, 0);
  lhn_home_final_check();
  expect("home: victim taken with free ways left", 1);
}

/* The reads of the set ended long before, longer than any snoop may trail its read. */
static void home_victim_no_read(void) {
  victim_start(16);
  for (int i = 0; i < 5000; i++) port();
  lhn_home_snoop(125, 3, LHN_SNP_UNIQUE, set0_line(7), 0, 0, 0);
  port();
  lhn_home_answer(3, 125, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  lhn_home_final_check();
  expect("home: back-invalidation with no read waiting", 1);
}

/* Line 6 is evicted, so its way is free and cannot be a victim. The snoop is also not due. */
static void home_victim_free_way(void) {
  victim_start(16);
  port();
  lhn_home_request(2, 50, LHN_REQ_EVICT, set0_line(6));
  port();
  lhn_home_response(2, 50, 0, LHN_RSP_COMP, LHN_ST_I);
  victim_read(6, 1, 0);
  lhn_home_final_check();
  expect("home: victim that has no holder", 2);
}

/* With 32 trackers, 28 to 31 are the back-invalidations, and 124 does not exist. */
static void home_victim_trackers(int trk, const char *name, int errors) {
  lhn_home_trackers(32);
  read_trk = 20;
  victim_trk = trk;
  victim_start(16);
  victim_read(5, 1, 0);
  lhn_home_final_check();
  expect(name, errors);
  lhn_home_trackers(128);
  read_trk = 30;
  victim_trk = 124;
}

static void home_victim_early_data(void) {
  victim_start(16);
  victim_read(5, 0, 1);
  lhn_home_final_check();
  expect("home: CompData before the read's entry is in the filter", 1);
}

/* VICTIM POLICY */
/* Line 5 is shared by agents 1 and 2, and with shared_single line 3 by agent 3 alone. The other lines are
 * Unique. The set has been quiet for longer than a back-invalidation may trail its read when agent 1 reads
 * line 17 under the policy given. */
static void policy_start(int policy, int shared_single) {
  victim_start(16);
  lhn_home_policy(policy);
  port();
  lhn_home_request(2, 60, LHN_REQ_READ_SHARED, set0_line(5));
  port();
  lhn_home_snoop(41, 1, LHN_SNP_SHARED, set0_line(5), 0, 0, 0);
  port();
  lhn_home_answer(1, 41, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(41, set0_line(5));
  comp_data(2, 60, 41, LHN_ST_S);
  if (!shared_single) {
    for (int i = 0; i < 4100; i++) port();
    return;
  }
  port();
  lhn_home_request(0, 61, LHN_REQ_READ_SHARED, set0_line(3));
  port();
  lhn_home_snoop(42, 3, LHN_SNP_SHARED, set0_line(3), 0, 0, 0);
  port();
  lhn_home_answer(3, 42, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(42, set0_line(3));
  comp_data(0, 61, 42, LHN_ST_S);
  port();
  lhn_home_request(0, 62, LHN_REQ_EVICT, set0_line(3));
  port();
  lhn_home_response(0, 62, 0, LHN_RSP_COMP, LHN_ST_I);
  for (int i = 0; i < 4100; i++) port();
}

/* The back-invalidation snoops every holder of the victim line. */
static void policy_read(int victim, uint32_t holders) {
  port();
  lhn_home_request(1, 40, LHN_REQ_READ_SHARED, set0_line(17));
  port();
  lhn_home_mem_read(read_trk, set0_line(17));
  port();
  for (int a = 0; a < 4; a++)
    if (holders >> a & 1) lhn_home_snoop(victim_trk, a, LHN_SNP_UNIQUE, set0_line(victim), 0, 0, 0);
  port();
  for (int a = 0; a < 4; a++)
    if (holders >> a & 1) lhn_home_answer(a, victim_trk, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  lhn_home_installed(1, 40, 1);
  comp_data(1, 40, read_trk, LHN_ST_E);
}

static void home_victim_policy(int policy, int victim, uint32_t holders, const char *name, int errors) {
  policy_start(policy, 1);
  policy_read(victim, holders);
  lhn_home_final_check();
  expect(name, errors);
}

/* Every line but line 5 is Unique, so each of them is a single sharer. */
static void home_victim_policy_unique(int policy, int victim, uint32_t holders, const char *name, int errors) {
  policy_start(policy, 0);
  policy_read(victim, holders);
  lhn_home_final_check();
  expect(name, errors);
}

static void dma_same_id(int predecessor_done) {
  long long first = 0x9100;
  long long second = 0x9101;
  uint32_t words[LHN_MODEL_LINE_WORDS];
  uint32_t seen[LHN_MODEL_LINE_WORDS];
  start(0);
  value_of(11, words);
  tick();
  lhn_model_dma_write_id(first, words, -1, 5, 0);
  value_of(12, seen);
  lhn_model_dma_write_id(second, seen, -1, 5, 1);
  if (predecessor_done) {
    tick();
    lhn_model_mem_write(first, words, -1);
  }
  tick();
  lhn_model_mem_write(second, seen, -1);
  read_line(2, second, LHN_REQ_READ_SHARED, LHN_ST_E);
  if (!predecessor_done) {
    tick();
    lhn_model_mem_write(first, words, -1);
  }
  lhn_model_final_check();
  expect(predecessor_done ? "DMA writes of one ID seen in order" : "DMA write seen before its same-ID predecessor",
         predecessor_done ? 0 : 1);
}

/* Unique owner 0 on the line, from a ReadUnique miss */
static void dma_owned_line(long long line) {
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
}

static void home_dma_read_owner(int read_early) {
  long long line = 0x9200;
  home_start(0, 0);
  dma_owned_line(line);
  lhn_home_dma(1, line);
  port();
  lhn_home_snoop(6, 0, LHN_SNP_DATA, line, 0, 0, 0);
  if (read_early) lhn_home_mem_read(6, line);
  port();
  lhn_home_answer(0, 6, LHN_ANSWER_RESP, LHN_ST_E, 0, 0);
  if (!read_early) lhn_home_mem_read(6, line);
  port();
  lhn_home_mem_data(6);
  view(line, 1, LHN_FS_UNIQUE, 0, 0x1);
  lhn_home_final_check();
  /* an early read is reported at the read and again at the answer */
  expect(read_early ? "home: DMA read from memory before the owner answered" : "home: DMA read of a Unique line",
         2 * read_early);
}

static void home_dma_write(int snoop_op, int write_early, int write) {
  long long line = 0x9300;
  home_start(0, 0);
  dma_owned_line(line);
  lhn_home_dma(2, line);
  port();
  lhn_home_snoop(7, 0, snoop_op, line, 0, 0, 0);
  if (write_early) lhn_home_mem_write(7, line);
  port();
  lhn_home_answer(0, 7, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  if (write && !write_early) lhn_home_mem_write(7, line);
  port();
  if (write) lhn_home_mem_b(7);
  view(line, 0, LHN_FS_INVALID, 0, 0);
  lhn_home_final_check();
  if (snoop_op != LHN_SNP_INVALIDATE)
    expect("home: DMA full-line write with SnpUnique", 2);
  else if (write_early)
    expect("home: DMA write to memory before the answer", 1);
  else if (!write)
    expect("home: DMA write without its memory write", 1);
  else
    expect("home: DMA full-line write on a Unique line", 0);
}

/* Sharers 0 and 1 on the line, in MESI */
static void dma_shared_line(long long line) {
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 1, 4, LHN_ST_S);
  view(line, 1, LHN_FS_SHARED, 0, 0x3);
}

/* An Evict served by tracker 5, whose Comp(I) the ports show after the memory read of the
 * next request there. With a DMA read waiting, the read is the DMA read's, which a waiting
 * ReadShared could also explain. Without one, the read has no request and must be flagged. */
static void home_dma_read_after_evict(int dma) {
  long long line = 0x9400;
  home_start(0, 0);
  dma_shared_line(line);
  port();
  lhn_home_request(0, 2, LHN_REQ_EVICT, line);
  lhn_home_request(2, 3, LHN_REQ_READ_SHARED, line);
  if (dma) lhn_home_dma(1, line);
  port();
  lhn_home_mem_read(5, line);
  lhn_home_mem_data(5);
  lhn_home_response(0, 2, 5, LHN_RSP_COMP, LHN_ST_I);
  port();
  lhn_home_mem_read(6, line);
  comp_data(2, 3, 6, LHN_ST_S);
  view(line, 1, LHN_FS_SHARED, 0, 0x6);
  lhn_home_final_check();
  expect(dma ? "home: DMA read on the tracker and line of an Evict" : "home: memory read of no request before a Comp(I)",
         dma ? 0 : 3);
}

/* A partial and a full-line write wait on a line without holders. The first memory write may
 * serve either, so a later SnpInvalidate is legal. With the partial write alone it is not. */
static void home_dma_writes_alike(int both) {
  long long line = 0x9500;
  home_start(0, 0);
  if (both) lhn_home_dma(3, line);
  lhn_home_dma(2, line);
  port();
  lhn_home_mem_write(7, line);
  port();
  lhn_home_mem_b(7);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  if (!both) lhn_home_dma(3, line);
  port();
  lhn_home_snoop(8, 0, LHN_SNP_INVALIDATE, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 8, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  port();
  lhn_home_mem_write(8, line);
  port();
  lhn_home_mem_b(8);
  view(line, 0, 0, 0, 0);
  lhn_home_final_check();
  expect(both ? "home: partial and full-line DMA writes alike without holders" : "home: SnpInvalidate for a partial write",
         both ? 0 : 2);
}

/* A DMA read served from memory by tracker 6 while agent 1 has an Upgrade open on the Shared
 * line, then the Upgrade on the same tracker. Its SnpInvalidate shows that the memory read was
 * the DMA read's. Without the DMA read the read belongs to no request and is flagged. */
static void home_dma_read_then_upgrade(int dma) {
  long long line = 0x9700;
  home_start(0, 0);
  dma_shared_line(line);
  port();
  lhn_home_request(1, 2, LHN_REQ_UPGRADE, line);
  if (dma) lhn_home_dma(1, line);
  port();
  lhn_home_mem_read(6, line);
  port();
  lhn_home_mem_data(6);
  port();
  lhn_home_snoop(6, 0, LHN_SNP_INVALIDATE, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 6, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  port();
  lhn_home_response(1, 2, 6, LHN_RSP_COMP, LHN_ST_M);
  port();
  lhn_home_comp_ack(1, 6);
  view(line, 1, LHN_FS_UNIQUE, 1, 0x2);
  lhn_home_final_check();
  expect(dma ? "home: DMA read, then an Upgrade on its tracker" : "home: memory read before an Upgrade's SnpInvalidate",
         dma ? 0 : 1);
}

/* A DMA read served from memory by tracker 6 while agent 2 has a ReadShared open on the Shared
 * line, then a DMA partial write of the line on the same tracker. The write's SnpUnique comes
 * before its memory write, which shows that the memory read was the DMA read's and that the
 * snoops open the write. */
static void home_dma_read_then_partial(void) {
  long long line = 0x9800;
  long long own = 0x00000000000000FFLL;
  home_start(0, 0);
  dma_shared_line(line);
  port();
  lhn_home_request(2, 3, LHN_REQ_READ_SHARED, line);
  lhn_home_dma(1, line);
  port();
  lhn_home_mem_read(6, line);
  port();
  lhn_home_mem_data(6);
  port();
  lhn_home_dma_strobes(line, own);
  lhn_home_dma(3, line);
  port();
  lhn_home_snoop(6, 0, LHN_SNP_UNIQUE, line, 0, 0, 0);
  lhn_home_snoop(6, 1, LHN_SNP_UNIQUE, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 6, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  lhn_home_answer(1, 6, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  port();
  lhn_home_mem_write(6, line);
  port();
  lhn_home_mem_strobes(6, own, 0);
  port();
  lhn_home_mem_b(6);
  port();
  lhn_home_mem_read(7, line);
  comp_data(2, 3, 7, LHN_ST_E);
  view(line, 1, LHN_FS_UNIQUE, 2, 0x4);
  lhn_home_final_check();
  expect("home: DMA read, then a partial write on its tracker", 0);
}

/* AGENT REMOVAL AND UNKNOWN PRESENCE */
static void maint_start(int moesi) {
  lhn_home_configure(4, 4096);
  home_start(moesi, 0);
  for (int i = 0; i < 4; i++) port();
}

static int set_of(long long line) {
  long long t = (line >> 12) & 0xFFF;
  return (int)(((line & 0xFFF) ^ t ^ (t << 1)) & 0xFFF);
}

static void remove_agent(int agent) {
  port();
  lhn_home_agent_enable(0xF & ~(1 << agent));
  for (int i = 0; i < 4; i++) port();
}

/* CompErr for a read of an agent in removal, its WriteBack still served */
static void maint_legal_removal(void) {
  long long line = 0x7100;
  maint_start(0);
  home_read_miss(1, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  remove_agent(1);
  port();
  lhn_home_request(1, 2, LHN_REQ_READ_SHARED, 0x7200);
  port();
  lhn_home_response(1, 2, 0, LHN_RSP_COMP_ERR, LHN_ST_I);
  port();
  lhn_home_request(1, 3, LHN_REQ_WRITE_BACK, line);
  port();
  lhn_home_response(1, 3, 5, LHN_RSP_GO_WRITE, LHN_ST_I);
  port();
  lhn_home_write_data(1, 5, 0, 1);
  lhn_home_mem_write(5, line);
  port();
  lhn_home_mem_b(5);
  view(line, 0, 0, 0, 0);
  lhn_home_final_check();
  expect("home: CompErr in removal, WriteBack served", 0);
}

/* A walk marks the way evicting, and its back-invalidation clears the mark without a snoop when the line has
 * none of the walked agents left. Agents 0 and 1 share the line, agent 1 is removed and evicts its copy. */
static void maint_walk_mark(void) {
  long long line = 0x7a00;
  maint_start(0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 1, 4, LHN_ST_S);
  remove_agent(1);
  show_evicting(line, 0, 1, LHN_FS_SHARED, 0, 0x3);
  port();
  lhn_home_request(1, 2, LHN_REQ_EVICT, line);
  port();
  lhn_home_response(1, 2, 5, LHN_RSP_COMP, LHN_ST_I);
  view(line, 1, LHN_FS_SHARED, 0, 0x1);
  lhn_home_final_check();
  expect("home: walk mark cleared without a snoop", 0);
}

/* Agent 0 alone holds the line. A removal walk never marks it, so the flag is a victim's and may not go without a
 * message, in a removal or outside one. */
static void maint_victim_mark(int removing) {
  long long line = 0x7a00;
  maint_start(0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  if (removing) remove_agent(2);
  show_evicting(line, 0, 1, LHN_FS_UNIQUE, 0, 0x1);
  port();
  lhn_home_request(3, 2, LHN_REQ_EVICT, line);
  port();
  lhn_home_response(3, 2, 5, LHN_RSP_COMP, LHN_ST_I);
  view(line, 1, LHN_FS_UNIQUE, 0, 0x1);
  lhn_home_final_check();
  expect(removing ? "home: victim flag lost in a removal" : "home: evicting flag lost outside a walk", 1);
}

/* The view without the flag comes just before the next transaction on the line starts. */
static void maint_victim_mark_ahead(void) {
  long long line = 0x7a00;
  maint_start(0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  remove_agent(2);
  show_evicting(line, 0, 1, LHN_FS_UNIQUE, 0, 0x1);
  port();
  lhn_home_filter(line, 1, 0, LHN_FS_UNIQUE, 0, 0x1);
  port();
  lhn_home_request(3, 2, LHN_REQ_EVICT, line);
  port();
  lhn_home_response(3, 2, 5, LHN_RSP_COMP, LHN_ST_I);
  lhn_home_final_check();
  expect("home: victim flag lost before the next transaction", 1);
}

static void maint_served_in_removal(void) {
  maint_start(0);
  remove_agent(2);
  home_read_miss(2, 1, 3, 0x7300, LHN_REQ_READ_SHARED, LHN_ST_E);
  expect("home: read of an agent in removal served", 3);
}

static void maint_evict_refused(void) {
  long long line = 0x7400;
  maint_start(0);
  home_read_miss(3, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  remove_agent(3);
  port();
  lhn_home_request(3, 2, LHN_REQ_EVICT, line);
  port();
  lhn_home_response(3, 2, 0, LHN_RSP_COMP_ERR, LHN_ST_I);
  expect("home: CompErr to an Evict in removal", 1);
}

/* The walker snoops the agent in removal alone and the other sharer keeps its bit. */
static void maint_legal_walk(void) {
  long long line = 0x7500;
  maint_start(0);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 0, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 1, 4, LHN_ST_S);
  remove_agent(1);
  port();
  lhn_home_snoop(125, 1, LHN_SNP_UNIQUE, line, 0, 0, 0);
  port();
  lhn_home_answer(1, 125, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  view(line, 1, LHN_FS_SHARED, 0, 0x1);
  lhn_home_final_check();
  expect("home: removal back-invalidation of one sharer", 0);
}

static void maint_out_holding(void) {
  long long line = 0x7600;
  uint32_t words[LHN_MODEL_LINE_WORDS];
  maint_start(0);
  latest(line, words);
  tick();
  lhn_model_agent_request(2, line, LHN_REQ_READ_SHARED);
  tick();
  lhn_model_agent_fill(2, line, words, LHN_ST_E);
  lhn_model_agent_state(2, line, LHN_ST_E);
  remove_agent(2);
  lhn_home_agent_out(2);
  expect("home: agent out while it holds a line", 1);
}

/* Agent 2 evicts its E line during its removal. Out is shown before or after the Evict's Comp. */
static void maint_out_eviction(int answered, const char *name, int errors) {
  long long line = 0x7c00;
  maint_start(0);
  home_read_miss(2, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  remove_agent(2);
  port();
  lhn_home_request(2, 2, LHN_REQ_EVICT, line);
  port();
  if (answered) lhn_home_response(2, 2, 5, LHN_RSP_COMP, LHN_ST_I);
  port();
  lhn_home_agent_out(2);
  port();
  if (!answered) lhn_home_response(2, 2, 5, LHN_RSP_COMP, LHN_ST_I);
  view(line, 0, 0, 0, 0);
  lhn_home_final_check();
  expect(name, errors);
}

static void maint_out_writeback(void) {
  long long line = 0x7d00;
  maint_start(0);
  home_read_miss(2, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  remove_agent(2);
  port();
  lhn_home_request(2, 2, LHN_REQ_WRITE_BACK, line);
  port();
  lhn_home_agent_out(2);
  expect("home: agent out with its WriteBack waiting", 2);
}

static void maint_snoop_out(void) {
  long long line = 0x7700;
  maint_start(0);
  remove_agent(3);
  lhn_home_agent_out(3);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_SHARED, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_UNIQUE, line);
  port();
  lhn_home_snoop(4, 0, LHN_SNP_UNIQUE, line, 0, 0, 0);
  lhn_home_snoop(4, 3, LHN_SNP_UNIQUE, line, 0, 0, 0);
  expect("home: snoop to an agent that is out", 1);
}

/* ReadShared missing a set with a quarantined way: SnpUnique to U, E from memory */
static void unknown_read(int skip_requester, const char *name, int errors) {
  long long line = 0x7800;
  maint_start(1);
  lhn_home_quarantine(set_of(line), 0, 0);
  port();
  lhn_home_request(2, 1, LHN_REQ_READ_SHARED, line);
  port();
  for (int a = 0; a < 4; a++)
    if (!(skip_requester && a == 2)) lhn_home_snoop(6, a, LHN_SNP_UNIQUE, line, 0, 0, 0);
  port();
  for (int a = 0; a < 4; a++)
    if (!(skip_requester && a == 2)) lhn_home_answer(a, 6, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  port();
  lhn_home_mem_read(6, line);
  comp_data(2, 1, 6, LHN_ST_E);
  view(line, 1, LHN_FS_UNIQUE, 2, 0x4);
  lhn_home_final_check();
  expect(name, errors);
}

/* ReadShared under unknown presence after agent 3 is enabled again. A slice that decided just before the enable
 * may leave agent 3 out, but not one that decided long after it. */
static void unknown_read_enabled(int gap, int snoop_enabled, const char *name, int errors) {
  long long line = 0x7800;
  maint_start(1);
  remove_agent(3);
  lhn_home_agent_out(3);
  port();
  lhn_home_agent_enable(0xF);
  for (int i = 0; i < gap; i++) port();
  lhn_home_quarantine(set_of(line), 0, 0);
  lhn_home_request(2, 1, LHN_REQ_READ_SHARED, line);
  port();
  for (int a = 0; a < 4; a++)
    if (a != 3 || snoop_enabled) lhn_home_snoop(6, a, LHN_SNP_UNIQUE, line, 0, 0, 0);
  port();
  for (int a = 0; a < 4; a++)
    if (a != 3 || snoop_enabled) lhn_home_answer(a, 6, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  port();
  lhn_home_mem_read(6, line);
  comp_data(2, 1, 6, LHN_ST_E);
  view(line, 1, LHN_FS_UNIQUE, 2, 0x4);
  lhn_home_final_check();
  expect(name, errors);
}

/* WriteBack of a line whose state word is bad: its own data comes back by the snoop, Comp(I), no GoWrite */
static void unknown_writeback(int go_write, const char *name, int errors) {
  long long line = 0x7900;
  maint_start(0);
  home_read_miss(1, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  lhn_home_state_error(line);
  port();
  lhn_home_request(1, 2, LHN_REQ_WRITE_BACK, line);
  port();
  if (go_write) {
    lhn_home_response(1, 2, 7, LHN_RSP_GO_WRITE, LHN_ST_I);
  } else {
    for (int a = 0; a < 4; a++) lhn_home_snoop(7, a, LHN_SNP_UNIQUE, line, 0, 0, 0);
    port();
    for (int a = 0; a < 4; a++)
      lhn_home_answer(a, 7, a == 1 ? LHN_ANSWER_DATA : LHN_ANSWER_RESP, LHN_ST_I, a == 1, 0);
    port();
    lhn_home_mem_write(7, line);
    port();
    lhn_home_mem_b(7);
    lhn_home_response(1, 2, 7, LHN_RSP_COMP, LHN_ST_I);
    view(line, 0, 0, 0, 0);
  }
  lhn_home_final_check();
  expect(name, errors);
}

/* DMA UNDER UNKNOWN PRESENCE */
enum { DMA_LEGAL, DMA_SNP_DATA, DMA_READ_AFTER_DATA, DMA_READ_EARLY, DMA_RELEASE_EARLY, DMA_WRONG_SNOOP, DMA_OWN_STROBES };

static void snoop_everyone(int htrk, long long line, int op, int dirty_agent) {
  port();
  for (int a = 0; a < 4; a++) lhn_home_snoop(htrk, a, op, line, 0, 0, 0);
  port();
  for (int a = 0; a < 4; a++)
    lhn_home_answer(a, htrk, a == dirty_agent ? LHN_ANSWER_DATA : LHN_ANSWER_RESP, LHN_ST_I, a == dirty_agent, 0);
}

static void memory_write(int htrk, long long line, long long strb, int poison) {
  port();
  lhn_home_mem_write(htrk, line);
  port();
  lhn_home_mem_strobes(htrk, strb, poison);
  port();
  lhn_home_mem_b(htrk);
}

/* DMA read of a line held M whose state word is bad: SnpUnique to U, the dirty data returned
 * and written to memory, no memory read, entry Invalid. */
static void unknown_dma_read_dirty(int variant, const char *name, int errors) {
  long long line = 0x7B00;
  maint_start(0);
  home_read_miss(1, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  lhn_home_state_error(line);
  lhn_home_dma(1, line);
  if (variant == DMA_SNP_DATA) {
    port();
    lhn_home_snoop(6, 1, LHN_SNP_DATA, line, 0, 0, 0);
    port();
    lhn_home_answer(1, 6, LHN_ANSWER_DATA, LHN_ST_I, 1, 0);
  } else {
    snoop_everyone(6, line, LHN_SNP_UNIQUE, 1);
  }
  if (variant == DMA_READ_AFTER_DATA) {
    port();
    lhn_home_mem_read(6, line);
    lhn_home_mem_data(6);
  }
  memory_write(6, line, -1, 0);
  view(line, 0, 0, 0, 0);
  lhn_home_final_check();
  expect(name, errors);
}

/* DMA read of a line that a quarantined set lost, nobody holding it: SnpUnique to U, then the
 * memory read. The line is released only when the R data is in. */
static void unknown_dma_read_clean(int variant, const char *name, int errors) {
  long long line = 0x7C00;
  maint_start(1);
  lhn_home_quarantine(set_of(line), 0, 0);
  lhn_home_dma(1, line);
  port();
  for (int a = 0; a < 4; a++) lhn_home_snoop(6, a, LHN_SNP_UNIQUE, line, 0, 0, 0);
  port();
  for (int a = 0; a < 3; a++) lhn_home_answer(a, 6, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  if (variant == DMA_READ_EARLY) lhn_home_mem_read(6, line);
  port();
  lhn_home_answer(3, 6, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  port();
  if (variant != DMA_READ_EARLY) lhn_home_mem_read(6, line);
  if (variant != DMA_RELEASE_EARLY) {
    port();
    lhn_home_mem_data(6);
  }
  /* a ReadUnique of agent 2 next on the line, which snoops U again */
  port();
  lhn_home_request(2, 1, LHN_REQ_READ_UNIQUE, line);
  port();
  for (int a = 0; a < 4; a++) lhn_home_snoop(8, a, LHN_SNP_UNIQUE, line, 0, 0, 0);
  port();
  for (int a = 0; a < 4; a++) lhn_home_answer(a, 8, LHN_ANSWER_RESP, LHN_ST_I, 0, 0);
  port();
  lhn_home_mem_read(8, line);
  if (variant == DMA_RELEASE_EARLY) lhn_home_mem_data(6);
  lhn_home_mem_data(8);
  comp_data(2, 1, 8, LHN_ST_E);
  view(line, 1, LHN_FS_UNIQUE, 2, 0x4);
  lhn_home_final_check();
  expect(name, errors);
}

/* Full-line DMA write missing a set with a quarantined way: SnpInvalidate to U, then the write. */
static void unknown_dma_full(int variant, const char *name, int errors) {
  long long line = 0x7D00;
  maint_start(0);
  lhn_home_quarantine(set_of(line), 0, 0);
  lhn_home_dma(2, line);
  snoop_everyone(7, line, variant == DMA_WRONG_SNOOP ? LHN_SNP_UNIQUE : LHN_SNP_INVALIDATE, -1);
  memory_write(7, line, -1, 0);
  view(line, 0, 0, 0, 0);
  lhn_home_final_check();
  expect(name, errors);
}

/* Partial DMA write over dirty data under unknown presence: SnpUnique to U, a full-line write. */
static void unknown_dma_partial(int variant, const char *name, int errors) {
  long long line = 0x7E00;
  long long own = 0x00000000FFFF00F0LL;
  maint_start(1);
  home_read_miss(3, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  lhn_home_state_error(line);
  lhn_home_dma_strobes(line, own);
  lhn_home_dma(3, line);
  snoop_everyone(7, line, LHN_SNP_UNIQUE, 3);
  memory_write(7, line, variant == DMA_OWN_STROBES ? own : -1, 0);
  view(line, 0, 0, 0, 0);
  lhn_home_final_check();
  expect(name, errors);
}

/* A DMA read and a partial write wait together on a lost line. Both open with SnpUnique to U,
 * so the memory read marks the read and the write with the DMA's strobes the partial write. */
static void unknown_dma_both(int full_strobes, const char *name, int errors) {
  long long line = 0x7F00;
  long long own = 0x000000000000FF0FLL;
  maint_start(0);
  lhn_home_quarantine(set_of(line), 0, 0);
  lhn_home_dma(1, line);
  lhn_home_dma_strobes(line, own);
  lhn_home_dma(3, line);
  snoop_everyone(6, line, LHN_SNP_UNIQUE, -1);
  port();
  lhn_home_mem_read(6, line);
  port();
  lhn_home_mem_data(6);
  snoop_everyone(7, line, LHN_SNP_UNIQUE, -1);
  memory_write(7, line, full_strobes ? -1 : own, 0);
  view(line, 0, 0, 0, 0);
  lhn_home_final_check();
  expect(name, errors);
}

/* A DMA read and a WriteBack wait on a line with a bad state word. The DMA read snoops U and
 * takes the writeback data, then the WriteBack is stale and gets Comp(I) from another tracker.
 * With the Comp from the snooping tracker the transaction was the WriteBack's, and the DMA
 * read is never served. */
static void unknown_dma_read_writeback(int same_tracker, const char *name, int errors) {
  long long line = 0x7A80;
  maint_start(0);
  home_read_miss(1, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  lhn_home_state_error(line);
  lhn_home_dma(1, line);
  port();
  lhn_home_request(1, 2, LHN_REQ_WRITE_BACK, line);
  snoop_everyone(6, line, LHN_SNP_UNIQUE, 1);
  memory_write(6, line, -1, 0);
  port();
  lhn_home_response(1, 2, same_tracker ? 6 : 9, LHN_RSP_COMP, LHN_ST_I);
  view(line, 0, 0, 0, 0);
  lhn_home_final_check();
  expect(name, errors);
}

/* STROBES OF A PARTIAL DMA WRITE */
enum { STROBES_OWN, STROBES_FULL, STROBES_OTHER, STROBES_POISON };

/* A partial write of a line no agent holds: one memory write with the DMA's strobes, and no
 * poison on a word the DMA wrote whole. */
static void dma_partial_strobes(int variant, const char *name, int errors) {
  long long line = 0x9600;
  long long own = 0x0F0000FF00000001LL;
  long long strb = variant == STROBES_FULL ? -1 : variant == STROBES_OTHER ? 0x0F0000FF00000003LL : own;
  home_start(0, 0);
  lhn_home_dma_strobes(line, own);
  lhn_home_dma(3, line);
  /* word 4 is written whole, word 0 in one byte, which keeps its poison */
  memory_write(7, line, strb, variant == STROBES_POISON ? 0x11 : variant == STROBES_FULL ? 0 : 0x01);
  view(line, 0, 0, 0, 0);
  lhn_home_final_check();
  expect(name, errors);
}

/* MERGE POISON WITH SEVERAL PARTIAL WRITES */
enum { MERGE_LEGAL, MERGE_POISON_WHOLE, MERGE_POISON_DROPPED, MERGE_NO_DIRTY };

/* Three partial writes wait on a line held M whose snoop data has words 1, 2 and 5 poisoned.
 * The second one is merged first, writing word 1 whole and word 2 in one byte, and the other
 * two follow with their own strobes. */
static void merge_several(int variant, const char *name, int errors) {
  long long line = 0x9700;
  long long strobes[3] = {0x00000000000000F0LL, 0x000000000001FF00LL, 0xFF00000000000000LL};
  uint32_t parts[3][LHN_MODEL_LINE_WORDS];
  uint32_t merged[LHN_MODEL_LINE_WORDS];
  start(0);
  read_line(0, line, LHN_REQ_READ_UNIQUE, LHN_ST_M);
  store(0, line, 21);
  for (int k = 0; k < 3; k++) {
    value_of(30 + (unsigned)k, parts[k]);
    tick();
    lhn_model_dma_write(line, parts[k], strobes[k]);
  }
  tick();
  if (variant != MERGE_NO_DIRTY) lhn_model_dirty_data(line, 0x26);
  lhn_model_agent_state(0, line, LHN_ST_I);
  latest(line, merged);
  for (int b = 0; b < 64; b++)
    if (strobes[1] >> b & 1) ((uint8_t *)merged)[b] = ((uint8_t *)parts[1])[b];
  int wuser = variant == MERGE_POISON_WHOLE ? 0x26 : variant == MERGE_POISON_DROPPED ? 0x04 : 0x24;
  tick();
  lhn_model_mem_write_wuser(line, merged, -1, wuser);
  for (int k = 0; k < 3; k += 2) {
    tick();
    lhn_model_mem_write_wuser(line, parts[k], strobes[k], 0);
  }
  lhn_model_final_check();
  expect(name, errors);
}

/* A ReadShared open at a write from MOESI to MESI may still show KeepDirty, but not long after it. */
static void mode_change_in_flight(int late, const char *name, int errors) {
  long long line = 0x7A00;
  maint_start(1);
  home_read_miss(0, 1, 3, line, LHN_REQ_READ_UNIQUE, LHN_ST_E);
  port();
  lhn_home_request(1, 1, LHN_REQ_READ_SHARED, line);
  port();
  lhn_home_mode(0, 0);
  for (int i = 0; i < (late ? 100 : 2); i++) port();
  lhn_home_snoop(4, 0, LHN_SNP_SHARED, line, 1, 0, 0);
  port();
  lhn_home_answer(0, 4, LHN_ANSWER_RESP, LHN_ST_S, 0, 0);
  port();
  lhn_home_mem_read(4, line);
  comp_data(1, 1, 4, LHN_ST_S);
  view(line, 1, LHN_FS_SHARED, 0, 0x3);
  lhn_home_final_check();
  expect(name, errors);
}

int main(void) {
  lhn_model_max_prints(1000);

  legal_mesi();
  legal_moesi_upgrade();
  legal_crossed_upgrades();
  legal_dma();
  legal_without_requests();

  store_from_e();
  comp_with_sharer();
  two_owners();
  stale_load();
  load_from_invalid();
  stale_fill();
  exclusive_over_sharer();
  shared_for_read_unique();
  exclusive_over_stale_memory();
  stale_memory_write();
  stale_memory_at_end();
  upgrade_after_invalidation();
  raise_without_grant();
  fill_without_request();
  dma_never_written();
  dma_read_stale();
  owned_in_mesi();
  second_request();
  upgrade_granted_e();
  dirty_to_clean();
  never_answered();
  owned_fill_without_requests();
  invalid_to_m_without_requests();

  home_legal_reads();
  home_legal_owner();
  home_legal_crossing();
  home_legal_forward();
  home_late_view();
  home_view_ahead();
  home_late_corrective();
  home_wrong_opcode();
  home_missing_target();
  home_wrong_grant();
  home_extra_write();
  home_missing_write();
  home_wrong_entry();
  home_wrong_view_ahead();
  home_missing_corrective();
  home_unused_fwd_fields();
  home_stale_go_write();
  home_keep_dirty();
  home_early_read();
  home_extra_target();
  home_atomic_holders();
  home_atomic_miss();
  home_atomic_tombstone();
  home_atomic_requester_unsnooped();
  home_atomic_no_write();
  home_atomic_wrong_state();
  home_atomic_entry_kept();
  home_atomic_late_data(1, 4, 1, "home: Atomic CompData after its line and tracker moved on", 0);
  home_atomic_late_data(0, 4, 1, "home: late Atomic CompData in the wrong half", 1);
  home_atomic_late_data(1, 5, 1, "home: late Atomic CompData naming another tracker", 1);
  home_atomic_late_data(1, 4, 0, "home: Atomic CompData never sent", 1);
  home_operand(1, 0, "home: operand flit in the target's half", 0);
  home_operand(0, 0, "home: operand flit in the wrong half", 1);
  home_operand(1, 1, "home: operand flit with cancel set", 1);
  home_victim_legal();
  home_victim_not_full();
  home_victim_no_read();
  home_victim_free_way();
  home_victim_early_data();
  home_victim_trackers(28, "home: victim by tracker 28 of 32", 0);
  home_victim_trackers(124, "home: tracker 124 with 32 trackers", 3);
  home_victim_trackers(27, "home: victim by general tracker 27 of 32", 1);
  home_victim_flag(1);
  home_victim_flag(0);
  home_victim_policy(0, 3, 0x8, "home: policy 0 takes the single sharer", 0);
  home_victim_policy(0, 5, 0x6, "home: policy 0 takes two sharers over one", 1);
  home_victim_policy(2, 5, 0x6, "home: policy 2 takes two sharers over one", 1);
  home_victim_policy(1, 5, 0x6, "home: policy 1 takes two sharers over one", 0);
  home_victim_policy(0, 7, 0x8, "home: policy 0 takes a Unique line", 0);
  home_victim_policy_unique(0, 5, 0x6, "home: policy 0 takes two sharers over a Unique line", 1);
  home_victim_policy_unique(3, 5, 0x6, "home: policy 3 takes two sharers over a Unique line", 1);
  home_victim_policy_unique(1, 5, 0x6, "home: policy 1 takes two sharers over a Unique line", 0);
  home_victim_policy_unique(0, 7, 0x8, "home: policy 0 takes a Unique line among Unique lines", 0);

  dma_same_id(1);
  dma_same_id(0);
  home_dma_read_owner(0);
  home_dma_read_owner(1);
  home_dma_write(LHN_SNP_INVALIDATE, 0, 1);
  home_dma_write(LHN_SNP_UNIQUE, 0, 1);
  home_dma_write(LHN_SNP_INVALIDATE, 1, 1);
  home_dma_write(LHN_SNP_INVALIDATE, 0, 0);
  home_dma_read_after_evict(1);
  home_dma_read_after_evict(0);
  home_dma_writes_alike(1);
  home_dma_writes_alike(0);
  home_dma_read_then_upgrade(1);
  home_dma_read_then_upgrade(0);
  home_dma_read_then_partial();
  maint_legal_removal();
  maint_served_in_removal();
  maint_walk_mark();
  maint_victim_mark(1);
  maint_victim_mark(0);
  maint_victim_mark_ahead();
  maint_evict_refused();
  maint_legal_walk();
  maint_out_holding();
  maint_out_eviction(1, "home: agent out after its Evict's Comp", 0);
  maint_out_eviction(0, "home: agent out before its Evict's Comp", 2);
  maint_out_writeback();
  maint_snoop_out();
  unknown_read(0, "home: ReadShared under unknown presence", 0);
  unknown_read(1, "home: unknown presence without the requester's snoop", 3);
  unknown_read_enabled(1, 0, "home: unknown presence decided before an enable", 0);
  unknown_read_enabled(1, 1, "home: unknown presence decided after an enable", 0);
  unknown_read_enabled(200, 0, "home: unknown presence without an enabled agent", 3);
  unknown_writeback(0, "home: WriteBack under unknown presence", 0);
  unknown_writeback(1, "home: GoWrite under unknown presence", 2);
  unknown_dma_read_dirty(DMA_LEGAL, "home: DMA read of a dirty line, bad state word", 0);
  unknown_dma_read_dirty(DMA_SNP_DATA, "home: DMA read with SnpData under unknown", 2);
  unknown_dma_read_dirty(DMA_READ_AFTER_DATA, "home: DMA read from memory after dirty data", 1);
  unknown_dma_read_clean(DMA_LEGAL, "home: DMA read of a lost line from memory", 0);
  unknown_dma_read_clean(DMA_READ_EARLY, "home: DMA read from memory before the last answer", 2);
  unknown_dma_read_clean(DMA_RELEASE_EARLY, "home: next request before the DMA read's data", 2);
  unknown_dma_full(DMA_LEGAL, "home: full-line DMA write in a quarantined set", 0);
  unknown_dma_full(DMA_WRONG_SNOOP, "home: full-line DMA write with SnpUnique to U", 2);
  unknown_dma_partial(DMA_LEGAL, "home: partial DMA write over dirty data, unknown", 0);
  unknown_dma_partial(DMA_OWN_STROBES, "home: partial write over dirty data, own strobes", 1);
  unknown_dma_read_writeback(0, "home: DMA read takes a WriteBack's data, unknown", 0);
  unknown_dma_read_writeback(1, "home: WriteBack under unknown, DMA read unserved", 1);
  unknown_dma_both(0, "home: DMA read and partial write on a lost line", 0);
  unknown_dma_both(1, "home: lost-line partial write with full strobes", 1);
  dma_partial_strobes(STROBES_OWN, "home: partial DMA write with its own strobes", 0);
  dma_partial_strobes(STROBES_FULL, "home: partial DMA write without dirty data, full", 1);
  dma_partial_strobes(STROBES_OTHER, "home: partial DMA write with other strobes", 1);
  dma_partial_strobes(STROBES_POISON, "home: poison on a word the DMA wrote whole", 1);
  merge_several(MERGE_LEGAL, "merge with three partial writes waiting", 0);
  merge_several(MERGE_POISON_WHOLE, "merge keeps poison on a word the DMA wrote whole", 1);
  merge_several(MERGE_POISON_DROPPED, "merge drops the poison of a dirty word", 1);
  merge_several(MERGE_NO_DIRTY, "merge with every strobe set and no dirty data", 1);
  mode_change_in_flight(0, "home: KeepDirty just after a change to MESI", 0);
  mode_change_in_flight(1, "home: KeepDirty long after a change to MESI", 1);

  printf("%d cases, %d failed\n", cases, failures);
  return failures ? 1 : 0;
}
