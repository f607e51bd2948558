#ifndef BEQ_EQ_REGS_H
#define BEQ_EQ_REGS_H

#include <stdint.h>

/* Register offsets, in bytes from the block base */
#define BEQ_ID                0x000u
#define BEQ_BUILD             0x004u
#define BEQ_CTRL              0x008u
#define BEQ_MODE              0x00Cu
#define BEQ_STATUS            0x010u
#define BEQ_DROP_COUNT        0x014u
#define BEQ_COMMIT            0x020u
#define BEQ_ADAPT_CTRL        0x024u
#define BEQ_ADAPT_GEAR        0x028u
#define BEQ_ADAPT_MASK        0x02Cu
#define BEQ_ADAPT_STATUS      0x030u
#define BEQ_LIMIT_FLAGS       0x034u
#define BEQ_SETTLE_CTRL       0x038u
#define BEQ_MON_CTRL          0x03Cu
#define BEQ_TAP(j)            (0x040u + 4u * (uint32_t)(j))
#define BEQ_LEVEL             0x070u
#define BEQ_H1                0x074u
#define BEQ_IRQ_STATUS        0x078u
#define BEQ_IRQ_ENABLE        0x07Cu
#define BEQ_MSE               0x080u
#define BEQ_DISAGREE          0x084u
#define BEQ_MSE_THR           0x088u
#define BEQ_MON_STATUS        0x08Cu
#define BEQ_LIMIT(c)          (0x0C0u + 4u * (uint32_t)(c))

/* TAP(j) holds c(j - 2): j = 0 and 1 are the pre-cursors, 2 the main tap */
#define BEQ_TAP_MAIN          2u
#define BEQ_TAP_COUNT_MAX     11u

/* Coefficient index c of ADAPT_MASK, LIMIT_FLAGS and LIMIT(c): the taps j, then L and h1 */
#define BEQ_COEF_L            11u
#define BEQ_COEF_H1           12u
#define BEQ_COEF_COUNT        13u
#define BEQ_COEF_BIT(c)       (1u << (c))

/* Field access */
#define BEQ_FIELD_GET(reg, name)  (((reg) >> name##_SHIFT) & name##_MASK)
#define BEQ_FIELD_SET(name, val)  (((uint32_t)(val) & name##_MASK) << name##_SHIFT)

/* ID */
#define BEQ_ID_VALUE              0x42455110u   /* "BEQ", version 1.0 */

/* BUILD */
#define BEQ_BUILD_LANES_SHIFT     0
#define BEQ_BUILD_LANES_MASK      0xFFu
#define BEQ_BUILD_FFE_POST_SHIFT  8
#define BEQ_BUILD_FFE_POST_MASK   0xFu
#define BEQ_BUILD_MLSD_SHIFT      12
#define BEQ_BUILD_MLSD_MASK       0x1u
#define BEQ_BUILD_TAPS_SHIFT      16
#define BEQ_BUILD_TAPS_MASK       0xFu

/* CTRL */
#define BEQ_CTRL_THR_EN_SHIFT     0
#define BEQ_CTRL_THR_EN_MASK      0x1u
#define BEQ_CTRL_RESET            0x00000001u

/* MODE (resets to MLSD where the MLSD is built, else DFE) */
#define BEQ_MODE_MODE_SHIFT       0
#define BEQ_MODE_MODE_MASK        0x1u
#define BEQ_MODE_DFE              0u
#define BEQ_MODE_MLSD             1u

/* STATUS */
#define BEQ_STATUS_MODE_SHIFT     0
#define BEQ_STATUS_MODE_MASK      0x1u
#define BEQ_STATUS_SWITCH_SHIFT   1
#define BEQ_STATUS_SWITCH_MASK    0x1u

/* DROP_COUNT: saturating, cleared by any write */
#define BEQ_DROP_COUNT_MASK       0xFFFFFFFFu

/* COMMIT: write-only, reads 0. RESET wins where both bits are written. */
#define BEQ_COMMIT_GO_SHIFT       0
#define BEQ_COMMIT_GO_MASK        0x1u
#define BEQ_COMMIT_RESET_SHIFT    1
#define BEQ_COMMIT_RESET_MASK     0x1u
#define BEQ_COMMIT_GO             0x1u          /* load the written coefficients */
#define BEQ_COMMIT_RESET          0x2u          /* every coefficient to its reset value */

/* ADAPT_CTRL */
#define BEQ_ADAPT_CTRL_EN_SHIFT       0
#define BEQ_ADAPT_CTRL_EN_MASK        0x1u
#define BEQ_ADAPT_CTRL_U_LOG2_SHIFT   4
#define BEQ_ADAPT_CTRL_U_LOG2_MASK    0x7u
#define BEQ_ADAPT_CTRL_RESET          0x00000000u

/* ADAPT_GEAR: any write restarts the fast gear */
#define BEQ_ADAPT_GEAR_MU_FAST_SHIFT    0
#define BEQ_ADAPT_GEAR_MU_FAST_MASK     0xFu
#define BEQ_ADAPT_GEAR_MU_SLOW_SHIFT    4
#define BEQ_ADAPT_GEAR_MU_SLOW_MASK     0xFu
#define BEQ_ADAPT_GEAR_FAST_SETS_SHIFT  16
#define BEQ_ADAPT_GEAR_FAST_SETS_MASK   0xFFFFu
#define BEQ_ADAPT_GEAR_RESET            0x180000A6u

/* ADAPT_MASK: 1 holds the coefficient's integrator; the main tap's bit reads 0 */
#define BEQ_ADAPT_MASK_COEFS_SHIFT    0
#define BEQ_ADAPT_MASK_COEFS_MASK     0x1FFFu
#define BEQ_ADAPT_MASK_RESET          0x00000000u

/* ADAPT_STATUS */
#define BEQ_ADAPT_STATUS_ADAPTING_SHIFT  0
#define BEQ_ADAPT_STATUS_ADAPTING_MASK   0x1u
#define BEQ_ADAPT_STATUS_SLOW_SHIFT      1
#define BEQ_ADAPT_STATUS_SLOW_MASK       0x1u
#define BEQ_ADAPT_STATUS_SETTLED_SHIFT   2
#define BEQ_ADAPT_STATUS_SETTLED_MASK    0x1u

/* LIMIT_FLAGS: write 1 to clear */
#define BEQ_LIMIT_FLAGS_COEFS_SHIFT   0
#define BEQ_LIMIT_FLAGS_COEFS_MASK    0x1FFFu

/* SETTLE_CTRL */
#define BEQ_SETTLE_CTRL_SETS_SHIFT    0
#define BEQ_SETTLE_CTRL_SETS_MASK     0xFFFFu
#define BEQ_SETTLE_CTRL_RESET         0x00000040u

/* MON_CTRL */
#define BEQ_MON_CTRL_EN_SHIFT           0
#define BEQ_MON_CTRL_EN_MASK            0x1u
#define BEQ_MON_CTRL_WIN_LOG2_SHIFT     8
#define BEQ_MON_CTRL_WIN_LOG2_MASK      0xFu
#define BEQ_MON_CTRL_PERIOD_LOG2_SHIFT  12
#define BEQ_MON_CTRL_PERIOD_LOG2_MASK   0xFu
#define BEQ_MON_CTRL_RESET              0x0000AA00u

/* TAP, LEVEL and H1: a write goes to the shadow, a read returns the active value */
#define BEQ_COEF_SHIFT            0
#define BEQ_COEF_MASK             0x3FFu        /* TAP (signed) and LEVEL (unsigned) */
#define BEQ_H1_VALUE_SHIFT        0
#define BEQ_H1_VALUE_MASK         0xFFu         /* signed */
#define BEQ_TAP_FRAC_BITS         8             /* 256 = 1.0, signed */
#define BEQ_LEVEL_FRAC_BITS       2             /* quarters of a y LSB, unsigned */
#define BEQ_H1_FRAC_BITS          7             /* 128 = 1.0, signed */
#define BEQ_TAP_MAIN_RESET        256u
#define BEQ_LEVEL_RESET           128u
#define BEQ_H1_RESET              0u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE, one bit each */
#define BEQ_IRQ_SETTLED_SHIFT     0
#define BEQ_IRQ_SETTLED_MASK      0x1u
#define BEQ_IRQ_LIMIT_SHIFT       1
#define BEQ_IRQ_LIMIT_MASK        0x1u
#define BEQ_IRQ_MSE_SHIFT         2
#define BEQ_IRQ_MSE_MASK          0x1u
#define BEQ_IRQ_ENABLE_ALL_SHIFT  0
#define BEQ_IRQ_ENABLE_ALL_MASK   0x7u
#define BEQ_IRQ_ENABLE_RESET      0x00000000u

/* MSE, DISAGREE and MSE_THR */
#define BEQ_MSE_SUM_SHIFT         0
#define BEQ_MSE_SUM_MASK          0xFFFFFFFFu
#define BEQ_DISAGREE_COUNT_SHIFT  0
#define BEQ_DISAGREE_COUNT_MASK   0xFFFFFFFFu
#define BEQ_MSE_THR_VALUE_SHIFT   0
#define BEQ_MSE_THR_VALUE_MASK    0xFFFFFFFFu
#define BEQ_MSE_THR_RESET         0xFFFFFFFFu

/* MON_STATUS */
#define BEQ_MON_STATUS_WINDOWS_SHIFT  0
#define BEQ_MON_STATUS_WINDOWS_MASK   0xFFFFu

/* LIMIT(c): a write goes to the shadow and loads at the next commit or
   coefficient reset, a read returns the limits in force. Signed for the taps
   and h1, unsigned for L; the main tap's word reads 0. */
#define BEQ_LIMIT_LOWER_SHIFT     0
#define BEQ_LIMIT_LOWER_MASK      0x3FFu
#define BEQ_LIMIT_UPPER_SHIFT     16
#define BEQ_LIMIT_UPPER_MASK      0x3FFu
#define BEQ_LIMIT_H1_LOWER_SHIFT  0
#define BEQ_LIMIT_H1_LOWER_MASK   0xFFu
#define BEQ_LIMIT_H1_UPPER_SHIFT  16
#define BEQ_LIMIT_H1_UPPER_MASK   0xFFu
#define BEQ_LIMIT_TAP_RESET       0x01FF0200u
#define BEQ_LIMIT_LEVEL_RESET     0x03FF0000u
#define BEQ_LIMIT_H1_RESET        0x007F0080u

#endif
