#ifndef LHN_MODEL_H
#define LHN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Line values cross the interface as sixteen 32-bit words, word 0 holding
 * bits 31:0 of the line (the DPI layout of bit [511:0]). Lines are the
 * 42-bit line address, states and opcodes use the lhn_pkg encodings. */

#define LHN_MODEL_AGENTS 32
#define LHN_MODEL_LINE_WORDS 16

/* STATES AND OPCODES */
enum {
  LHN_ST_I = 0,
  LHN_ST_S = 1,
  LHN_ST_E = 2,
  LHN_ST_M = 3,
  LHN_ST_O = 4
};

enum {
  LHN_REQ_READ_SHARED = 0,
  LHN_REQ_READ_UNIQUE = 1,
  LHN_REQ_UPGRADE = 2,
  LHN_REQ_WRITE_BACK = 3,
  LHN_REQ_EVICT = 4,
  LHN_REQ_ATOMIC = 5
};

enum {
  LHN_SNP_SHARED = 0,
  LHN_SNP_SHARED_FWD = 1,
  LHN_SNP_UNIQUE = 2,
  LHN_SNP_UNIQUE_FWD = 3,
  LHN_SNP_DATA = 4,
  LHN_SNP_INVALIDATE = 5
};

enum { LHN_RSP_COMP = 0, LHN_RSP_GO_WRITE = 1, LHN_RSP_RETRY = 2, LHN_RSP_CREDIT_GRANT = 3, LHN_RSP_COMP_ERR = 4 };

enum { LHN_FS_INVALID = 0, LHN_FS_SHARED = 1, LHN_FS_UNIQUE = 2, LHN_FS_OWNED = 3 };

enum { LHN_ANSWER_RESP = 0, LHN_ANSWER_FWDED = 1, LHN_ANSWER_DATA = 2 };

/* SETUP */
void lhn_model_configure(int num_agents, int moesi, int direct_transfer, int filter_sets);
void lhn_model_reset(void);
void lhn_model_cycle(long long cycle);
void lhn_model_max_prints(int count);

/* AGENT EVENTS */
void lhn_model_agent_request(int agent, long long line, int op);
void lhn_model_agent_state(int agent, long long line, int state);
void lhn_model_agent_store(int agent, long long line, const uint32_t *value);
void lhn_model_agent_load(int agent, long long line, const uint32_t *value);
void lhn_model_agent_fill(int agent, long long line, const uint32_t *value, int granted);
void lhn_model_agent_comp(int agent, long long line, int granted);
void lhn_model_home_store(long long line, const uint32_t *value);

/* MEMORY AND DMA EVENTS */
void lhn_model_mem_write(long long line, const uint32_t *value, long long strb);
void lhn_model_mem_write_wuser(long long line, const uint32_t *value, long long strb, int poison);
void lhn_model_dirty_data(long long line, int poison);
void lhn_model_dma_write(long long line, const uint32_t *value, long long strb);
void lhn_model_dma_read(long long line, const uint32_t *value, long long strb, long long issue_cycle);
void lhn_model_dma_write_id(long long line, const uint32_t *value, long long strb, int id, int seq);

/* SAME-ID ORDER OF DMA WRITES (lhn_dma.c) */
void lhn_dma_reset(void);
void lhn_dma_cycle(long long cycle);
void lhn_dma_write_issued(int id, int seq, long long line);
void lhn_dma_performed(uint64_t line, uint32_t version, int id, int seq);
void lhn_dma_observed(uint64_t line, uint32_t version);
int lhn_dma_write_performed(int id, int seq);
int lhn_dma_final_check(void);
void lhn_home_dma_strobes(long long line, long long strb);
int lhn_dma_strobes_take(uint64_t line, uint64_t strb);
int lhn_dma_strobes_only(uint64_t line, uint64_t *strb);
void lhn_dma_strobes_merged(uint64_t line);
void lhn_dma_merge_wuser(uint64_t line, uint64_t dma_strb, int waiting, int dirty_poison, int wuser);

/* RESULTS */
void lhn_model_error(const char *what);
int lhn_model_errors(void);
int lhn_model_final_check(void);

/* QUERIES */
int lhn_model_state_of(int agent, long long line);
int lhn_model_moesi_seen(void);
int lhn_model_direct_transfer_seen(void);
int lhn_model_line_count(void);
void lhn_model_line_get(int index, long long *line, int *holders);
void lhn_model_latest(long long line, uint32_t *value);
void lhn_model_initial(long long line, uint32_t *value);

/* HOME MODEL, FED BY THE PORT MONITOR */
void lhn_home_configure(int num_agents, int filter_sets);
void lhn_home_trackers(int num_trackers);
void lhn_home_reset(void);
void lhn_home_cycle(long long cycle);
void lhn_home_mode(int moesi, int direct_transfer);
void lhn_home_policy(int policy);
void lhn_home_request(int agent, int txn, int op, long long line);
void lhn_home_atomic(int agent, int txn, int atomic_op, int size_log2, int offset);
void lhn_home_snoop(int htrk, int tgt, int op, long long line, int keep_dirty, int fwd_agent, int fwd_txn);
void lhn_home_answer(int src, int htrk, int kind, int state, int dirty, int fwded);
void lhn_home_response(int tgt, int txn, int htrk, int op, int state);
void lhn_home_installed(int tgt, int txn, int installed);
void lhn_home_data(int tgt, int txn, int htrk, int state, int idx);
void lhn_home_comp_ack(int src, int htrk);
void lhn_home_write_data(int src, int htrk, int cancel, int idx);
void lhn_home_flush(void);
void lhn_home_mem_read(int id, long long line);
void lhn_home_mem_write(int id, long long line);
void lhn_home_mem_b(int id);
void lhn_home_mem_data(int id);
void lhn_home_mem_strobes(int id, long long strb, int poison);
void lhn_home_dma(int kind, long long line);
int lhn_home_tracker_dma(int htrk);
int lhn_home_check_due(long long *line, int all);
void lhn_home_filter(long long line, int found, int evicting, int fstate, int owner, long long presence);
int lhn_home_final_check(void);
void lhn_home_cover_report(void);
int lhn_home_errors(void);
long long lhn_home_policy_checks(void);
long long lhn_home_flag_checks(void);
int lhn_home_set_view_due(long long *line);
void lhn_home_set_view(long long line, int marked);

/* AGENT REMOVAL AND FILTER ERRORS, FOR THE HOME MODEL */
void lhn_home_agent_enable(long long mask);
int lhn_home_agent_out(int agent);
int lhn_home_agent_status(int agent);
void lhn_home_state_error(long long line);
void lhn_home_quarantine(int set, long long lost_line, int lost);
int lhn_home_presence_unknown(long long line);
void lhn_home_maint_report(void);
void lhn_model_agent_comp_err(int agent, long long line);

#ifdef __cplusplus
}
#endif

#endif
