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
#define BEQ_TAP(j)            (0x040u + 4u * (uint32_t)(j))
#define BEQ_LEVEL             0x070u
#define BEQ_H1                0x074u

/* TAP(j) holds c(j - 2): j = 0 and 1 are the pre-cursors, 2 the main tap */
#define BEQ_TAP_MAIN          2u
#define BEQ_TAP_COUNT_MAX     11u

/* Field access */
#define BEQ_FIELD_GET(reg, name)  (((reg) >> name##_SHIFT) & name##_MASK)
#define BEQ_FIELD_SET(name, val)  (((uint32_t)(val) & name##_MASK) << name##_SHIFT)

/* ID */
#define BEQ_ID_VALUE              0x42455101u   /* "BEQ", version 0.1 */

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

/* COMMIT: write 1 to load the written coefficients, reads 0 */
#define BEQ_COMMIT_GO             0x1u

/* TAP, LEVEL and H1: a write goes to the shadow, a read returns the active value */
#define BEQ_COEF_SHIFT            0
#define BEQ_COEF_MASK             0xFFu
#define BEQ_TAP_FRAC_BITS         6             /* 64 = 1.0, signed */
#define BEQ_H1_FRAC_BITS          7             /* 128 = 1.0, signed */
#define BEQ_TAP_MAIN_RESET        64u
#define BEQ_LEVEL_RESET           32u
#define BEQ_H1_RESET              0u

#endif
