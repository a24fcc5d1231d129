/* ============================================================================
 * mln_dcls_regs.h : register map of the lockstep safety block
 * ============================================================================
 */

#ifndef MLN_DCLS_REGS_H
#define MLN_DCLS_REGS_H

#include <stdint.h>

/* ============================================================================
 * Access
 * ============================================================================
 */

/* Offsets are in bytes from the block base; every register is 32 bits wide */
#define MLN_REG32(base, offset)  (*(volatile uint32_t *)((uintptr_t)(base) + (offset)))

#define MLN_FIELD_GET(value, field)  (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define MLN_FIELD_SET(field, x)      (((uint32_t)(x) << field##_SHIFT) & field##_MASK)

#define MLN_NUM_PAIRS                4u
#define MLN_RECORD_DEPTH             4u
#define MLN_EVT_TYPES                16u

/* ============================================================================
 * Global registers
 * ============================================================================
 */

#define MLN_ID                       0x000u
#define MLN_BUILD                    0x004u
#define MLN_DEV_BASE_LO              0x010u
#define MLN_DEV_BASE_HI              0x014u
#define MLN_DEV_MASK_LO              0x018u
#define MLN_DEV_MASK_HI              0x01Cu
#define MLN_ARB_WEIGHT               0x020u
#define MLN_BUCKET                   0x024u
#define MLN_RETRY_WINDOW             0x028u
#define MLN_SCRUB_INTERVAL           0x02Cu

/* ID */
#define MLN_ID_VALUE                 0x4D4C4E31u

/* BUILD */
#define MLN_BUILD_ROLLBACK_EN_SHIFT  0u
#define MLN_BUILD_ROLLBACK_EN_MASK   0x00000001u
#define MLN_BUILD_SCRUBBER_EN_SHIFT  1u
#define MLN_BUILD_SCRUBBER_EN_MASK   0x00000002u
#define MLN_BUILD_NUM_PAIRS_SHIFT    4u
#define MLN_BUILD_NUM_PAIRS_MASK     0x00000070u

/* DEV_BASE_HI and DEV_MASK_HI hold address bits 39:32 */
#define MLN_DEV_HI_SHIFT             0u
#define MLN_DEV_HI_MASK              0x000000FFu

/* ARB_WEIGHT, legal 1 to 4 per pair */
#define MLN_ARB_WEIGHT_SHIFT(p)      (4u * (p))
#define MLN_ARB_WEIGHT_MASK(p)       (0x7u << MLN_ARB_WEIGHT_SHIFT(p))
#define MLN_ARB_WEIGHT_MIN           1u
#define MLN_ARB_WEIGHT_MAX           4u

/* BUCKET, depth legal 1 to 15, period legal 1 to 65535 */
#define MLN_BUCKET_DEPTH_SHIFT       0u
#define MLN_BUCKET_DEPTH_MASK        0x0000000Fu
#define MLN_BUCKET_PERIOD_SHIFT      16u
#define MLN_BUCKET_PERIOD_MASK       0xFFFF0000u

/* RETRY_WINDOW */
#define MLN_RETRY_WINDOW_K_SHIFT     0u
#define MLN_RETRY_WINDOW_K_MASK      0x0000FFFFu

/* SCRUB_INTERVAL, legal 1 to 65535 */
#define MLN_SCRUB_INTERVAL_N_SHIFT   0u
#define MLN_SCRUB_INTERVAL_N_MASK    0x0000FFFFu

/* Reset values */
#define MLN_DEV_BASE_LO_RESET        0x40000000u
#define MLN_DEV_BASE_HI_RESET        0x00000000u
#define MLN_DEV_MASK_LO_RESET        0xC0000000u
#define MLN_DEV_MASK_HI_RESET        0x000000FFu
#define MLN_ARB_WEIGHT_RESET         0x00001111u
#define MLN_BUCKET_RESET             0x01000008u
#define MLN_RETRY_WINDOW_RESET       0x00000040u
#define MLN_SCRUB_INTERVAL_RESET     0x00000040u

/* ============================================================================
 * Pair registers
 * ============================================================================
 */

#define MLN_PAIR_BASE(p)             (0x100u + 0x40u * (p))

#define MLN_PAIR_CTRL_OFFSET         0x00u
#define MLN_PAIR_STATUS_OFFSET       0x04u
#define MLN_RECORD_STATUS_OFFSET     0x08u
#define MLN_RECORD_W0_OFFSET         0x0Cu
#define MLN_RECORD_W1_OFFSET         0x10u
#define MLN_RECORD_W2_OFFSET         0x14u
#define MLN_RECORD_POP_OFFSET        0x18u
#define MLN_RECOVERY_OFFSET          0x1Cu
#define MLN_COUNTER_OFFSET(k)        (0x20u + 4u * (k))

#define MLN_PAIR_CTRL(p)             (MLN_PAIR_BASE(p) + MLN_PAIR_CTRL_OFFSET)
#define MLN_PAIR_STATUS(p)           (MLN_PAIR_BASE(p) + MLN_PAIR_STATUS_OFFSET)
#define MLN_RECORD_STATUS(p)         (MLN_PAIR_BASE(p) + MLN_RECORD_STATUS_OFFSET)
#define MLN_RECORD_W0(p)             (MLN_PAIR_BASE(p) + MLN_RECORD_W0_OFFSET)
#define MLN_RECORD_W1(p)             (MLN_PAIR_BASE(p) + MLN_RECORD_W1_OFFSET)
#define MLN_RECORD_W2(p)             (MLN_PAIR_BASE(p) + MLN_RECORD_W2_OFFSET)
#define MLN_RECORD_POP(p)            (MLN_PAIR_BASE(p) + MLN_RECORD_POP_OFFSET)
#define MLN_RECOVERY(p)              (MLN_PAIR_BASE(p) + MLN_RECOVERY_OFFSET)
#define MLN_COUNTER(p, k)            (MLN_PAIR_BASE(p) + MLN_COUNTER_OFFSET(k))

/* Counter of event type t: register and field */
#define MLN_EVT_COUNTER(p, t)        MLN_COUNTER((p), (t) >> 1)
#define MLN_EVT_COUNTER_SHIFT(t)     (16u * ((t) & 1u))
#define MLN_EVT_COUNTER_MASK(t)      (0xFFFFu << MLN_EVT_COUNTER_SHIFT(t))
#define MLN_EVT_COUNTER_MAX          0xFFFFu

/* PAIR_CTRL; RESET and CLR_COUNTERS act on a write of 1 and read 0 */
#define MLN_PAIR_CTRL_RESET_SHIFT         0u
#define MLN_PAIR_CTRL_RESET_MASK          0x00000001u
#define MLN_PAIR_CTRL_HOLD_SHIFT          1u
#define MLN_PAIR_CTRL_HOLD_MASK           0x00000002u
#define MLN_PAIR_CTRL_CLR_COUNTERS_SHIFT  2u
#define MLN_PAIR_CTRL_CLR_COUNTERS_MASK   0x00000004u

/* PAIR_STATUS */
#define MLN_PAIR_STATUS_STATE_SHIFT            0u
#define MLN_PAIR_STATUS_STATE_MASK             0x00000007u
#define MLN_PAIR_STATUS_RETRY_COUNT_SHIFT      4u
#define MLN_PAIR_STATUS_RETRY_COUNT_MASK       0x00000030u
#define MLN_PAIR_STATUS_DEMOTED_SHIFT          8u
#define MLN_PAIR_STATUS_DEMOTED_MASK           0x00000100u
#define MLN_PAIR_STATUS_TOKENS_SHIFT           12u
#define MLN_PAIR_STATUS_TOKENS_MASK            0x0000F000u
#define MLN_PAIR_STATUS_GOLDEN_UNUSABLE_SHIFT  16u
#define MLN_PAIR_STATUS_GOLDEN_UNUSABLE_MASK   0x00010000u
#define MLN_PAIR_STATUS_IRQ_ERROR_SHIFT        17u
#define MLN_PAIR_STATUS_IRQ_ERROR_MASK         0x00020000u
#define MLN_PAIR_STATUS_IRQ_FATAL_SHIFT        18u
#define MLN_PAIR_STATUS_IRQ_FATAL_MASK         0x00040000u

/* RECORD_STATUS; the lost count saturates at 255 */
#define MLN_RECORD_STATUS_COUNT_SHIFT  0u
#define MLN_RECORD_STATUS_COUNT_MASK   0x00000007u
#define MLN_RECORD_STATUS_LOST_SHIFT   8u
#define MLN_RECORD_STATUS_LOST_MASK    0x0000FF00u

/* RECORD_W0 to W2 describe the head record and read 0 when the queue is empty.
 * Software reads W0 to W2 and then writes any value to RECORD_POP.
 */
#define MLN_RECORD_W0_TYPE_SHIFT      0u
#define MLN_RECORD_W0_TYPE_MASK       0x0000000Fu
#define MLN_RECORD_W0_SYNDROME_SHIFT  4u
#define MLN_RECORD_W0_SYNDROME_MASK   0x00000FF0u
#define MLN_RECORD_W0_WAY_SHIFT       12u
#define MLN_RECORD_W0_WAY_MASK        0x00003000u
#define MLN_RECORD_W0_SET_SHIFT       14u
#define MLN_RECORD_W0_SET_MASK        0x001FC000u
#define MLN_RECORD_W0_PAIR_SHIFT      24u
#define MLN_RECORD_W0_PAIR_MASK       0x03000000u
#define MLN_RECORD_W2_ADDR_HI_SHIFT   0u
#define MLN_RECORD_W2_ADDR_HI_MASK    0x000000FFu

/* RECOVERY counts saturate and are cleared by CLR_COUNTERS */
#define MLN_RECOVERY_ROLLBACKS_SHIFT  0u
#define MLN_RECOVERY_ROLLBACKS_MASK   0x000000FFu
#define MLN_RECOVERY_ROLLBACKS_MAX    0xFFu
#define MLN_RECOVERY_RESTORES_SHIFT   8u
#define MLN_RECOVERY_RESTORES_MASK    0x0000FF00u
#define MLN_RECOVERY_RESTORES_MAX     0xFFu
#define MLN_RECOVERY_SWEEPS_SHIFT     16u
#define MLN_RECOVERY_SWEEPS_MASK      0xFFFF0000u
#define MLN_RECOVERY_SWEEPS_MAX       0xFFFFu

/* ============================================================================
 * Event types
 * ============================================================================
 */

#define MLN_EVT_NONE            0u
#define MLN_EVT_TAG_PARITY      1u
#define MLN_EVT_DATA_SINGLE     2u
#define MLN_EVT_DATA_DOUBLE     3u
#define MLN_EVT_FILL_ERROR      4u
#define MLN_EVT_DEVICE_FETCH    5u
#define MLN_EVT_MISMATCH        6u
#define MLN_EVT_STORE_ERROR     7u
#define MLN_EVT_LOAD_ERROR      8u
#define MLN_EVT_REPLAY_DIVERGE  9u
#define MLN_EVT_TOKEN_FENCE     10u
#define MLN_EVT_HELD            11u
#define MLN_EVT_SCRUB_TAG       12u
#define MLN_EVT_SCRUB_DATA      13u
#define MLN_EVT_GOLDEN_SINGLE   14u
#define MLN_EVT_GOLDEN_DOUBLE   15u

/* ============================================================================
 * Pair states
 * ============================================================================
 */

#define MLN_PAIR_STATE_RESET    0u
#define MLN_PAIR_STATE_RUN      1u
#define MLN_PAIR_STATE_DRAIN    2u
#define MLN_PAIR_STATE_RESTORE  3u
#define MLN_PAIR_STATE_HELD     4u
#define MLN_PAIR_STATE_FENCED   5u

#endif /* MLN_DCLS_REGS_H */
