#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lhn_maint.h"
#include "lhn_model.h"

#define AGENTS LHN_MODEL_AGENTS
#define TXNS 256
#define MAX_SETS 4096
#define WAYS 16
#define MAX_LINES 4096
#define EDGE_CYCLES 2 /* a request this close to the AGENT_EN write may be decided either way */
#define U_WINDOW 64   /* cycles either side of a transaction's start in which a change of U may or may not apply */

/* MODEL STATE */
typedef struct {
  int num_agents;
  int filter_sets;
  int set_w;
  long long cycle;
  int state[AGENTS];
  int enable_pending[AGENTS]; /* the bit was set again before the agent was out */
  long long removal_cycle[AGENTS];
  int was_out[AGENTS];      /* the agent has been out since reset */
  long long out_cycle[AGENTS]; /* the testbench last saw AGENT_OUT */
  long long on_cycle[AGENTS];  /* enabled again after that */
  uint8_t refuse[AGENTS][TXNS];
  uint8_t quarantined[MAX_SETS]; /* ways of the set with an uncorrectable tag word */
  uint64_t state_errors[MAX_LINES]; /* lines whose state word is uncorrectable */
  int state_error_count;
  long long removals;
  long long outs;
} maint_t;

static maint_t maint = {.num_agents = AGENTS, .filter_sets = 4096, .set_w = 12};

static const char *agent_state_name[] = {"enabled", "being removed", "out"};
static const char *line_state_name[] = {"I", "S", "E", "M", "O", "?", "?", "?"};

/* SETUP */
void maint_configure(int num_agents, int filter_sets) {
  maint.num_agents = num_agents;
  maint.filter_sets = filter_sets;
  maint.set_w = 0;
  while ((1 << maint.set_w) < filter_sets) maint.set_w++;
}

void maint_reset(void) {
  int num_agents = maint.num_agents;
  int filter_sets = maint.filter_sets;
  memset(&maint, 0, sizeof(maint));
  maint_configure(num_agents, filter_sets);
}

void maint_cycle(long long cycle) { maint.cycle = cycle; }

/* AGENT STATES */
uint32_t maint_everyone(void) {
  uint32_t set = 0;
  for (int a = 0; a < maint.num_agents; a++)
    if (maint.state[a] != MAINT_AGENT_OUT) set |= 1u << a;
  return set;
}

/* U as it was at an earlier cycle. A transaction of unknown presence takes U when it starts, and the agents may
 * have gone out or been enabled again by the time the model predicts it. */
uint32_t maint_everyone_at(long long cycle) {
  uint32_t set = 0;
  for (int a = 0; a < maint.num_agents; a++) {
    int out_then = 0;
    if (maint.was_out[a]) {
      if (maint.state[a] == MAINT_AGENT_OUT)
        out_then = cycle >= maint.out_cycle[a];
      else
        out_then = maint.on_cycle[a] >= maint.out_cycle[a] && cycle >= maint.out_cycle[a] && cycle < maint.on_cycle[a];
    }
    if (!out_then) set |= 1u << a;
  }
  return set;
}

/* Agents that left or joined U close to a transaction's start. The slice takes U at its decision, which comes
 * before the first snoop that starts the transaction here, and the testbench sees AGENT_OUT some cycles after
 * the slice set it. Either choice is right for these agents. */
uint32_t maint_everyone_edge(long long cycle) {
  uint32_t set = 0;
  for (int a = 0; a < maint.num_agents; a++) {
    if (!maint.was_out[a]) continue;
    long long out = maint.out_cycle[a];
    long long on = maint.on_cycle[a];
    if (out >= cycle - U_WINDOW && out <= cycle + U_WINDOW) set |= 1u << a;
    if (on >= out && on >= cycle - U_WINDOW && on <= cycle + U_WINDOW) set |= 1u << a;
  }
  return set;
}

uint32_t maint_removing(void) {
  uint32_t set = 0;
  for (int a = 0; a < maint.num_agents; a++)
    if (maint.state[a] == MAINT_AGENT_REMOVING) set |= 1u << a;
  return set;
}

int maint_is_out(int agent) { return agent >= 0 && agent < AGENTS && maint.state[agent] == MAINT_AGENT_OUT; }

/* AGENT_EN as written on APB. A cleared bit starts a removal, a set bit enables an agent that is out and is
 * kept for later while the agent is still being removed. */
void lhn_home_agent_enable(long long mask) {
  for (int a = 0; a < maint.num_agents; a++) {
    int on = (int)(mask >> a & 1);
    switch (maint.state[a]) {
      case MAINT_AGENT_ON:
        if (on) break;
        maint.state[a] = MAINT_AGENT_REMOVING;
        maint.removal_cycle[a] = maint.cycle;
        maint.enable_pending[a] = 0;
        maint.removals++;
        for (int x = 0; x < TXNS; x++)
          if (maint.refuse[a][x] == MAINT_SERVE) maint.refuse[a][x] = MAINT_EITHER;
        break;
      case MAINT_AGENT_REMOVING:
        maint.enable_pending[a] = on;
        break;
      default:
        if (!on) break;
        maint.state[a] = MAINT_AGENT_ON;
        maint.on_cycle[a] = maint.cycle;
        break;
    }
  }
}

/* The testbench saw AGENT_OUT set. An agent may leave only when it holds no line and has nothing pending at
 * the home. Returns 1 when the agent is enabled again at once (its bit was set during the removal). */
int lhn_home_agent_out(int agent) {
  if (agent < 0 || agent >= maint.num_agents) return 0;
  if (maint.state[agent] != MAINT_AGENT_REMOVING) {
    home_error("agent %d shown as out while %s", agent, agent_state_name[maint.state[agent] % 3]);
    return 0;
  }
  for (int i = 0; i < lhn_model_line_count(); i++) {
    long long line;
    int holders;
    lhn_model_line_get(i, &line, &holders);
    if ((uint32_t)holders >> agent & 1)
      home_error("agent %d shown as out while it holds line 0x%011llx in %s", agent, (unsigned long long)line,
                 line_state_name[lhn_model_state_of(agent, line) & 7]);
  }
  if (home_agent_busy(agent)) home_error("agent %d shown as out with a request still open at the home", agent);
  maint.state[agent] = MAINT_AGENT_OUT;
  maint.outs++;
  maint.was_out[agent] = 1;
  maint.out_cycle[agent] = maint.cycle;
  if (maint.enable_pending[agent]) {
    maint.state[agent] = MAINT_AGENT_ON;
    maint.on_cycle[agent] = maint.cycle;
    maint.enable_pending[agent] = 0;
    return 1;
  }
  return 0;
}

int lhn_home_agent_status(int agent) { return agent >= 0 && agent < AGENTS ? maint.state[agent] : MAINT_AGENT_OUT; }

/* REQUESTS OF AN AGENT BEING REMOVED */
void maint_request(int agent, int txn, int op) {
  (void)op;
  if (agent < 0 || agent >= AGENTS || txn < 0 || txn >= TXNS) return;
  if (maint.state[agent] == MAINT_AGENT_ON)
    maint.refuse[agent][txn] = MAINT_SERVE;
  else if (maint.cycle - maint.removal_cycle[agent] <= EDGE_CYCLES)
    maint.refuse[agent][txn] = MAINT_EITHER;
  else
    maint.refuse[agent][txn] = MAINT_REFUSE;
}

/* ReadShared, ReadUnique, Upgrade and Atomic are refused, WriteBack and Evict are still served. */
int maint_refusal(int agent, int txn, int op) {
  if (agent < 0 || agent >= AGENTS || txn < 0 || txn >= TXNS) return MAINT_SERVE;
  if (op == LHN_REQ_WRITE_BACK || op == LHN_REQ_EVICT) return MAINT_SERVE;
  return maint.refuse[agent][txn];
}

/* UNKNOWN PRESENCE */
int maint_set_of(uint64_t line) {
  uint64_t mask = (1ULL << maint.set_w) - 1;
  uint64_t fold = (line >> maint.set_w) & mask;
  return (int)(((line & mask) ^ fold ^ (fold << 1)) & mask);
}

int maint_quarantined_ways(int set) { return set >= 0 && set < MAX_SETS ? maint.quarantined[set] : 0; }

int maint_state_error(uint64_t line) {
  for (int i = 0; i < maint.state_error_count; i++)
    if (maint.state_errors[i] == line) return 1;
  return 0;
}

/* A line whose state word is bad, or a miss in a set with a quarantined way. */
int maint_unknown(uint64_t line, int has_entry) {
  if (maint_state_error(line)) return 1;
  return !has_entry && maint.quarantined[maint_set_of(line)] != 0;
}

void maint_resolved(uint64_t line) {
  for (int i = 0; i < maint.state_error_count; i++) {
    if (maint.state_errors[i] != line) continue;
    maint.state_errors[i] = maint.state_errors[--maint.state_error_count];
    return;
  }
}

/* The testbench made the state word of the way holding this line uncorrectable. */
void lhn_home_state_error(long long line) {
  uint64_t value = (uint64_t)line & ((1ULL << 42) - 1);
  if (maint_state_error(value)) return;
  if (maint.state_error_count == MAX_LINES) {
    home_error("more than %d lines with a bad state word", MAX_LINES);
    return;
  }
  maint.state_errors[maint.state_error_count++] = value;
}

/* The testbench made a tag word of this set uncorrectable. The line that way held, if any, loses its entry. */
void lhn_home_quarantine(int set, long long lost_line, int lost) {
  if (set < 0 || set >= MAX_SETS) return;
  maint.quarantined[set]++;
  if (lost) home_forget_entry((uint64_t)lost_line & ((1ULL << 42) - 1));
  home_quarantine_in_flight(set);
}

/* For the inclusion check: a line that may be held without an entry. */
int lhn_home_presence_unknown(long long line) {
  uint64_t value = (uint64_t)line & ((1ULL << 42) - 1);
  return maint_state_error(value) || maint.quarantined[maint_set_of(value)] != 0;
}

void lhn_home_maint_report(void) {
  int sets = 0;
  for (int s = 0; s < MAX_SETS; s++) sets += maint.quarantined[s] != 0;
  printf("LHN-HOME removal: %lld removals, %lld agents out, %d sets with a quarantined way, %d bad state words open\n",
         maint.removals, maint.outs, sets, maint.state_error_count);
  fflush(stdout);
}
