/* =============================================================================
 * cpd_fpc_regs.h : fine-pointing controller register map
 * ============================================================================= */

#ifndef CPD_FPC_REGS_H
#define CPD_FPC_REGS_H

/* -----------------------------------------------------------------------------
 * Register addresses
 * ----------------------------------------------------------------------------- */
#define CPD_FPC_REG_ID                        0x000u
#define CPD_FPC_REG_VERSION                   0x004u
#define CPD_FPC_REG_CTRL                      0x008u
#define CPD_FPC_REG_MODE                      0x00Cu
#define CPD_FPC_REG_STATUS                    0x010u
#define CPD_FPC_REG_IRQ_MASK                  0x014u
#define CPD_FPC_REG_OPEN_X                    0x018u
#define CPD_FPC_REG_OPEN_Y                    0x01Cu
#define CPD_FPC_REG_LAST_ERR                  0x020u
#define CPD_FPC_REG_LAST_SIGMA                0x024u
#define CPD_FPC_REG_LAST_DRIVE                0x028u

/* Counters */
#define CPD_FPC_REG_CNT_TICK                  0x040u
#define CPD_FPC_REG_CNT_DARK                  0x044u
#define CPD_FPC_REG_CNT_TIMEOUT               0x048u
#define CPD_FPC_REG_CNT_OVERRUN               0x04Cu
#define CPD_FPC_REG_CNT_TLM_DROP              0x050u
#define CPD_FPC_REG_CNT_LIMIT                 0x054u
#define CPD_FPC_REG_CNT_ACQ                   0x058u
#define CPD_FPC_REG_CNT_LOS                   0x05Cu
#define CPD_FPC_REG_CNT_SCAN_FAIL             0x060u

/* Statistics */
#define CPD_FPC_REG_STAT_MSX                  0x070u
#define CPD_FPC_REG_STAT_MSY                  0x074u
#define CPD_FPC_REG_STAT_SEQ                  0x078u

/* Loop set, shadow copy */
#define CPD_FPC_REG_SPU                       0x100u
#define CPD_FPC_REG_TICK_TO                   0x104u
#define CPD_FPC_REG_DARK_A                    0x108u
#define CPD_FPC_REG_DARK_B                    0x10Cu
#define CPD_FPC_REG_DARK_C                    0x110u
#define CPD_FPC_REG_DARK_D                    0x114u
#define CPD_FPC_REG_SIG_MIN                   0x118u
#define CPD_FPC_REG_ACQ_THR                   0x11Cu
#define CPD_FPC_REG_SETPOINT                  0x120u
#define CPD_FPC_REG_MAT00                     0x124u
#define CPD_FPC_REG_MAT01                     0x128u
#define CPD_FPC_REG_MAT10                     0x12Cu
#define CPD_FPC_REG_MAT11                     0x130u
#define CPD_FPC_REG_INT_DB                    0x134u
#define CPD_FPC_REG_OUT_CFG                   0x138u
#define CPD_FPC_REG_LIMIT_X                   0x13Cu
#define CPD_FPC_REG_LIMIT_Y                   0x140u
#define CPD_FPC_REG_SLEW                      0x144u
#define CPD_FPC_REG_PARK                      0x148u
#define CPD_FPC_REG_SCAN_CTR                  0x14Cu
#define CPD_FPC_REG_SCAN_CFG                  0x150u
#define CPD_FPC_REG_DWELL_ACQ                 0x154u
#define CPD_FPC_REG_LOS_HOLD                  0x158u
#define CPD_FPC_REG_SECT_X                    0x15Cu
#define CPD_FPC_REG_SECT_Y                    0x160u
#define CPD_FPC_REG_COEF                      0x200u

/* Coefficient c of section s of axis a (0 for X, 1 for Y) */
#define CPD_FPC_COEF_ADDR(a, s, c)            (CPD_FPC_REG_COEF + 0x80u * (a) + 0x20u * (s) + 4u * (c))
#define CPD_FPC_COEF_B0                       0u
#define CPD_FPC_COEF_B1                       1u
#define CPD_FPC_COEF_B2                       2u
#define CPD_FPC_COEF_A1                       3u
#define CPD_FPC_COEF_A2                       4u

/* -----------------------------------------------------------------------------
 * Fixed values and reset values
 * ----------------------------------------------------------------------------- */
#define CPD_FPC_ID_VALUE                      0x46504331u
#define CPD_FPC_VERSION_VALUE                 0x00010000u
#define CPD_FPC_IRQ_MASK_RESET                0x00000000u
#define CPD_FPC_OPEN_X_RESET                  0x00000000u
#define CPD_FPC_OPEN_Y_RESET                  0x00000000u
#define CPD_FPC_SPU_RESET                     0x00000000u
#define CPD_FPC_TICK_TO_RESET                 0x00010000u
#define CPD_FPC_DARK_A_RESET                  0x00000000u
#define CPD_FPC_DARK_B_RESET                  0x00000000u
#define CPD_FPC_DARK_C_RESET                  0x00000000u
#define CPD_FPC_DARK_D_RESET                  0x00000000u
#define CPD_FPC_SIG_MIN_RESET                 0x00000010u
#define CPD_FPC_ACQ_THR_RESET                 0x00000100u
#define CPD_FPC_SETPOINT_RESET                0x00000000u
#define CPD_FPC_MAT00_RESET                   0x00000000u
#define CPD_FPC_MAT01_RESET                   0x00000000u
#define CPD_FPC_MAT10_RESET                   0x00000000u
#define CPD_FPC_MAT11_RESET                   0x00000000u
#define CPD_FPC_INT_DB_RESET                  0x00000000u
#define CPD_FPC_OUT_CFG_RESET                 0x00000000u
#define CPD_FPC_LIMIT_X_RESET                 0x7FFF8000u
#define CPD_FPC_LIMIT_Y_RESET                 0x7FFF8000u
#define CPD_FPC_SLEW_RESET                    0x0000FFFFu
#define CPD_FPC_PARK_RESET                    0x00000000u
#define CPD_FPC_SCAN_CTR_RESET                0x00000000u
#define CPD_FPC_SCAN_CFG_RESET                0x00000000u
#define CPD_FPC_DWELL_ACQ_RESET               0x00010001u
#define CPD_FPC_LOS_HOLD_RESET                0x00000001u
#define CPD_FPC_SECT_X_RESET                  0x08080808u
#define CPD_FPC_SECT_Y_RESET                  0x08080808u
#define CPD_FPC_COEF_RESET                    0x00000000u

/* Smallest values stored */
#define CPD_FPC_TICK_TO_MIN                   128u
#define CPD_FPC_SIG_MIN_MIN                   16u

/* -----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------- */
#define CPD_FPC_FIELD(value, name)            (((value) & name##_MASK) >> name##_SHIFT)

/* CTRL, action bits */
#define CPD_FPC_CTRL_COMMIT_SHIFT             0u
#define CPD_FPC_CTRL_COMMIT_MASK              0x00000001u
#define CPD_FPC_CTRL_SRST_SHIFT               1u
#define CPD_FPC_CTRL_SRST_MASK                0x00000002u
#define CPD_FPC_CTRL_CNT_CLR_SHIFT            2u
#define CPD_FPC_CTRL_CNT_CLR_MASK             0x00000004u

/* MODE, the request when written and the current state when read */
#define CPD_FPC_MODE_REQUESTED_SHIFT          0u
#define CPD_FPC_MODE_REQUESTED_MASK           0x00000007u
#define CPD_FPC_MODE_CURRENT_SHIFT            0u
#define CPD_FPC_MODE_CURRENT_MASK             0x00000007u
#define CPD_FPC_MODE_REQUEST_SHIFT            4u
#define CPD_FPC_MODE_REQUEST_MASK             0x00000010u
#define CPD_FPC_MODE_HOLD_SHIFT               5u
#define CPD_FPC_MODE_HOLD_MASK                0x00000020u

/* Mode codes */
#define CPD_FPC_MODE_IDLE                     0u
#define CPD_FPC_MODE_OPEN                     1u
#define CPD_FPC_MODE_SCAN                     2u
#define CPD_FPC_MODE_TRACK                    3u
#define CPD_FPC_MODE_HOLD                     4u

/* STATUS, write one to clear below bit 8 */
#define CPD_FPC_STATUS_MASK                   0x000000FFu
#define CPD_FPC_STATUS_ACQ_SHIFT              0u
#define CPD_FPC_STATUS_ACQ_MASK               0x00000001u
#define CPD_FPC_STATUS_LOS_SHIFT              1u
#define CPD_FPC_STATUS_LOS_MASK               0x00000002u
#define CPD_FPC_STATUS_SCAN_FAIL_SHIFT        2u
#define CPD_FPC_STATUS_SCAN_FAIL_MASK         0x00000004u
#define CPD_FPC_STATUS_OVERRUN_SHIFT          3u
#define CPD_FPC_STATUS_OVERRUN_MASK           0x00000008u
#define CPD_FPC_STATUS_TLM_DROP_SHIFT         4u
#define CPD_FPC_STATUS_TLM_DROP_MASK          0x00000010u
#define CPD_FPC_STATUS_LIMIT_SHIFT            5u
#define CPD_FPC_STATUS_LIMIT_MASK             0x00000020u
#define CPD_FPC_STATUS_COMMIT_DONE_SHIFT      6u
#define CPD_FPC_STATUS_COMMIT_DONE_MASK       0x00000040u
#define CPD_FPC_STATUS_COMMIT_REFUSED_SHIFT   7u
#define CPD_FPC_STATUS_COMMIT_REFUSED_MASK    0x00000080u
#define CPD_FPC_STATUS_COMMIT_PENDING_SHIFT   16u
#define CPD_FPC_STATUS_COMMIT_PENDING_MASK    0x00010000u
#define CPD_FPC_STATUS_SRST_BUSY_SHIFT        17u
#define CPD_FPC_STATUS_SRST_BUSY_MASK         0x00020000u

/* Single-field registers */
#define CPD_FPC_IRQ_MASK_MASK                 0x000000FFu
#define CPD_FPC_OPEN_X_MASK                   0x0000FFFFu
#define CPD_FPC_OPEN_Y_MASK                   0x0000FFFFu
#define CPD_FPC_LAST_SIGMA_MASK               0x3FFFFFFFu
#define CPD_FPC_SPU_MASK                      0x00000FFFu
#define CPD_FPC_TICK_TO_MASK                  0x00FFFFFFu
#define CPD_FPC_DARK_A_MASK                   0x0FFFFFFFu
#define CPD_FPC_DARK_B_MASK                   0x0FFFFFFFu
#define CPD_FPC_DARK_C_MASK                   0x0FFFFFFFu
#define CPD_FPC_DARK_D_MASK                   0x0FFFFFFFu
#define CPD_FPC_SIG_MIN_MASK                  0x3FFFFFFFu
#define CPD_FPC_ACQ_THR_MASK                  0x3FFFFFFFu
#define CPD_FPC_MAT00_MASK                    0x00FFFFFFu
#define CPD_FPC_MAT01_MASK                    0x00FFFFFFu
#define CPD_FPC_MAT10_MASK                    0x00FFFFFFu
#define CPD_FPC_MAT11_MASK                    0x00FFFFFFu
#define CPD_FPC_INT_DB_MASK                   0x0000FFFFu
#define CPD_FPC_SLEW_MASK                     0x0000FFFFu
#define CPD_FPC_COEF_MASK                     0x00FFFFFFu

/* LAST_ERR and LAST_DRIVE */
#define CPD_FPC_LAST_ERR_E_X_SHIFT            0u
#define CPD_FPC_LAST_ERR_E_X_MASK             0x0000FFFFu
#define CPD_FPC_LAST_ERR_E_Y_SHIFT            16u
#define CPD_FPC_LAST_ERR_E_Y_MASK             0xFFFF0000u
#define CPD_FPC_LAST_DRIVE_X_SHIFT            0u
#define CPD_FPC_LAST_DRIVE_X_MASK             0x0000FFFFu
#define CPD_FPC_LAST_DRIVE_Y_SHIFT            16u
#define CPD_FPC_LAST_DRIVE_Y_MASK             0xFFFF0000u

/* SETPOINT, PARK and SCAN_CTR */
#define CPD_FPC_SETPOINT_SP_X_SHIFT           0u
#define CPD_FPC_SETPOINT_SP_X_MASK            0x0000FFFFu
#define CPD_FPC_SETPOINT_SP_Y_SHIFT           16u
#define CPD_FPC_SETPOINT_SP_Y_MASK            0xFFFF0000u
#define CPD_FPC_PARK_X_SHIFT                  0u
#define CPD_FPC_PARK_X_MASK                   0x0000FFFFu
#define CPD_FPC_PARK_Y_SHIFT                  16u
#define CPD_FPC_PARK_Y_MASK                   0xFFFF0000u
#define CPD_FPC_SCAN_CTR_SCAN_CX_SHIFT        0u
#define CPD_FPC_SCAN_CTR_SCAN_CX_MASK         0x0000FFFFu
#define CPD_FPC_SCAN_CTR_SCAN_CY_SHIFT        16u
#define CPD_FPC_SCAN_CTR_SCAN_CY_MASK         0xFFFF0000u

/* OUT_CFG */
#define CPD_FPC_OUT_CFG_DAC_OFFSET_SHIFT      0u
#define CPD_FPC_OUT_CFG_DAC_OFFSET_MASK       0x00000001u
#define CPD_FPC_OUT_CFG_OFF_K_SHIFT           8u
#define CPD_FPC_OUT_CFG_OFF_K_MASK            0x00000F00u
#define CPD_FPC_OUT_CFG_OFF_DEC_SHIFT         12u
#define CPD_FPC_OUT_CFG_OFF_DEC_MASK          0x0000F000u
#define CPD_FPC_OUT_CFG_TLM_DEC_SHIFT         16u
#define CPD_FPC_OUT_CFG_TLM_DEC_MASK          0x000F0000u
#define CPD_FPC_OUT_CFG_TLM_EN_SHIFT          20u
#define CPD_FPC_OUT_CFG_TLM_EN_MASK           0x00100000u
#define CPD_FPC_OUT_CFG_STAT_W_SHIFT          24u
#define CPD_FPC_OUT_CFG_STAT_W_MASK           0x1F000000u

/* LIMIT_X and LIMIT_Y */
#define CPD_FPC_LIMIT_X_LO_SHIFT              0u
#define CPD_FPC_LIMIT_X_LO_MASK               0x0000FFFFu
#define CPD_FPC_LIMIT_X_HI_SHIFT              16u
#define CPD_FPC_LIMIT_X_HI_MASK               0xFFFF0000u
#define CPD_FPC_LIMIT_Y_LO_SHIFT              0u
#define CPD_FPC_LIMIT_Y_LO_MASK               0x0000FFFFu
#define CPD_FPC_LIMIT_Y_HI_SHIFT              16u
#define CPD_FPC_LIMIT_Y_HI_MASK               0xFFFF0000u

/* SCAN_CFG, DWELL_ACQ and LOS_HOLD */
#define CPD_FPC_SCAN_CFG_SCAN_STEP_SHIFT      0u
#define CPD_FPC_SCAN_CFG_SCAN_STEP_MASK       0x0000FFFFu
#define CPD_FPC_SCAN_CFG_SCAN_RINGS_SHIFT     16u
#define CPD_FPC_SCAN_CFG_SCAN_RINGS_MASK      0x003F0000u
#define CPD_FPC_SCAN_CFG_SCAN_RESTART_SHIFT   24u
#define CPD_FPC_SCAN_CFG_SCAN_RESTART_MASK    0x01000000u
#define CPD_FPC_SCAN_CFG_HOLD_TO_SCAN_SHIFT   25u
#define CPD_FPC_SCAN_CFG_HOLD_TO_SCAN_MASK    0x02000000u
#define CPD_FPC_DWELL_ACQ_SCAN_DWELL_SHIFT    0u
#define CPD_FPC_DWELL_ACQ_SCAN_DWELL_MASK     0x0000FFFFu
#define CPD_FPC_DWELL_ACQ_ACQ_N_SHIFT         16u
#define CPD_FPC_DWELL_ACQ_ACQ_N_MASK          0x00FF0000u
#define CPD_FPC_LOS_HOLD_LOS_N_SHIFT          0u
#define CPD_FPC_LOS_HOLD_LOS_N_MASK           0x0000FFFFu
#define CPD_FPC_LOS_HOLD_HOLD_MAX_SHIFT       16u
#define CPD_FPC_LOS_HOLD_HOLD_MAX_MASK        0xFFFF0000u

/* SECT_X and SECT_Y, fields of section s shifted left by CPD_FPC_SECT_X_STRIDE * s */
#define CPD_FPC_SECT_X_STRIDE                 8u
#define CPD_FPC_SECT_X_SHIFT_SHIFT            0u
#define CPD_FPC_SECT_X_SHIFT_MASK             0x00000007u
#define CPD_FPC_SECT_X_BYPASS_SHIFT           3u
#define CPD_FPC_SECT_X_BYPASS_MASK            0x00000008u
#define CPD_FPC_SECT_X_INTEGRATOR_SHIFT       4u
#define CPD_FPC_SECT_X_INTEGRATOR_MASK        0x00000010u

#endif /* CPD_FPC_REGS_H */
