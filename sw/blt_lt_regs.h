#ifndef BLT_LT_REGS_H
#define BLT_LT_REGS_H

#include <stdint.h>

/* Register offsets, in bytes from the block base */
#define BLT_ID                0x000u
#define BLT_BUILD             0x004u
#define BLT_CTRL              0x008u
#define BLT_STATUS            0x00Cu
#define BLT_IRQ_STATUS        0x010u
#define BLT_IRQ_ENABLE        0x014u
#define BLT_RESTART_CFG       0x018u
#define BLT_TRAIN_TIMER       0x020u
#define BLT_LOCK_TIMER        0x024u
#define BLT_REQ_TIMER         0x028u
#define BLT_HOLD_CFG          0x02Cu
#define BLT_DONE_TIMER        0x030u
#define BLT_FAULT_TIMER       0x034u
#define BLT_LOCK_CFG          0x038u
#define BLT_FALLBACK_CFG      0x03Cu
#define BLT_TAP_LIMIT(t)      (0x040u + 4u * (uint32_t)(t))
#define BLT_SUM_LIMIT         0x050u
#define BLT_RECOVERY_PRESET   0x054u
#define BLT_PRESET(p)         (0x060u + 4u * (uint32_t)(p))
#define BLT_LOCAL_COEF        0x070u
#define BLT_LOCAL_STS         0x074u
#define BLT_RX_FIELDS         0x078u
#define BLT_TX_FIELDS         0x07Cu
#define BLT_SW_REQ            0x080u
#define BLT_SW_RESULT         0x084u
#define BLT_EYE_CFG           0x090u
#define BLT_EYE_MASK          0x094u
#define BLT_EYE_CMD           0x098u
#define BLT_EYE_HEIGHT        0x09Cu
#define BLT_EYE_CLOSED        0x0A0u
#define BLT_EYE_EDGE(k)       (0x0A4u + 4u * (uint32_t)(k))
#define BLT_HCL_CFG           0x0B0u
#define BLT_HCL_RESULT        0x0B4u
#define BLT_HCL_OFFSET        0x0B8u
#define BLT_HCL_COUNT         0x0BCu
#define BLT_BG_CFG            0x0C0u
#define BLT_BG_HEIGHT         0x0C4u
#define BLT_CNT_HSHAKE        0x0D0u
#define BLT_CNT_WINDOW        0x0D4u
#define BLT_CNT_CRC           0x0D8u
#define BLT_CNT_LOSS          0x0DCu
#define BLT_CNT_TIMEOUT       0x0E0u
#define BLT_CNT_RETRY         0x0E4u
#define BLT_CNT_RESTART       0x0E8u
#define BLT_CNT_FALLBACK      0x0ECu

#define BLT_TAP_CM2           0u
#define BLT_TAP_CM1           1u
#define BLT_TAP_C0            2u
#define BLT_TAP_CP1           3u

/* Field access */
#define BLT_FIELD_GET(reg, name)  (((reg) >> name##_SHIFT) & name##_MASK)
#define BLT_FIELD_SET(name, val)  (((uint32_t)(val) & name##_MASK) << name##_SHIFT)

/* ID */
#define BLT_ID_VALUE              0x424C5410u   /* "BLT", version 1.0 */

/* BUILD */
#define BLT_BUILD_BG_MONITOR_SHIFT   0
#define BLT_BUILD_BG_MONITOR_MASK    0x1u
#define BLT_BUILD_CM2_SEARCH_SHIFT   1
#define BLT_BUILD_CM2_SEARCH_MASK    0x1u
#define BLT_BUILD_LANES_SHIFT        8
#define BLT_BUILD_LANES_MASK         0xFFu
#define BLT_BUILD_COEF_W_SHIFT       16
#define BLT_BUILD_COEF_W_MASK        0xFu
#define BLT_BUILD_FRAME_WORDS_SHIFT  20
#define BLT_BUILD_FRAME_WORDS_MASK   0xFu

/* CTRL: START, RESTART and STOP are written 1 and read 0 */
#define BLT_CTRL_START_SHIFT         0
#define BLT_CTRL_START_MASK          0x1u
#define BLT_CTRL_RESTART_SHIFT       1
#define BLT_CTRL_RESTART_MASK        0x1u
#define BLT_CTRL_STOP_SHIFT          2
#define BLT_CTRL_STOP_MASK           0x1u
#define BLT_CTRL_AUTO_SHIFT          3
#define BLT_CTRL_AUTO_MASK           0x1u
#define BLT_CTRL_CLIMB_EN_SHIFT      4
#define BLT_CTRL_CLIMB_EN_MASK       0x1u
#define BLT_CTRL_FAULT_EN_SHIFT      5
#define BLT_CTRL_FAULT_EN_MASK       0x1u
#define BLT_CTRL_BG_EN_SHIFT         6
#define BLT_CTRL_BG_EN_MASK          0x1u
#define BLT_CTRL_RESET               0x00000010u

/* STATUS */
#define BLT_STATUS_STATE_SHIFT       0
#define BLT_STATUS_STATE_MASK        0x7u
#define BLT_STATUS_CAUSE_SHIFT       4
#define BLT_STATUS_CAUSE_MASK        0x7u
#define BLT_STATUS_LOCK_SHIFT        8
#define BLT_STATUS_LOCK_MASK         0x1u
#define BLT_STATUS_PARTNER_READY_SHIFT 9
#define BLT_STATUS_PARTNER_READY_MASK  0x1u
#define BLT_STATUS_TX_READY_SHIFT    10
#define BLT_STATUS_TX_READY_MASK     0x1u
#define BLT_STATUS_TX_MISSION_SHIFT  11
#define BLT_STATUS_TX_MISSION_MASK   0x1u
#define BLT_STATUS_REQ_BUSY_SHIFT    12
#define BLT_STATUS_REQ_BUSY_MASK     0x1u
#define BLT_STATUS_EYE_BUSY_SHIFT    13
#define BLT_STATUS_EYE_BUSY_MASK     0x1u
#define BLT_STATUS_HCL_BUSY_SHIFT    14
#define BLT_STATUS_HCL_BUSY_MASK     0x1u
#define BLT_STATUS_COEF_VALID_SHIFT  15
#define BLT_STATUS_COEF_VALID_MASK   0x1u
#define BLT_STATUS_RESTARTS_SHIFT    16
#define BLT_STATUS_RESTARTS_MASK     0xFFu

/* Supervisor states (STATUS.STATE) */
#define BLT_STATE_IDLE               0u
#define BLT_STATE_TRAINING           1u
#define BLT_STATE_LOCAL_DONE         2u
#define BLT_STATE_WAIT               3u
#define BLT_STATE_MISSION            4u
#define BLT_STATE_FAILED             5u

/* Restart causes (STATUS.CAUSE) */
#define BLT_CAUSE_NONE               0u
#define BLT_CAUSE_REQ_FAIL           1u
#define BLT_CAUSE_NO_LOCK            2u
#define BLT_CAUSE_LOCK_LOSS          3u
#define BLT_CAUSE_TIMER              4u
#define BLT_CAUSE_SOFTWARE           5u
#define BLT_CAUSE_TX_RESET           6u
#define BLT_CAUSE_PARTNER            7u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define BLT_IRQ_MISSION              (1u << 0)
#define BLT_IRQ_FAILED               (1u << 1)
#define BLT_IRQ_RESTART              (1u << 2)
#define BLT_IRQ_LOCK_LOSS            (1u << 3)
#define BLT_IRQ_SW_DONE              (1u << 4)
#define BLT_IRQ_EYE_DONE             (1u << 5)
#define BLT_IRQ_LOW_EYE              (1u << 6)
#define BLT_IRQ_CLIMB_DONE           (1u << 7)
#define BLT_IRQ_ENABLE_RESET         0x00000000u

/* RESTART_CFG */
#define BLT_RESTART_CFG_MAX_SHIFT    0
#define BLT_RESTART_CFG_MAX_MASK     0xFu
#define BLT_RESTART_CFG_RESET        0x00000008u

/* TRAIN_TIMER, in units of 16,384 slots */
#define BLT_TRAIN_TIMER_SHIFT        0
#define BLT_TRAIN_TIMER_MASK         0xFFFFu
#define BLT_TRAIN_TIMER_RESET        0x00000040u

/* LOCK_TIMER, in slots */
#define BLT_LOCK_TIMER_SHIFT         0
#define BLT_LOCK_TIMER_MASK          0xFFFFu
#define BLT_LOCK_TIMER_RESET         0x00000100u

/* REQ_TIMER */
#define BLT_REQ_TIMER_TIMEOUT_SHIFT  0
#define BLT_REQ_TIMER_TIMEOUT_MASK   0xFFFFu
#define BLT_REQ_TIMER_RETRIES_SHIFT  16
#define BLT_REQ_TIMER_RETRIES_MASK   0xFu
#define BLT_REQ_TIMER_RESET          0x00030020u

/* HOLD_CFG, in slots */
#define BLT_HOLD_CFG_HOLD_MIN_SHIFT  0
#define BLT_HOLD_CFG_HOLD_MIN_MASK   0xFFu
#define BLT_HOLD_CFG_BLIND_SHIFT     8
#define BLT_HOLD_CFG_BLIND_MASK      0xFFu
#define BLT_HOLD_CFG_WAIT_SHIFT      16
#define BLT_HOLD_CFG_WAIT_MASK       0xFFu
#define BLT_HOLD_CFG_RESET           0x00100808u

/* DONE_TIMER, in slots without a good frame */
#define BLT_DONE_TIMER_SHIFT         0
#define BLT_DONE_TIMER_MASK          0xFFFFu
#define BLT_DONE_TIMER_RESET         0x00001000u

/* FAULT_TIMER, in slots */
#define BLT_FAULT_TIMER_SHIFT        0
#define BLT_FAULT_TIMER_MASK         0xFFFFu
#define BLT_FAULT_TIMER_RESET        0x00000010u

/* LOCK_CFG */
#define BLT_LOCK_CFG_GOOD_SHIFT      0
#define BLT_LOCK_CFG_GOOD_MASK       0xFu
#define BLT_LOCK_CFG_LOSS_SHIFT      4
#define BLT_LOCK_CFG_LOSS_MASK       0xFu
#define BLT_LOCK_CFG_RESET           0x00000043u

/* FALLBACK_CFG, 0 turns the fallback off */
#define BLT_FALLBACK_CFG_SLOTS_SHIFT 0
#define BLT_FALLBACK_CFG_SLOTS_MASK  0xFFFFu
#define BLT_FALLBACK_CFG_RESET       0x00000400u

/* TAP_LIMIT0..3, two's complement codes */
#define BLT_TAP_LIMIT_MIN_SHIFT      0
#define BLT_TAP_LIMIT_MIN_MASK       0x7Fu
#define BLT_TAP_LIMIT_MAX_SHIFT      8
#define BLT_TAP_LIMIT_MAX_MASK       0x7Fu
#define BLT_TAP_LIMIT0_RESET         0x00000878u   /* c(-2): -8 to 8 */
#define BLT_TAP_LIMIT1_RESET         0x0000086Cu   /* c(-1): -20 to 8 */
#define BLT_TAP_LIMIT2_RESET         0x00003010u   /* c(0): 16 to 48 */
#define BLT_TAP_LIMIT3_RESET         0x0000086Cu   /* c(+1): -20 to 8 */

/* SUM_LIMIT */
#define BLT_SUM_LIMIT_SHIFT          0
#define BLT_SUM_LIMIT_MASK           0x1FFu
#define BLT_SUM_LIMIT_RESET          0x00000030u

/* PRESET0..3 and LOCAL_COEF, two's complement codes */
#define BLT_COEF_CM2_SHIFT           0
#define BLT_COEF_CM2_MASK            0x7Fu
#define BLT_COEF_CM1_SHIFT           8
#define BLT_COEF_CM1_MASK            0x7Fu
#define BLT_COEF_C0_SHIFT            16
#define BLT_COEF_C0_MASK             0x7Fu
#define BLT_COEF_CP1_SHIFT           24
#define BLT_COEF_CP1_MASK            0x7Fu
#define BLT_PRESET0_RESET            0x00280000u   /* 0, 0, 40, 0 */
#define BLT_PRESET1_RESET            0x00287A00u   /* 0, -6, 40, 0 */
#define BLT_PRESET2_RESET            0x7E227600u   /* 0, -10, 34, -2 */
#define BLT_PRESET3_RESET            0x7C1E7402u   /* 2, -12, 30, -4 */
#define BLT_RECOVERY_PRESET_RESET    0x7C1E7402u   /* 2, -12, 30, -4 */

/* LOCAL_STS */
#define BLT_LOCAL_STS_TAPS_SHIFT     0
#define BLT_LOCAL_STS_TAPS_MASK      0xFFu
#define BLT_LOCAL_STS_VALID_SHIFT    8
#define BLT_LOCAL_STS_VALID_MASK     0x1u

/* RX_FIELDS and TX_FIELDS */
#define BLT_FIELDS_REQ_SHIFT         0
#define BLT_FIELDS_REQ_MASK          0xFFFFu
#define BLT_FIELDS_STS_SHIFT         16
#define BLT_FIELDS_STS_MASK          0xFFFFu

/* Request and status field codes */
#define BLT_REQ_HOLD                 0u
#define BLT_REQ_INC                  1u
#define BLT_REQ_DEC                  2u
#define BLT_REQ_PRESET_BIT           (1u << 8)
#define BLT_REQ_PIDX_SHIFT           9
#define BLT_REQ_PIDX_MASK            0x3u
#define BLT_STS_NOT_UPDATED          0u
#define BLT_STS_UPDATED              1u
#define BLT_STS_MINIMUM              2u
#define BLT_STS_MAXIMUM              3u
#define BLT_STS_READY_BIT            (1u << 8)

/* SW_REQ: GO is written 1 and read 0 */
#define BLT_SW_REQ_TAP_SHIFT         0
#define BLT_SW_REQ_TAP_MASK          0x3u
#define BLT_SW_REQ_CMD_SHIFT         2
#define BLT_SW_REQ_CMD_MASK          0x3u
#define BLT_SW_REQ_PIDX_SHIFT        4
#define BLT_SW_REQ_PIDX_MASK         0x3u
#define BLT_SW_REQ_GO                (1u << 31)
#define BLT_SW_CMD_INC               1u
#define BLT_SW_CMD_DEC               2u
#define BLT_SW_CMD_PRESET            3u

/* SW_RESULT */
#define BLT_SW_RESULT_CODE_SHIFT     0
#define BLT_SW_RESULT_CODE_MASK      0x7u
#define BLT_SW_RESULT_BUSY_SHIFT     8
#define BLT_SW_RESULT_BUSY_MASK      0x1u
#define BLT_RESULT_NONE              0u
#define BLT_RESULT_UPDATED           1u
#define BLT_RESULT_MINIMUM           2u
#define BLT_RESULT_MAXIMUM           3u
#define BLT_RESULT_FAILED            4u

/* EYE_CFG */
#define BLT_EYE_CFG_EXP_SHIFT        0
#define BLT_EYE_CFG_EXP_MASK         0x1Fu
#define BLT_EYE_CFG_SCALE_SHIFT      8
#define BLT_EYE_CFG_SCALE_MASK       0x3u
#define BLT_EYE_CFG_SETTLE_SHIFT     16
#define BLT_EYE_CFG_SETTLE_MASK      0xFFu
#define BLT_EYE_CFG_RESET            0x0010000Au

/* EYE_MASK */
#define BLT_EYE_MASK_GROUPS_SHIFT    0
#define BLT_EYE_MASK_GROUPS_MASK     0x3FFFu
#define BLT_EYE_MASK_RESET           0x00003FFFu

/* EYE_CMD: START is written 1 and read 0 */
#define BLT_EYE_CMD_START            (1u << 0)

/* EYE_HEIGHT and BG_HEIGHT */
#define BLT_EYE_HEIGHT0_SHIFT        0
#define BLT_EYE_HEIGHT0_MASK         0xFFu
#define BLT_EYE_HEIGHT1_SHIFT        8
#define BLT_EYE_HEIGHT1_MASK         0xFFu
#define BLT_EYE_HEIGHT2_SHIFT        16
#define BLT_EYE_HEIGHT2_MASK         0xFFu
#define BLT_EYE_HEIGHT_MIN_SHIFT     24
#define BLT_EYE_HEIGHT_MIN_MASK      0xFFu

/* EYE_CLOSED */
#define BLT_EYE_CLOSED_FIG_SHIFT     0
#define BLT_EYE_CLOSED_FIG_MASK      0xFFFFFFu
#define BLT_EYE_CLOSED_WORST_SHIFT   24
#define BLT_EYE_CLOSED_WORST_MASK    0x3u

/* EYE_EDGE0..2, two's complement */
#define BLT_EYE_EDGE_UPPER_SHIFT     0
#define BLT_EYE_EDGE_UPPER_MASK      0xFFu
#define BLT_EYE_EDGE_LOWER_SHIFT     8
#define BLT_EYE_EDGE_LOWER_MASK      0xFFu

/* HCL_CFG */
#define BLT_HCL_CFG_WINDOWS_SHIFT    0
#define BLT_HCL_CFG_WINDOWS_MASK     0xFFu
#define BLT_HCL_CFG_HANDSHAKES_SHIFT 8
#define BLT_HCL_CFG_HANDSHAKES_MASK  0x3FFu
#define BLT_HCL_CFG_RESET            0x0000FA50u

/* HCL_RESULT */
#define BLT_HCL_RESULT_PRESET_SHIFT  0
#define BLT_HCL_RESULT_PRESET_MASK   0x3u
#define BLT_HCL_RESULT_REASON_SHIFT  2
#define BLT_HCL_RESULT_REASON_MASK   0x3u
#define BLT_HCL_RESULT_MIN_SHIFT     8
#define BLT_HCL_RESULT_MIN_MASK      0xFFu
#define BLT_HCL_RESULT_LOCK_SHIFT    16
#define BLT_HCL_RESULT_LOCK_MASK     0xFu
#define BLT_HCL_RUNNING              0u
#define BLT_HCL_CONVERGED            1u
#define BLT_HCL_WINDOW_BUDGET        2u
#define BLT_HCL_HANDSHAKE_BUDGET     3u

/* HCL_OFFSET, two's complement */
#define BLT_HCL_OFFSET_CM2_SHIFT     0
#define BLT_HCL_OFFSET_CM2_MASK      0xFFu
#define BLT_HCL_OFFSET_CM1_SHIFT     8
#define BLT_HCL_OFFSET_CM1_MASK      0xFFu
#define BLT_HCL_OFFSET_CP1_SHIFT     16
#define BLT_HCL_OFFSET_CP1_MASK      0xFFu

/* HCL_COUNT */
#define BLT_HCL_COUNT_WINDOWS_SHIFT  0
#define BLT_HCL_COUNT_WINDOWS_MASK   0xFFu
#define BLT_HCL_COUNT_HSHAKES_SHIFT  8
#define BLT_HCL_COUNT_HSHAKES_MASK   0xFFFFu

/* BG_CFG (reads 0 when the background monitor is not built) */
#define BLT_BG_CFG_THRESHOLD_SHIFT   0
#define BLT_BG_CFG_THRESHOLD_MASK    0x7Fu
#define BLT_BG_CFG_INTERVAL_SHIFT    16
#define BLT_BG_CFG_INTERVAL_MASK     0xFFFFu
#define BLT_BG_CFG_RESET             0x04000008u

/* Event counters: 16 bits, saturating, cleared by any write */
#define BLT_CNT_MASK                 0xFFFFu

#endif
