/* =============================================================================
 * cpd_regs.h : Cannes-SCPPM register map
 * ============================================================================= */

#ifndef CPD_REGS_H
#define CPD_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------- */
#define CPD_REG_ID                    0x000u
#define CPD_REG_VERSION               0x004u
#define CPD_REG_CTRL                  0x008u
#define CPD_REG_ERROR                 0x00Cu
#define CPD_REG_FT_RATE               0x010u
#define CPD_REG_FT_PHASE              0x014u
#define CPD_REG_FT_START              0x018u
#define CPD_REG_FT_ARM                0x01Cu
#define CPD_REG_FM_MODE               0x020u
#define CPD_REG_LOOP_GAIN             0x030u
#define CPD_REG_LOCK_THR              0x034u
#define CPD_REG_LOS                   0x038u
#define CPD_REG_ACQ_DETECT            0x040u
#define CPD_REG_ACQ_SYNC              0x044u
#define CPD_REG_STATUS                0x080u
#define CPD_REG_TIMEBASE              0x084u
#define CPD_REG_BURST_NUM             0x088u
#define CPD_REG_CNT_CLEAR             0x0F0u

/* -----------------------------------------------------------------------------
 * Counters
 * ----------------------------------------------------------------------------- */
#define CPD_REG_CNT_EVENTS            0x100u
#define CPD_REG_CNT_WIN_ERRORS        0x104u
#define CPD_REG_CNT_BURSTS            0x108u
#define CPD_REG_CNT_SYNCS             0x10Cu
#define CPD_REG_CNT_SYNC_MISSES       0x110u
#define CPD_REG_CNT_HDR_CORRECTED     0x114u
#define CPD_REG_CNT_HDR_FAILED        0x118u
#define CPD_REG_CNT_CW_ACCEPTED       0x11Cu
#define CPD_REG_CNT_CW_DECODED        0x120u
#define CPD_REG_CNT_CRC_PASSED        0x124u
#define CPD_REG_CNT_CRC_FAILED        0x128u
#define CPD_REG_CNT_ITERATIONS        0x12Cu
#define CPD_REG_CNT_CW_DROPPED        0x130u
#define CPD_REG_CNT_BURSTS_DROPPED    0x134u
#define CPD_REG_CNT_TRUNCATED         0x138u
#define CPD_REG_CNT_REC_OVERFLOW      0x13Cu
#define CPD_REG_CNT_CW_DISCARDED      0x140u
#define CPD_REG_CNT_DEC_BUSY          0x144u

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */
#define CPD_ID_RESET                  0x43504430u
#define CPD_ERROR_RESET               0x00000000u
#define CPD_FT_RATE_RESET             0x08000000u
#define CPD_FT_PHASE_RESET            0x00000000u
#define CPD_FT_START_RESET            0x00000000u
#define CPD_FT_ARM_RESET              0x00000000u
#define CPD_FM_MODE_RESET             0x00000008u
#define CPD_LOOP_GAIN_RESET           0x00000B09u
#define CPD_LOCK_THR_RESET            0x00000200u
#define CPD_LOS_RESET                 0x00000218u
#define CPD_ACQ_DETECT_RESET          0x00100020u
#define CPD_ACQ_SYNC_RESET            0x01900E74u
#define CPD_TIMEBASE_RESET            0x00000000u
#define CPD_BURST_NUM_RESET           0x00000000u
#define CPD_CNT_CLEAR_RESET           0x00000000u

/* -----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------- */
#define CPD_FIELD(value, name)        (((value) & name##_MASK) >> name##_SHIFT)

/* VERSION */
#define CPD_VERSION_MINOR_SHIFT       0u
#define CPD_VERSION_MINOR_MASK        0x000000FFu
#define CPD_VERSION_MAJOR_SHIFT       8u
#define CPD_VERSION_MAJOR_MASK        0x0000FF00u
#define CPD_VERSION_EN_ACQ_SHIFT      16u
#define CPD_VERSION_EN_ACQ_MASK       0x00010000u
#define CPD_VERSION_MAX_M_SHIFT       24u
#define CPD_VERSION_MAX_M_MASK        0xFF000000u

/* CTRL */
#define CPD_CTRL_ENABLE_SHIFT         0u
#define CPD_CTRL_ENABLE_MASK          0x00000001u
#define CPD_CTRL_SOFT_RESET_SHIFT     1u
#define CPD_CTRL_SOFT_RESET_MASK      0x00000002u
#define CPD_CTRL_FT_EN_SHIFT          2u
#define CPD_CTRL_FT_EN_MASK           0x00000004u
#define CPD_CTRL_FM_EN_SHIFT          3u
#define CPD_CTRL_FM_EN_MASK           0x00000008u
#define CPD_CTRL_ES_EN_SHIFT          4u
#define CPD_CTRL_ES_EN_MASK           0x00000010u
#define CPD_CTRL_ITER_MAX_SHIFT       8u
#define CPD_CTRL_ITER_MAX_MASK        0x00000F00u

/* ERROR */
#define CPD_ERROR_FM_REFUSED_SHIFT    0u
#define CPD_ERROR_FM_REFUSED_MASK     0x00000001u
#define CPD_ERROR_REC_OVERFLOW_SHIFT  1u
#define CPD_ERROR_REC_OVERFLOW_MASK   0x00000002u

/* FT_ARM and CNT_CLEAR */
#define CPD_FT_ARM_ARM_SHIFT          0u
#define CPD_FT_ARM_ARM_MASK           0x00000001u
#define CPD_CNT_CLEAR_CLEAR_SHIFT     0u
#define CPD_CNT_CLEAR_CLEAR_MASK      0x00000001u

/* FM_MODE */
#define CPD_FM_MODE_M_SHIFT           0u
#define CPD_FM_MODE_M_MASK            0x00000003u
#define CPD_FM_MODE_RATE_SHIFT        2u
#define CPD_FM_MODE_RATE_MASK         0x0000000Cu
#define CPD_FM_MODE_COUNT_SHIFT       4u
#define CPD_FM_MODE_COUNT_MASK        0x000007F0u

/* LOOP_GAIN, LOCK_THR and LOS */
#define CPD_LOOP_GAIN_KP_SHIFT        0u
#define CPD_LOOP_GAIN_KP_MASK         0x0000000Fu
#define CPD_LOOP_GAIN_KI_SHIFT        8u
#define CPD_LOOP_GAIN_KI_MASK         0x00000F00u
#define CPD_LOCK_THR_THRESHOLD_SHIFT  0u
#define CPD_LOCK_THR_THRESHOLD_MASK   0x0000FFFFu
#define CPD_LOS_SYMS_SHIFT            0u
#define CPD_LOS_SYMS_MASK             0x000000FFu
#define CPD_LOS_LEVEL_SHIFT           8u
#define CPD_LOS_LEVEL_MASK            0x00000F00u

/* ACQ_DETECT and ACQ_SYNC */
#define CPD_ACQ_DETECT_MIN_SHIFT      0u
#define CPD_ACQ_DETECT_MIN_MASK       0x00000FFFu
#define CPD_ACQ_DETECT_BG_MUL_SHIFT   16u
#define CPD_ACQ_DETECT_BG_MUL_MASK    0x00FF0000u
#define CPD_ACQ_SYNC_FLOOR_SHIFT      0u
#define CPD_ACQ_SYNC_FLOOR_MASK       0x000000FFu
#define CPD_ACQ_SYNC_BG_MUL_SHIFT     8u
#define CPD_ACQ_SYNC_BG_MUL_MASK      0x0000FF00u
#define CPD_ACQ_SYNC_WINDOW_SHIFT     16u
#define CPD_ACQ_SYNC_WINDOW_MASK      0x03FF0000u

/* STATUS */
#define CPD_STATUS_STATE_SHIFT        0u
#define CPD_STATUS_STATE_MASK         0x00000007u
#define CPD_STATUS_LOCK_SHIFT         3u
#define CPD_STATUS_LOCK_MASK          0x00000008u
#define CPD_STATUS_ARM_PENDING_SHIFT  4u
#define CPD_STATUS_ARM_PENDING_MASK   0x00000010u
#define CPD_STATUS_SRST_ACTIVE_SHIFT  5u
#define CPD_STATUS_SRST_ACTIVE_MASK   0x00000020u
#define CPD_STATUS_OUT_BUSY_SHIFT     6u
#define CPD_STATUS_OUT_BUSY_MASK      0x00000040u
#define CPD_STATUS_HB_SHIFT           8u
#define CPD_STATUS_HB_MASK            0x0000FF00u
#define CPD_STATUS_QUEUE_SHIFT        16u
#define CPD_STATUS_QUEUE_MASK         0x001F0000u

/* Burst states */
#define CPD_STATE_IDLE                0u
#define CPD_STATE_SEARCH              1u
#define CPD_STATE_HEADER              2u
#define CPD_STATE_PAD                 3u
#define CPD_STATE_PAYLOAD             4u
#define CPD_STATE_SYNC                5u

/* Half-buffer states, two bits for half-buffer h at CPD_STATUS_HB_SHIFT + 2h */
#define CPD_HB_FREE                   0u
#define CPD_HB_FILLING                1u
#define CPD_HB_FULL                   2u
#define CPD_HB_DECODING               3u

#endif /* CPD_REGS_H */
