/* ============================================================================
 * mln_regs_hdr_test.c : register header checks for the DPI-C testbench
 * ============================================================================
 */

#include <stdint.h>
#include <string.h>

#include "mln_dcls_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Operation list
 * ============================================================================
 */

/* Operation codes, equal to the OP_* values of mln_regs_hdr_tb.sv */
enum {
  OP_READ   = 0,
  OP_WRITE  = 1,
  OP_EVENT  = 2,
  OP_STATUS = 3,
  OP_CFG    = 4,
  OP_PULSE  = 5
};

/* Recovery pulses that OP_PULSE drives, equal to the PULSE_* values */
enum {
  PULSE_ROLLBACK = 1,
  PULSE_RESTORE  = 2,
  PULSE_SWEEP    = 4
};

/* Configuration outputs that OP_CFG compares, equal to the CFG_* values */
enum {
  CFG_DEVICE_BASE_LO = 0,
  CFG_DEVICE_BASE_HI = 1,
  CFG_DEVICE_MASK_LO = 2,
  CFG_DEVICE_MASK_HI = 3,
  CFG_WEIGHT         = 4,
  CFG_BUCKET_DEPTH   = 8,
  CFG_REFILL_PERIOD  = 9,
  CFG_RETRY_WINDOW   = 10,
  CFG_SCRUB_INTERVAL = 11,
  CFG_HOLD           = 12,
  CFG_RESET_PULSES   = 16
};

#define MAX_OPS 2048

typedef struct {
  uint32_t kind;
  uint32_t arg[7];
} operation_t;

static operation_t operations[MAX_OPS];
static int         operation_count = -1;

static void add(uint32_t kind, uint32_t a, uint32_t b, uint32_t c, uint32_t d, uint32_t e,
                uint32_t f, uint32_t g) {
  operation_t *op;
  if (operation_count >= MAX_OPS) return;
  op         = &operations[operation_count++];
  op->kind   = kind;
  op->arg[0] = a;
  op->arg[1] = b;
  op->arg[2] = c;
  op->arg[3] = d;
  op->arg[4] = e;
  op->arg[5] = f;
  op->arg[6] = g;
}

/* Whole-register compare */
static void expect_read(uint32_t offset, uint32_t value) {
  add(OP_READ, offset, value, 0xFFFFFFFFu, 0, 0, 0, 0);
}

static void expect_write(uint32_t offset, uint32_t value) {
  add(OP_WRITE, offset, value, 0, 0, 0, 0, 0);
}

static void expect_refused(uint32_t offset, uint32_t value) {
  add(OP_WRITE, offset, value, 0, 1, 0, 0, 0);
}

static void expect_cfg(uint32_t field, uint32_t value) {
  add(OP_CFG, field, value, 0, 0, 0, 0, 0);
}

static void send_event(uint32_t pair, uint32_t source, uint32_t type, uint32_t syndrome,
                       uint32_t way, uint32_t set, uint64_t address) {
  add(OP_EVENT, pair, source, type, syndrome, (set << 8) | way, (uint32_t)address,
      (uint32_t)(address >> 32));
}

static void drive_status(uint32_t pair, uint32_t state, uint32_t retry, uint32_t golden,
                         uint32_t demoted, uint32_t tokens) {
  add(OP_STATUS, pair, state, retry, golden, demoted, tokens, 0);
}

/* Pulses held high for a number of cycles, one count per cycle */
static void drive_pulses(uint32_t pair, uint32_t pulses, uint32_t cycles) {
  add(OP_PULSE, pair, pulses, cycles, 0, 0, 0, 0);
}

/* ============================================================================
 * Checks
 * ============================================================================
 */

static void reset_values(void) {
  uint32_t p;
  uint32_t k;

  expect_read(MLN_ID, MLN_ID_VALUE);
  expect_read(MLN_BUILD, MLN_FIELD_SET(MLN_BUILD_NUM_PAIRS, MLN_NUM_PAIRS)
                         | MLN_FIELD_SET(MLN_BUILD_ROLLBACK_EN, 0)
                         | MLN_FIELD_SET(MLN_BUILD_SCRUBBER_EN, 0));
  expect_read(MLN_DEV_BASE_LO, MLN_DEV_BASE_LO_RESET);
  expect_read(MLN_DEV_BASE_HI, MLN_DEV_BASE_HI_RESET);
  expect_read(MLN_DEV_MASK_LO, MLN_DEV_MASK_LO_RESET);
  expect_read(MLN_DEV_MASK_HI, MLN_DEV_MASK_HI_RESET);
  expect_read(MLN_ARB_WEIGHT, MLN_ARB_WEIGHT_RESET);
  expect_read(MLN_BUCKET, MLN_BUCKET_RESET);
  expect_read(MLN_RETRY_WINDOW, MLN_RETRY_WINDOW_RESET);
  expect_read(MLN_SCRUB_INTERVAL, MLN_SCRUB_INTERVAL_RESET);

  /* The same reset values as seen by the units */
  expect_cfg(CFG_DEVICE_BASE_LO, MLN_DEV_BASE_LO_RESET);
  expect_cfg(CFG_DEVICE_BASE_HI, MLN_DEV_BASE_HI_RESET);
  expect_cfg(CFG_DEVICE_MASK_LO, MLN_DEV_MASK_LO_RESET);
  expect_cfg(CFG_DEVICE_MASK_HI, MLN_DEV_MASK_HI_RESET);
  expect_cfg(CFG_BUCKET_DEPTH, MLN_FIELD_GET(MLN_BUCKET_RESET, MLN_BUCKET_DEPTH));
  expect_cfg(CFG_REFILL_PERIOD, MLN_FIELD_GET(MLN_BUCKET_RESET, MLN_BUCKET_PERIOD));
  expect_cfg(CFG_RETRY_WINDOW, MLN_FIELD_GET(MLN_RETRY_WINDOW_RESET, MLN_RETRY_WINDOW_K));
  expect_cfg(CFG_SCRUB_INTERVAL,
             MLN_FIELD_GET(MLN_SCRUB_INTERVAL_RESET, MLN_SCRUB_INTERVAL_N));

  for (p = 0; p < MLN_NUM_PAIRS; p++) {
    expect_cfg(CFG_WEIGHT + p,
               (MLN_ARB_WEIGHT_RESET & MLN_ARB_WEIGHT_MASK(p)) >> MLN_ARB_WEIGHT_SHIFT(p));
    expect_read(MLN_PAIR_CTRL(p), 0);
    expect_read(MLN_PAIR_STATUS(p), 0);
    expect_read(MLN_RECORD_STATUS(p), 0);
    expect_read(MLN_RECORD_W0(p), 0);
    expect_read(MLN_RECORD_W1(p), 0);
    expect_read(MLN_RECORD_W2(p), 0);
    expect_read(MLN_RECORD_POP(p), 0);
    expect_read(MLN_RECOVERY(p), 0);
    for (k = 0; k < MLN_EVT_TYPES / 2; k++) expect_read(MLN_COUNTER(p, k), 0);
  }
}

static void global_fields(void) {
  uint32_t p;
  uint32_t weights;
  uint32_t bucket;

  /* Device region, with the unused high bits written as ones */
  expect_write(MLN_DEV_BASE_LO, 0x89ABCDEFu);
  expect_write(MLN_DEV_BASE_HI, 0xFFFFFF5Au);
  expect_write(MLN_DEV_MASK_LO, 0x76543210u);
  expect_write(MLN_DEV_MASK_HI, 0xFFFFFFC3u);
  expect_read(MLN_DEV_BASE_LO, 0x89ABCDEFu);
  expect_read(MLN_DEV_BASE_HI, MLN_FIELD_SET(MLN_DEV_HI, 0x5Au));
  expect_read(MLN_DEV_MASK_LO, 0x76543210u);
  expect_read(MLN_DEV_MASK_HI, MLN_FIELD_SET(MLN_DEV_HI, 0xC3u));
  expect_cfg(CFG_DEVICE_BASE_LO, 0x89ABCDEFu);
  expect_cfg(CFG_DEVICE_BASE_HI, 0x5Au);
  expect_cfg(CFG_DEVICE_MASK_LO, 0x76543210u);
  expect_cfg(CFG_DEVICE_MASK_HI, 0xC3u);

  /* Each pair's weight field, one pair at a time */
  for (p = 0; p < MLN_NUM_PAIRS; p++) {
    uint32_t q;
    weights = 0;
    for (q = 0; q < MLN_NUM_PAIRS; q++) {
      uint32_t weight = (q == p) ? MLN_ARB_WEIGHT_MAX : MLN_ARB_WEIGHT_MIN + (q % 2);
      weights |= (weight << MLN_ARB_WEIGHT_SHIFT(q)) & MLN_ARB_WEIGHT_MASK(q);
    }
    expect_write(MLN_ARB_WEIGHT, weights);
    expect_read(MLN_ARB_WEIGHT, weights);
    for (q = 0; q < MLN_NUM_PAIRS; q++) {
      expect_cfg(CFG_WEIGHT + q, (weights & MLN_ARB_WEIGHT_MASK(q)) >> MLN_ARB_WEIGHT_SHIFT(q));
    }
    expect_refused(MLN_ARB_WEIGHT, weights & ~MLN_ARB_WEIGHT_MASK(p));
    expect_refused(MLN_ARB_WEIGHT, (weights & ~MLN_ARB_WEIGHT_MASK(p))
                                   | ((MLN_ARB_WEIGHT_MAX + 1) << MLN_ARB_WEIGHT_SHIFT(p)));
    expect_read(MLN_ARB_WEIGHT, weights);
  }

  /* Bucket, window and interval at their widest values */
  bucket = MLN_FIELD_SET(MLN_BUCKET_DEPTH, 0xF) | MLN_FIELD_SET(MLN_BUCKET_PERIOD, 0x1234);
  expect_write(MLN_BUCKET, bucket);
  expect_read(MLN_BUCKET, bucket);
  expect_cfg(CFG_BUCKET_DEPTH, 0xF);
  expect_cfg(CFG_REFILL_PERIOD, 0x1234);
  expect_refused(MLN_BUCKET, MLN_FIELD_SET(MLN_BUCKET_PERIOD, 0x1234));
  expect_refused(MLN_BUCKET, MLN_FIELD_SET(MLN_BUCKET_DEPTH, 0x3));
  expect_write(MLN_RETRY_WINDOW, 0xFFFFFFFFu);
  expect_read(MLN_RETRY_WINDOW, MLN_RETRY_WINDOW_K_MASK);
  expect_cfg(CFG_RETRY_WINDOW, 0xFFFF);
  expect_write(MLN_SCRUB_INTERVAL, MLN_FIELD_SET(MLN_SCRUB_INTERVAL_N, 0xBEEF));
  expect_read(MLN_SCRUB_INTERVAL, 0xBEEFu);
  expect_cfg(CFG_SCRUB_INTERVAL, 0xBEEF);
  expect_refused(MLN_SCRUB_INTERVAL, 0xFFFF0000u);

  /* Read-only registers */
  expect_refused(MLN_ID, 0);
  expect_refused(MLN_BUILD, 0);
  expect_read(MLN_ID, MLN_ID_VALUE);
}

static void pair_fields(uint32_t p) {
  uint32_t state;
  uint32_t type;
  uint32_t sent;
  uint64_t address;

  /* Status fields, one at a time */
  for (state = MLN_PAIR_STATE_RESET; state <= MLN_PAIR_STATE_FENCED; state++) {
    uint32_t fatal = (state == MLN_PAIR_STATE_HELD) || (state == MLN_PAIR_STATE_FENCED);
    drive_status(p, state, 0, 0, 0, 0);
    expect_read(MLN_PAIR_STATUS(p), MLN_FIELD_SET(MLN_PAIR_STATUS_STATE, state)
                                    | MLN_FIELD_SET(MLN_PAIR_STATUS_IRQ_FATAL, fatal));
  }
  drive_status(p, MLN_PAIR_STATE_RUN, 3, 0, 0, 0);
  expect_read(MLN_PAIR_STATUS(p), MLN_FIELD_SET(MLN_PAIR_STATUS_STATE, MLN_PAIR_STATE_RUN)
                                  | MLN_FIELD_SET(MLN_PAIR_STATUS_RETRY_COUNT, 3));
  drive_status(p, MLN_PAIR_STATE_RUN, 0, 0, 1, 0);
  expect_read(MLN_PAIR_STATUS(p), MLN_FIELD_SET(MLN_PAIR_STATUS_STATE, MLN_PAIR_STATE_RUN)
                                  | MLN_FIELD_SET(MLN_PAIR_STATUS_DEMOTED, 1));
  drive_status(p, MLN_PAIR_STATE_RUN, 0, 0, 0, 0xA);
  expect_read(MLN_PAIR_STATUS(p), MLN_FIELD_SET(MLN_PAIR_STATUS_STATE, MLN_PAIR_STATE_RUN)
                                  | MLN_FIELD_SET(MLN_PAIR_STATUS_TOKENS, 0xA));
  drive_status(p, MLN_PAIR_STATE_RUN, 0, 1, 0, 0);
  expect_read(MLN_PAIR_STATUS(p), MLN_FIELD_SET(MLN_PAIR_STATUS_STATE, MLN_PAIR_STATE_RUN)
                                  | MLN_FIELD_SET(MLN_PAIR_STATUS_GOLDEN_UNUSABLE, 1)
                                  | MLN_FIELD_SET(MLN_PAIR_STATUS_IRQ_FATAL, 1));
  drive_status(p, MLN_PAIR_STATE_RUN, 0, 0, 0, 0);

  /* One record with every field distinct from its neighbours */
  address = 0xA5C3F0E1D2ull + p;
  send_event(p, 2, MLN_EVT_DATA_DOUBLE, 0x96, 2, 0x55, address);
  expect_read(MLN_RECORD_STATUS(p), MLN_FIELD_SET(MLN_RECORD_STATUS_COUNT, 1));
  expect_read(MLN_RECORD_W0(p), MLN_FIELD_SET(MLN_RECORD_W0_TYPE, MLN_EVT_DATA_DOUBLE)
                                | MLN_FIELD_SET(MLN_RECORD_W0_SYNDROME, 0x96)
                                | MLN_FIELD_SET(MLN_RECORD_W0_WAY, 2)
                                | MLN_FIELD_SET(MLN_RECORD_W0_SET, 0x55)
                                | MLN_FIELD_SET(MLN_RECORD_W0_PAIR, p));
  expect_read(MLN_RECORD_W1(p), (uint32_t)address);
  expect_read(MLN_RECORD_W2(p),
              MLN_FIELD_SET(MLN_RECORD_W2_ADDR_HI, (uint32_t)(address >> 32)));
  expect_read(MLN_PAIR_STATUS(p), MLN_FIELD_SET(MLN_PAIR_STATUS_STATE, MLN_PAIR_STATE_RUN)
                                  | MLN_FIELD_SET(MLN_PAIR_STATUS_IRQ_ERROR, 1));
  expect_write(MLN_RECORD_POP(p), 0);
  expect_read(MLN_RECORD_STATUS(p), 0);
  expect_read(MLN_RECORD_W0(p), 0);

  /* Each counter field gets a count equal to its type plus one */
  expect_write(MLN_PAIR_CTRL(p), MLN_FIELD_SET(MLN_PAIR_CTRL_CLR_COUNTERS, 1));
  sent = 0;
  for (type = MLN_EVT_TAG_PARITY; type < MLN_EVT_TYPES; type++) {
    uint32_t count;
    for (count = 0; count <= type; count++) send_event(p, count % 5, type, 0, 0, 0, 0);
    sent += type + 1;
  }
  for (type = MLN_EVT_NONE; type < MLN_EVT_TYPES; type += 2) {
    uint32_t low  = (type == MLN_EVT_NONE) ? 0 : type + 1;
    uint32_t high = type + 2;
    expect_read(MLN_EVT_COUNTER(p, type),
                ((low << MLN_EVT_COUNTER_SHIFT(type)) & MLN_EVT_COUNTER_MASK(type))
                | ((high << MLN_EVT_COUNTER_SHIFT(type + 1)) & MLN_EVT_COUNTER_MASK(type + 1)));
  }

  /* Queue full: four kept and the rest lost */
  expect_read(MLN_RECORD_STATUS(p),
              MLN_FIELD_SET(MLN_RECORD_STATUS_COUNT, MLN_RECORD_DEPTH)
              | MLN_FIELD_SET(MLN_RECORD_STATUS_LOST, sent - MLN_RECORD_DEPTH));
  expect_read(MLN_RECORD_W0(p), MLN_FIELD_SET(MLN_RECORD_W0_TYPE, MLN_EVT_TAG_PARITY)
                                | MLN_FIELD_SET(MLN_RECORD_W0_PAIR, p));

  /* Clear keeps records and zeroes the counts */
  expect_write(MLN_PAIR_CTRL(p), MLN_FIELD_SET(MLN_PAIR_CTRL_CLR_COUNTERS, 1));
  expect_read(MLN_PAIR_CTRL(p), 0);
  expect_read(MLN_EVT_COUNTER(p, MLN_EVT_GOLDEN_DOUBLE), 0);
  expect_read(MLN_RECORD_STATUS(p), MLN_FIELD_SET(MLN_RECORD_STATUS_COUNT, MLN_RECORD_DEPTH));
  for (type = 0; type < MLN_RECORD_DEPTH; type++) expect_write(MLN_RECORD_POP(p), 0);
  expect_read(MLN_RECORD_STATUS(p), 0);

  /* Hold and reset request */
  expect_write(MLN_PAIR_CTRL(p), MLN_FIELD_SET(MLN_PAIR_CTRL_HOLD, 1));
  expect_read(MLN_PAIR_CTRL(p), MLN_PAIR_CTRL_HOLD_MASK);
  expect_cfg(CFG_HOLD + p, 1);
  expect_cfg(CFG_RESET_PULSES + p, 0);
  expect_write(MLN_PAIR_CTRL(p), MLN_FIELD_SET(MLN_PAIR_CTRL_RESET, 1));
  expect_read(MLN_PAIR_CTRL(p), 0);
  expect_cfg(CFG_HOLD + p, 0);
  expect_cfg(CFG_RESET_PULSES + p, 1);

  /* Read-only pair registers */
  expect_refused(MLN_PAIR_STATUS(p), 0);
  expect_refused(MLN_RECORD_STATUS(p), 0);
  expect_refused(MLN_RECORD_W0(p), 0);
  expect_refused(MLN_RECORD_W1(p), 0);
  expect_refused(MLN_RECORD_W2(p), 0);
  expect_refused(MLN_COUNTER(p, 7), 0);
}

static void recovery_fields(uint32_t p) {
  uint32_t rollbacks = 3 + p;
  uint32_t restores  = 5 + 2 * p;
  uint32_t sweeps    = 0x123 + p;
  uint32_t value;

  /* Each field alone, then all three together */
  expect_read(MLN_RECOVERY(p), 0);
  drive_pulses(p, PULSE_ROLLBACK, rollbacks);
  expect_read(MLN_RECOVERY(p), MLN_FIELD_SET(MLN_RECOVERY_ROLLBACKS, rollbacks));
  drive_pulses(p, PULSE_RESTORE, restores);
  drive_pulses(p, PULSE_SWEEP, sweeps);
  value = MLN_FIELD_SET(MLN_RECOVERY_ROLLBACKS, rollbacks)
          | MLN_FIELD_SET(MLN_RECOVERY_RESTORES, restores)
          | MLN_FIELD_SET(MLN_RECOVERY_SWEEPS, sweeps);
  expect_read(MLN_RECOVERY(p), value);

  /* A pair reset request and a refused write leave the counts */
  expect_write(MLN_PAIR_CTRL(p), MLN_FIELD_SET(MLN_PAIR_CTRL_RESET, 1));
  expect_refused(MLN_RECOVERY(p), 0);
  expect_read(MLN_RECOVERY(p), value);

  /* Both 8-bit fields saturate, the sweep count goes on */
  drive_pulses(p, PULSE_ROLLBACK | PULSE_RESTORE | PULSE_SWEEP, MLN_RECOVERY_ROLLBACKS_MAX);
  expect_read(MLN_RECOVERY(p),
              MLN_FIELD_SET(MLN_RECOVERY_ROLLBACKS, MLN_RECOVERY_ROLLBACKS_MAX)
              | MLN_FIELD_SET(MLN_RECOVERY_RESTORES, MLN_RECOVERY_RESTORES_MAX)
              | MLN_FIELD_SET(MLN_RECOVERY_SWEEPS, sweeps + MLN_RECOVERY_ROLLBACKS_MAX));

  /* Cleared with the event counters */
  expect_write(MLN_PAIR_CTRL(p), MLN_FIELD_SET(MLN_PAIR_CTRL_CLR_COUNTERS, 1));
  expect_read(MLN_RECOVERY(p), 0);
}

static void build(void) {
  uint32_t p;
  operation_count = 0;
  reset_values();
  global_fields();
  for (p = 0; p < MLN_NUM_PAIRS; p++) pair_fields(p);
  for (p = 0; p < MLN_NUM_PAIRS; p++) recovery_fields(p);
}

/* ============================================================================
 * DPI-C entry points
 * ============================================================================
 */

int mln_hdr_op_count(void) {
  if (operation_count < 0) build();
  return operation_count < MAX_OPS ? operation_count : -1;
}

void mln_hdr_op(int index, unsigned int *kind, unsigned int *a, unsigned int *b,
                unsigned int *c, unsigned int *d, unsigned int *e, unsigned int *f,
                unsigned int *g) {
  const operation_t *op = &operations[index];
  *kind = op->kind;
  *a    = op->arg[0];
  *b    = op->arg[1];
  *c    = op->arg[2];
  *d    = op->arg[3];
  *e    = op->arg[4];
  *f    = op->arg[5];
  *g    = op->arg[6];
}

typedef struct {
  const char *name;
  unsigned    code;
} code_t;

static const code_t event_codes[] = {
  {"EVT_NONE",           MLN_EVT_NONE},
  {"EVT_TAG_PARITY",     MLN_EVT_TAG_PARITY},
  {"EVT_DATA_SINGLE",    MLN_EVT_DATA_SINGLE},
  {"EVT_DATA_DOUBLE",    MLN_EVT_DATA_DOUBLE},
  {"EVT_FILL_ERROR",     MLN_EVT_FILL_ERROR},
  {"EVT_DEVICE_FETCH",   MLN_EVT_DEVICE_FETCH},
  {"EVT_MISMATCH",       MLN_EVT_MISMATCH},
  {"EVT_STORE_ERROR",    MLN_EVT_STORE_ERROR},
  {"EVT_LOAD_ERROR",     MLN_EVT_LOAD_ERROR},
  {"EVT_REPLAY_DIVERGE", MLN_EVT_REPLAY_DIVERGE},
  {"EVT_TOKEN_FENCE",    MLN_EVT_TOKEN_FENCE},
  {"EVT_HELD",           MLN_EVT_HELD},
  {"EVT_SCRUB_TAG",      MLN_EVT_SCRUB_TAG},
  {"EVT_SCRUB_DATA",     MLN_EVT_SCRUB_DATA},
  {"EVT_GOLDEN_SINGLE",  MLN_EVT_GOLDEN_SINGLE},
  {"EVT_GOLDEN_DOUBLE",  MLN_EVT_GOLDEN_DOUBLE}
};

static const code_t state_codes[] = {
  {"PAIR_RESET",   MLN_PAIR_STATE_RESET},
  {"PAIR_RUN",     MLN_PAIR_STATE_RUN},
  {"PAIR_DRAIN",   MLN_PAIR_STATE_DRAIN},
  {"PAIR_RESTORE", MLN_PAIR_STATE_RESTORE},
  {"PAIR_HELD",    MLN_PAIR_STATE_HELD},
  {"PAIR_FENCED",  MLN_PAIR_STATE_FENCED}
};

static int find_code(const code_t *table, unsigned size, const char *name) {
  unsigned i;
  for (i = 0; i < size; i++) {
    if (strcmp(table[i].name, name) == 0) return (int)table[i].code;
  }
  return -1;
}

int mln_hdr_event_code(const char *name) {
  return find_code(event_codes, sizeof(event_codes) / sizeof(event_codes[0]), name);
}

int mln_hdr_event_count(void) {
  return (int)(sizeof(event_codes) / sizeof(event_codes[0]));
}

int mln_hdr_state_code(const char *name) {
  return find_code(state_codes, sizeof(state_codes) / sizeof(state_codes[0]), name);
}

int mln_hdr_state_count(void) {
  return (int)(sizeof(state_codes) / sizeof(state_codes[0]));
}

/* MLN_REG32 on a plain array standing in for the block */
int mln_hdr_accessor_check(void) {
  static uint32_t window[0x200 / 4];
  memset(window, 0, sizeof(window));
  MLN_REG32(window, MLN_COUNTER(3, 7)) = 0x600DF00Du;
  MLN_REG32(window, MLN_BUCKET)        = 0x12345678u;
  return (window[0x1FC / 4] == 0x600DF00Du) && (window[0x024 / 4] == 0x12345678u);
}

#ifdef __cplusplus
}
#endif
