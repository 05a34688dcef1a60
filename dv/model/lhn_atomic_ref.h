#ifndef LHN_ATOMIC_REF_H
#define LHN_ATOMIC_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LHN_ATOMIC_FLIT_BYTES 32
#define LHN_ATOMIC_FLIT_WORDS 4 /* 64-bit poison granules */

/* OPERATIONS (lhn_atomic_op_e) */
enum {
  LHN_AOP_ADD = 0,
  LHN_AOP_AND = 1,
  LHN_AOP_OR = 2,
  LHN_AOP_XOR = 3,
  LHN_AOP_SMIN = 4,
  LHN_AOP_SMAX = 5,
  LHN_AOP_UMIN = 6,
  LHN_AOP_UMAX = 7,
  LHN_AOP_SWAP = 8,
  LHN_AOP_CAS = 9
};

/* Byte b of a flit is data[b]. Poison bit w covers bytes 8w to 8w+7. */
typedef struct {
  uint8_t data[LHN_ATOMIC_FLIT_BYTES];
  unsigned poison;
} lhn_atomic_flit_t;

typedef struct {
  int legal;       /* encoding and alignment allowed, otherwise CompErr */
  int applied;     /* the target was written */
  lhn_atomic_flit_t line; /* target flit after the operation */
  lhn_atomic_flit_t old;  /* CompData payload */
} lhn_atomic_result_t;

/* COMPUTATION */
int lhn_atomic_legal(int op, int size_log2, int offset);
void lhn_atomic_compute(const lhn_atomic_flit_t *target, const lhn_atomic_flit_t *operand, int op, int size_log2,
                        int offset, lhn_atomic_result_t *result);
int lhn_atomic_self_test(int verbose);

/* FLITS AS DPI WORDS (word 0 holds bits 31:0) */
void lhn_atomic_from_words(const uint32_t *words, unsigned poison, lhn_atomic_flit_t *flit);
void lhn_atomic_to_words(const lhn_atomic_flit_t *flit, uint32_t *words);

/* UNIT BENCH */
int lhn_atomic_ref_flit(const uint32_t *target, int target_poison, const uint32_t *operand, int operand_poison, int op,
                        int size_log2, int offset, uint32_t *line, int *line_poison, uint32_t *old, int *old_poison,
                        int *applied);

/* TOP LEVEL, ON THE REFERENCE MODEL'S STORE ORDER */
void lhn_atomic_model_reset(void);
void lhn_atomic_model_poison(long long line, int mask);
int lhn_atomic_model_issue(int agent, long long line, int op, int size_log2, int offset, const uint32_t *operand,
                           int operand_poison);
void lhn_atomic_model_comp_err(int agent, long long line, int op, int size_log2, int offset);
void lhn_atomic_model_result(int agent, long long line, int idx, const uint32_t *data, int poison);
int lhn_atomic_model_final_check(void);
long long lhn_atomic_model_count(int which);

#ifdef __cplusplus
}
#endif

#endif
