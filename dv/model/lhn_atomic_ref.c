#include "lhn_atomic_ref.h"

#include <stdio.h>
#include <string.h>

#include "lhn_model.h"

#define CAS_COMPARE_BYTE 16
#define PENDING_MAX 256
#define POISON_MAX 64
#define ALL_POISON 0xFu

/* VALUES AT THE OPERAND SIZE */
static uint64_t get_le(const uint8_t *bytes, int count) {
  uint64_t value = 0;
  for (int b = count - 1; b >= 0; b--) value = (value << 8) | bytes[b];
  return value;
}

static void put_le(uint8_t *bytes, int count, uint64_t value) {
  for (int b = 0; b < count; b++) {
    bytes[b] = (uint8_t)value;
    value >>= 8;
  }
}

static uint64_t size_mask(int bytes) { return bytes == 8 ? ~0ULL : (1ULL << (8 * bytes)) - 1; }

/* Sign-extend a value of the given byte count to 64 bits. */
static int64_t as_signed(uint64_t value, int bytes) {
  if (bytes == 8) return (int64_t)value;
  uint64_t sign = 1ULL << (8 * bytes - 1);
  return (int64_t)((value ^ sign) - sign);
}

static uint64_t arithmetic(int op, uint64_t target, uint64_t operand, int bytes) {
  switch (op) {
    case LHN_AOP_ADD:
      return (target + operand) & size_mask(bytes);
    case LHN_AOP_AND:
      return target & operand;
    case LHN_AOP_OR:
      return target | operand;
    case LHN_AOP_XOR:
      return target ^ operand;
    case LHN_AOP_SMIN:
      return as_signed(operand, bytes) < as_signed(target, bytes) ? operand : target;
    case LHN_AOP_SMAX:
      return as_signed(operand, bytes) > as_signed(target, bytes) ? operand : target;
    case LHN_AOP_UMIN:
      return operand < target ? operand : target;
    case LHN_AOP_UMAX:
      return operand > target ? operand : target;
    default:
      return operand; /* SWAP */
  }
}

/* COMPUTATION */
int lhn_atomic_legal(int op, int size_log2, int offset) {
  int max_log2 = op == LHN_AOP_CAS ? 4 : 3;
  if (op < LHN_AOP_ADD || op > LHN_AOP_CAS) return 0;
  if (size_log2 < 0 || size_log2 > max_log2) return 0;
  return (offset & ((1 << size_log2) - 1)) == 0;
}

/* Poison bits of the 64-bit words that hold bytes first to first+count-1. */
static unsigned words_of(int first, int count) {
  unsigned mask = 0;
  for (int b = first; b < first + count; b++) mask |= 1u << (b / 8);
  return mask;
}

void lhn_atomic_compute(const lhn_atomic_flit_t *target, const lhn_atomic_flit_t *operand, int op, int size_log2,
                        int offset, lhn_atomic_result_t *result) {
  memset(result, 0, sizeof(*result));
  result->line = *target;
  result->line.poison &= ALL_POISON;
  result->legal = lhn_atomic_legal(op, size_log2, offset);
  if (!result->legal) return;

  int bytes = 1 << size_log2;
  int at = offset % LHN_ATOMIC_FLIT_BYTES;
  const uint8_t *old = &target->data[at];
  memcpy(result->old.data, old, (size_t)bytes);

  /* A poisoned target word or read operand word: no update, and the whole response is poisoned */
  unsigned operand_words = words_of(0, bytes);
  if (op == LHN_AOP_CAS) operand_words |= words_of(CAS_COMPARE_BYTE, bytes);
  if ((target->poison & words_of(at, bytes)) || (operand->poison & operand_words)) {
    result->old.poison = ALL_POISON;
    return;
  }

  uint8_t *store = &result->line.data[at];
  if (op == LHN_AOP_CAS) {
    if (memcmp(old, &operand->data[CAS_COMPARE_BYTE], (size_t)bytes) == 0) memcpy(store, operand->data, (size_t)bytes);
  } else {
    uint64_t value = arithmetic(op, get_le(old, bytes), get_le(operand->data, bytes), bytes);
    put_le(store, bytes, value);
  }
  result->applied = 1;
}

/* FLITS AS DPI WORDS */
void lhn_atomic_from_words(const uint32_t *words, unsigned poison, lhn_atomic_flit_t *flit) {
  for (int b = 0; b < LHN_ATOMIC_FLIT_BYTES; b++) flit->data[b] = (uint8_t)(words[b / 4] >> (8 * (b % 4)));
  flit->poison = poison & ALL_POISON;
}

void lhn_atomic_to_words(const lhn_atomic_flit_t *flit, uint32_t *words) {
  memset(words, 0, sizeof(uint32_t) * LHN_ATOMIC_FLIT_BYTES / 4);
  for (int b = 0; b < LHN_ATOMIC_FLIT_BYTES; b++) words[b / 4] |= (uint32_t)flit->data[b] << (8 * (b % 4));
}

/* UNIT BENCH */
int lhn_atomic_ref_flit(const uint32_t *target, int target_poison, const uint32_t *operand, int operand_poison, int op,
                        int size_log2, int offset, uint32_t *line, int *line_poison, uint32_t *old, int *old_poison,
                        int *applied) {
  lhn_atomic_flit_t target_flit;
  lhn_atomic_flit_t operand_flit;
  lhn_atomic_result_t result;
  lhn_atomic_from_words(target, (unsigned)target_poison, &target_flit);
  lhn_atomic_from_words(operand, (unsigned)operand_poison, &operand_flit);
  lhn_atomic_compute(&target_flit, &operand_flit, op, size_log2, offset, &result);
  lhn_atomic_to_words(&result.line, line);
  lhn_atomic_to_words(&result.old, old);
  *line_poison = (int)result.line.poison;
  *old_poison = (int)result.old.poison;
  *applied = result.applied;
  return result.legal;
}

/* SELF-TEST */
/* Expected values below are written out by hand, not derived from the code above. */
typedef struct {
  const char *name;
  int op;
  int size_log2;
  int offset;
  uint64_t target;  /* at the offset, little-endian */
  uint64_t operand; /* at byte 0 */
  uint64_t compare; /* at byte 16, CAS only */
  uint64_t stored;  /* expected at the offset afterwards */
} corner_t;

static const corner_t corners[] = {
    {"ADD 1 byte wraps", LHN_AOP_ADD, 0, 5, 0xFF, 0x01, 0, 0x00},
    {"ADD 1 byte 0x7F+1", LHN_AOP_ADD, 0, 31, 0x7F, 0x01, 0, 0x80},
    {"ADD 2 bytes carry into high byte", LHN_AOP_ADD, 1, 6, 0x00FF, 0x0001, 0, 0x0100},
    {"ADD 2 bytes wraps", LHN_AOP_ADD, 1, 30, 0xFFFF, 0x0002, 0, 0x0001},
    {"ADD 4 bytes wraps", LHN_AOP_ADD, 2, 4, 0xFFFFFFFF, 0x00000001, 0, 0x00000000},
    {"ADD 4 bytes carry chain", LHN_AOP_ADD, 2, 28, 0x0FFFFFFF, 0x00000001, 0, 0x10000000},
    {"ADD 8 bytes carry across the halves", LHN_AOP_ADD, 3, 8, 0x00000000FFFFFFFFULL, 1, 0, 0x0000000100000000ULL},
    {"ADD 8 bytes full carry chain", LHN_AOP_ADD, 3, 24, 0xFFFFFFFFFFFFFFFFULL, 1, 0, 0},
    {"ADD 8 bytes -1 + -1", LHN_AOP_ADD, 3, 0, 0xFFFFFFFFFFFFFFFFULL, 0xFFFFFFFFFFFFFFFFULL, 0, 0xFFFFFFFFFFFFFFFEULL},
    {"ADD 8 bytes high half only", LHN_AOP_ADD, 3, 16, 0x7FFFFFFF00000000ULL, 0x0000000100000000ULL, 0,
     0x8000000000000000ULL},
    {"AND 8 bytes", LHN_AOP_AND, 3, 0, 0xF0F0F0F0F0F0F0F0ULL, 0xFF00FF00FF00FF00ULL, 0, 0xF000F000F000F000ULL},
    {"OR 2 bytes", LHN_AOP_OR, 1, 2, 0x1200, 0x0034, 0, 0x1234},
    {"XOR 4 bytes", LHN_AOP_XOR, 2, 12, 0xAAAAAAAA, 0xFFFFFFFF, 0, 0x55555555},
    {"SMIN 1 byte -1 against 0", LHN_AOP_SMIN, 0, 3, 0x00, 0xFF, 0, 0xFF},
    {"SMIN 1 byte min against max", LHN_AOP_SMIN, 0, 9, 0x7F, 0x80, 0, 0x80},
    {"SMAX 1 byte -1 against 0", LHN_AOP_SMAX, 0, 3, 0x00, 0xFF, 0, 0x00},
    {"SMAX 2 bytes min against max", LHN_AOP_SMAX, 1, 4, 0x8000, 0x7FFF, 0, 0x7FFF},
    {"SMIN 4 bytes min", LHN_AOP_SMIN, 2, 20, 0x00000001, 0x80000000, 0, 0x80000000},
    {"SMAX 8 bytes -1 against 1", LHN_AOP_SMAX, 3, 8, 0xFFFFFFFFFFFFFFFFULL, 1, 0, 1},
    {"SMIN 8 bytes min against max", LHN_AOP_SMIN, 3, 0, 0x7FFFFFFFFFFFFFFFULL, 0x8000000000000000ULL, 0,
     0x8000000000000000ULL},
    {"SMAX 8 bytes sign in the high half only", LHN_AOP_SMAX, 3, 24, 0x80000000FFFFFFFFULL, 0x00000000FFFFFFFEULL, 0,
     0x00000000FFFFFFFEULL},
    {"UMIN 1 byte 0xFF against 1", LHN_AOP_UMIN, 0, 0, 0xFF, 0x01, 0, 0x01},
    {"UMAX 2 bytes 0x8000 against 0x7FFF", LHN_AOP_UMAX, 1, 0, 0x7FFF, 0x8000, 0, 0x8000},
    {"UMIN 4 bytes", LHN_AOP_UMIN, 2, 8, 0x80000000, 0x7FFFFFFF, 0, 0x7FFFFFFF},
    {"UMAX 8 bytes -1 against 0", LHN_AOP_UMAX, 3, 16, 0, 0xFFFFFFFFFFFFFFFFULL, 0, 0xFFFFFFFFFFFFFFFFULL},
    {"UMIN 8 bytes low halves differ only", LHN_AOP_UMIN, 3, 0, 0x0000000100000000ULL, 0x00000000FFFFFFFFULL, 0,
     0x00000000FFFFFFFFULL},
    {"UMAX 8 bytes high halves decide", LHN_AOP_UMAX, 3, 8, 0x00000001FFFFFFFFULL, 0x0000000200000000ULL, 0,
     0x0000000200000000ULL},
    {"SWAP 1 byte", LHN_AOP_SWAP, 0, 17, 0x5A, 0xA5, 0, 0xA5},
    {"SWAP 8 bytes", LHN_AOP_SWAP, 3, 24, 0x0123456789ABCDEFULL, 0xFEDCBA9876543210ULL, 0, 0xFEDCBA9876543210ULL},
    {"CAS 1 byte equal", LHN_AOP_CAS, 0, 7, 0x11, 0x22, 0x11, 0x22},
    {"CAS 1 byte not equal", LHN_AOP_CAS, 0, 7, 0x11, 0x22, 0x12, 0x11},
    {"CAS 2 bytes equal", LHN_AOP_CAS, 1, 14, 0xBEEF, 0xCAFE, 0xBEEF, 0xCAFE},
    {"CAS 4 bytes differs in the top byte", LHN_AOP_CAS, 2, 0, 0x80000000, 0x1, 0x00000000, 0x80000000},
    {"CAS 8 bytes equal", LHN_AOP_CAS, 3, 8, 0xFFFFFFFFFFFFFFFFULL, 0, 0xFFFFFFFFFFFFFFFFULL, 0},
    {"CAS 8 bytes differs in the high half", LHN_AOP_CAS, 3, 8, 0x0000000100000000ULL, 7, 0x0000000000000000ULL,
     0x0000000100000000ULL},
};

static int self_failures;
static int self_cases;

static void fail(int verbose, const char *name, const char *what) {
  self_failures++;
  if (verbose) printf("ATOMIC-REF self-test FAIL %s: %s\n", name, what);
}

/* Flit with a byte pattern that differs at every position, so a stray write shows. */
static void background(lhn_atomic_flit_t *flit, uint8_t seed) {
  for (int b = 0; b < LHN_ATOMIC_FLIT_BYTES; b++) flit->data[b] = (uint8_t)(seed + 37 * b);
  flit->poison = 0;
}

static void check_corner(int verbose, const corner_t *c) {
  lhn_atomic_flit_t target;
  lhn_atomic_flit_t operand;
  lhn_atomic_result_t result;
  int bytes = 1 << c->size_log2;
  background(&target, 0x11);
  background(&operand, 0xC3);
  put_le(&target.data[c->offset], bytes, c->target);
  put_le(operand.data, bytes, c->operand);
  put_le(&operand.data[CAS_COMPARE_BYTE], bytes, c->compare);
  lhn_atomic_compute(&target, &operand, c->op, c->size_log2, c->offset, &result);
  self_cases++;

  if (!result.legal || !result.applied) fail(verbose, c->name, "not applied");
  if (get_le(&result.line.data[c->offset], bytes) != c->stored) fail(verbose, c->name, "wrong stored value");
  for (int b = 0; b < LHN_ATOMIC_FLIT_BYTES; b++)
    if ((b < c->offset || b >= c->offset + bytes) && result.line.data[b] != target.data[b])
      fail(verbose, c->name, "byte outside the target changed");
  if (get_le(result.old.data, bytes) != c->target) fail(verbose, c->name, "wrong old value");
  for (int b = bytes; b < LHN_ATOMIC_FLIT_BYTES; b++)
    if (result.old.data[b] != 0) fail(verbose, c->name, "response not zero above the size");
  if (result.old.poison != 0 || result.line.poison != 0) fail(verbose, c->name, "poison set");
}

static void check_cas16(int verbose) {
  lhn_atomic_flit_t target;
  lhn_atomic_flit_t operand;
  lhn_atomic_result_t result;
  background(&target, 0x40);
  background(&operand, 0x90);
  memcpy(&operand.data[CAS_COMPARE_BYTE], &target.data[16], 16);
  lhn_atomic_compute(&target, &operand, LHN_AOP_CAS, 4, 16, &result);
  self_cases += 2;
  if (!result.applied || memcmp(&result.line.data[16], operand.data, 16) != 0 ||
      memcmp(result.line.data, target.data, 16) != 0)
    fail(verbose, "CAS 16 bytes equal", "wrong line");
  if (memcmp(result.old.data, &target.data[16], 16) != 0) fail(verbose, "CAS 16 bytes equal", "wrong old value");

  operand.data[CAS_COMPARE_BYTE + 15] ^= 0x80;
  lhn_atomic_compute(&target, &operand, LHN_AOP_CAS, 4, 16, &result);
  if (memcmp(result.line.data, target.data, LHN_ATOMIC_FLIT_BYTES) != 0)
    fail(verbose, "CAS 16 bytes top bit differs", "line changed");
  if (memcmp(result.old.data, &target.data[16], 16) != 0)
    fail(verbose, "CAS 16 bytes top bit differs", "wrong old value");
}

static void check_poison(int verbose) {
  lhn_atomic_flit_t target;
  lhn_atomic_flit_t operand;
  lhn_atomic_result_t result;
  background(&target, 0x05);
  background(&operand, 0x77);
  self_cases += 3;

  /* target word 2 poisoned, 8-byte ADD at byte 16 */
  target.poison = 0x4;
  lhn_atomic_compute(&target, &operand, LHN_AOP_ADD, 3, 16, &result);
  if (result.applied || memcmp(result.line.data, target.data, LHN_ATOMIC_FLIT_BYTES) != 0 ||
      result.line.poison != 0x4)
    fail(verbose, "poisoned target word", "line changed");
  if (result.old.poison != 0xF) fail(verbose, "poisoned target word", "response not fully poisoned");

  /* another word poisoned: applied, poison kept */
  target.poison = 0x9;
  lhn_atomic_compute(&target, &operand, LHN_AOP_SWAP, 2, 20, &result);
  if (!result.applied || result.line.poison != 0x9 || result.old.poison != 0)
    fail(verbose, "poison outside the target", "wrong result");

  /* 16-byte CAS reads two words, the upper one poisoned */
  target.poison = 0x2;
  lhn_atomic_compute(&target, &operand, LHN_AOP_CAS, 4, 0, &result);
  if (result.applied || result.old.poison != 0xF) fail(verbose, "poisoned upper word of a CAS", "applied");

  /* operand words: read ones block the update, the others are ignored */
  static const struct {
    const char *name;
    int op;
    int size_log2;
    unsigned poison;
    int applied;
  } operand_cases[] = {
      {"ADD operand word 0 poisoned", LHN_AOP_ADD, 3, 0x1, 0},
      {"SWAP operand word 1 poisoned", LHN_AOP_SWAP, 3, 0x2, 1},
      {"UMAX operand words 1 to 3 poisoned", LHN_AOP_UMAX, 2, 0xE, 1},
      {"CAS 8 compare word poisoned", LHN_AOP_CAS, 3, 0x4, 0},
      {"CAS 4 word 3 poisoned", LHN_AOP_CAS, 2, 0x8, 1},
      {"CAS 4 word 1 poisoned", LHN_AOP_CAS, 2, 0x2, 1},
      {"CAS 16 word 3 poisoned", LHN_AOP_CAS, 4, 0x8, 0},
      {"CAS 16 word 1 poisoned", LHN_AOP_CAS, 4, 0x2, 0},
  };
  target.poison = 0;
  for (size_t i = 0; i < sizeof(operand_cases) / sizeof(operand_cases[0]); i++) {
    self_cases++;
    operand.poison = operand_cases[i].poison;
    lhn_atomic_compute(&target, &operand, operand_cases[i].op, operand_cases[i].size_log2, 0, &result);
    if (result.applied != operand_cases[i].applied ||
        result.old.poison != (operand_cases[i].applied ? 0u : ALL_POISON) || result.line.poison != 0)
      fail(verbose, operand_cases[i].name, "wrong poison outcome");
    if (!result.applied && memcmp(result.line.data, target.data, LHN_ATOMIC_FLIT_BYTES) != 0)
      fail(verbose, operand_cases[i].name, "line changed");
  }
}

static void check_legality(int verbose) {
  static const struct {
    int op;
    int size_log2;
    int offset;
    int legal;
  } table[] = {
      {LHN_AOP_ADD, 0, 63, 1}, {LHN_AOP_ADD, 1, 1, 0},  {LHN_AOP_ADD, 2, 2, 0},  {LHN_AOP_ADD, 3, 4, 0},
      {LHN_AOP_ADD, 3, 56, 1}, {LHN_AOP_ADD, 4, 0, 0},  {LHN_AOP_SWAP, 4, 0, 0}, {LHN_AOP_CAS, 4, 48, 1},
      {LHN_AOP_CAS, 4, 8, 0},  {LHN_AOP_CAS, 5, 0, 0},  {LHN_AOP_CAS, 7, 0, 0},  {10, 0, 0, 0},
      {15, 2, 0, 0},           {LHN_AOP_UMAX, 6, 0, 0}, {LHN_AOP_SMIN, 2, 36, 1},
  };
  for (size_t i = 0; i < sizeof(table) / sizeof(table[0]); i++) {
    self_cases++;
    if (lhn_atomic_legal(table[i].op, table[i].size_log2, table[i].offset) != table[i].legal) {
      char what[80];
      snprintf(what, sizeof(what), "op %d size %d offset %d", table[i].op, table[i].size_log2, table[i].offset);
      fail(verbose, "legality", what);
    }
  }
}

int lhn_atomic_self_test(int verbose) {
  self_failures = 0;
  self_cases = 0;
  for (size_t i = 0; i < sizeof(corners) / sizeof(corners[0]); i++) check_corner(verbose, &corners[i]);
  check_cas16(verbose);
  check_poison(verbose);
  check_legality(verbose);
  if (verbose)
    printf("ATOMIC-REF self-test: %d corner cases, %d failures\n", self_cases, self_failures);
  return self_failures;
}

/* TOP LEVEL */
typedef struct {
  int valid;
  int agent;
  long long line;
  int idx;
  lhn_atomic_flit_t old;
} pending_t;

typedef struct {
  long long line;
  unsigned mask; /* eight words of the line */
} poison_t;

static pending_t pending[PENDING_MAX];
static poison_t poisoned[POISON_MAX];
static int poison_count;
static long long counts[5]; /* issued, applied, poisoned, CompErr, results checked */

static void model_error(const char *format, int agent, long long line, const char *detail) {
  char text[256];
  snprintf(text, sizeof(text), format, agent, (unsigned long long)line, detail);
  lhn_model_error(text);
}

void lhn_atomic_model_reset(void) {
  memset(pending, 0, sizeof(pending));
  poison_count = 0;
  memset(counts, 0, sizeof(counts));
}

void lhn_atomic_model_poison(long long line, int mask) {
  for (int i = 0; i < poison_count; i++) {
    if (poisoned[i].line == line) {
      poisoned[i].mask = (unsigned)mask & 0xFFu;
      return;
    }
  }
  if (poison_count == POISON_MAX) {
    lhn_model_error("atomic model: too many poisoned lines");
    return;
  }
  poisoned[poison_count].line = line;
  poisoned[poison_count].mask = (unsigned)mask & 0xFFu;
  poison_count++;
}

static unsigned line_poison(long long line) {
  for (int i = 0; i < poison_count; i++)
    if (poisoned[i].line == line) return poisoned[i].mask;
  return 0;
}

static pending_t *find_pending(int agent, long long line) {
  for (int i = 0; i < PENDING_MAX; i++)
    if (pending[i].valid && pending[i].agent == agent && pending[i].line == line) return &pending[i];
  return NULL;
}

/* The atomic is performed when its requester gets GoWrite: the home then holds the line
 * alone, and the previous transaction on the line has released it. */
int lhn_atomic_model_issue(int agent, long long line, int op, int size_log2, int offset, const uint32_t *operand,
                           int operand_poison) {
  uint32_t words[LHN_MODEL_LINE_WORDS];
  lhn_atomic_flit_t target;
  lhn_atomic_flit_t operand_flit;
  lhn_atomic_result_t result;
  int idx = (offset >> 5) & 1;

  if (!lhn_atomic_legal(op, size_log2, offset)) {
    char detail[64];
    snprintf(detail, sizeof(detail), "op %d size %d offset %d", op, size_log2, offset);
    model_error("atomic: agent %d line 0x%011llx got GoWrite for an illegal atomic (%s)", agent, line, detail);
    return 0;
  }
  if (find_pending(agent, line)) {
    model_error("atomic: agent %d line 0x%011llx issued a second atomic on the line%s", agent, line, "");
    return 0;
  }

  lhn_model_latest(line, words);
  lhn_atomic_from_words(&words[8 * idx], line_poison(line) >> (4 * idx), &target);
  lhn_atomic_from_words(operand, (unsigned)operand_poison, &operand_flit);
  lhn_atomic_compute(&target, &operand_flit, op, size_log2, offset, &result);
  lhn_atomic_to_words(&result.line, &words[8 * idx]);
  lhn_model_home_store(line, words);

  for (int i = 0; i < PENDING_MAX; i++) {
    if (pending[i].valid) continue;
    pending[i].valid = 1;
    pending[i].agent = agent;
    pending[i].line = line;
    pending[i].idx = idx;
    pending[i].old = result.old;
    counts[0]++;
    if (result.applied) counts[1]++;
    if (result.old.poison) counts[2]++;
    return 1;
  }
  lhn_model_error("atomic model: pending table full");
  return 0;
}

void lhn_atomic_model_comp_err(int agent, long long line, int op, int size_log2, int offset) {
  counts[3]++;
  if (lhn_atomic_legal(op, size_log2, offset)) {
    char detail[64];
    snprintf(detail, sizeof(detail), "op %d size %d offset %d", op, size_log2, offset);
    model_error("atomic: agent %d line 0x%011llx got CompErr for a legal atomic (%s)", agent, line, detail);
  }
}

void lhn_atomic_model_result(int agent, long long line, int idx, const uint32_t *data, int poison) {
  pending_t *expected = find_pending(agent, line);
  lhn_atomic_flit_t seen;
  if (!expected) {
    model_error("atomic: agent %d line 0x%011llx got an atomic result with no operand sent%s", agent, line, "");
    return;
  }
  expected->valid = 0;
  counts[4]++;
  lhn_atomic_from_words(data, (unsigned)poison, &seen);

  if (idx != expected->idx) model_error("atomic: agent %d line 0x%011llx CompData idx %s", agent, line, "wrong");
  if (seen.poison != expected->old.poison) {
    char detail[64];
    snprintf(detail, sizeof(detail), "poison %x, expected %x", seen.poison, expected->old.poison);
    model_error("atomic: agent %d line 0x%011llx CompData %s", agent, line, detail);
  }

  /* Poisoned data has no defined value */
  if (expected->old.poison) return;
  for (int b = 0; b < LHN_ATOMIC_FLIT_BYTES; b++) {
    if (seen.data[b] != expected->old.data[b]) {
      char detail[96];
      snprintf(detail, sizeof(detail), "byte %d is 0x%02x, expected 0x%02x", b, seen.data[b], expected->old.data[b]);
      model_error("atomic: agent %d line 0x%011llx old value %s", agent, line, detail);
      return;
    }
  }
}

int lhn_atomic_model_final_check(void) {
  int left = 0;
  for (int i = 0; i < PENDING_MAX; i++) {
    if (!pending[i].valid) continue;
    left++;
    model_error("atomic: agent %d line 0x%011llx %s", pending[i].agent, pending[i].line, "never got its result");
  }
  printf("ATOMIC-REF final check: %lld issued, %lld applied, %lld poisoned, %lld CompErr, %lld results checked\n",
         counts[0], counts[1], counts[2], counts[3], counts[4]);
  return left;
}

long long lhn_atomic_model_count(int which) { return which >= 0 && which < 5 ? counts[which] : 0; }
