#ifndef LHN_MAINT_H
#define LHN_MAINT_H

#include <stdint.h>

/* Agent removal and unknown presence, shared by the home model and its maintenance part. */

enum { MAINT_AGENT_ON = 0, MAINT_AGENT_REMOVING = 1, MAINT_AGENT_OUT = 2 };
enum { MAINT_SERVE = 0, MAINT_REFUSE = 1, MAINT_EITHER = 2 };

void maint_configure(int num_agents, int filter_sets);
void maint_reset(void);
void maint_cycle(long long cycle);
void maint_request(int agent, int txn, int op);
int maint_refusal(int agent, int txn, int op);
uint32_t maint_everyone(void);
uint32_t maint_everyone_at(long long cycle);
uint32_t maint_everyone_edge(long long cycle);
uint32_t maint_removing(void);
int maint_is_out(int agent);
int maint_unknown(uint64_t line, int has_entry);
int maint_state_error(uint64_t line);
void maint_resolved(uint64_t line);
int maint_set_of(uint64_t line);
int maint_quarantined_ways(int set);

/* From the home model */
int home_agent_busy(int agent);
void home_forget_entry(uint64_t line);
void home_quarantine_in_flight(int set);
void home_error(const char *format, ...);

#endif
