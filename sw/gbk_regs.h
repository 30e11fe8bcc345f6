/* =============================================================================
 * gbk_regs.h : Grosbeak-RXDSP register map for software
 * =============================================================================
 */

#ifndef GBK_REGS_H
#define GBK_REGS_H

/* Addresses are byte offsets from the block's APB base. Every register is
 * 32 bits wide. A field is read as (value & MASK) >> SHIFT, and signed fields
 * are two's complement of the width given by their mask. */

/* -----------------------------------------------------------------------------
 * Block control
 * -------------------------------------------------------------------------- */
#define GBK_ID                          0x0000u
#define GBK_ID_RESET                    0x47424B01u

#define GBK_CAP                         0x0004u
#define GBK_CAP_HAS_MLSE_SHIFT          0
#define GBK_CAP_HAS_MLSE_MASK           0x00000001u
#define GBK_CAP_HAS_MONITOR_SHIFT       1
#define GBK_CAP_HAS_MONITOR_MASK        0x00000002u
#define GBK_CAP_SYMBOLS_SHIFT           16
#define GBK_CAP_SYMBOLS_MASK            0xFFFF0000u

#define GBK_CTRL                        0x0008u
#define GBK_CTRL_RESET                  0x00000000u
#define GBK_CTRL_SOFT_RESET_SHIFT       0
#define GBK_CTRL_SOFT_RESET_MASK        0x00000001u

/* Write one for a single-cycle action, reads zero */
#define GBK_COMMIT                      0x000Cu
#define GBK_COMMIT_RESET                0x00000000u
#define GBK_COMMIT_MASK_SHIFT           0
#define GBK_COMMIT_MASK_MASK            0x0000001Fu
#define GBK_COMMIT_FFE                  0x00000001u
#define GBK_COMMIT_DFE                  0x00000002u
#define GBK_COMMIT_SLICER               0x00000004u
#define GBK_COMMIT_MLSE                 0x00000008u
#define GBK_COMMIT_MODE                 0x00000010u

#define GBK_SET_ID                      0x0010u
#define GBK_SET_ID_RESET                0x00000000u
#define GBK_SET_ID_ID_SHIFT             0
#define GBK_SET_ID_ID_MASK              0x0000001Fu

#define GBK_STATUS                      0x0014u
#define GBK_STATUS_RESET                0x00000000u
#define GBK_STATUS_SOFT_RESET_SHIFT     0
#define GBK_STATUS_SOFT_RESET_MASK      0x00000001u
#define GBK_STATUS_SEQ_BUSY_SHIFT       1
#define GBK_STATUS_SEQ_BUSY_MASK        0x00000002u
#define GBK_STATUS_SEQ_DONE_SHIFT       2
#define GBK_STATUS_SEQ_DONE_MASK        0x00000004u
#define GBK_STATUS_CDR_LOCKED_SHIFT     3
#define GBK_STATUS_CDR_LOCKED_MASK      0x00000008u
#define GBK_STATUS_LOL_SHIFT            4
#define GBK_STATUS_LOL_MASK             0x00000010u

/* Write one to clear */
#define GBK_IRQ_STATUS                  0x0018u
#define GBK_IRQ_STATUS_RESET            0x00000000u
#define GBK_IRQ_ENABLE                  0x001Cu
#define GBK_IRQ_ENABLE_RESET            0x00000000u
#define GBK_IRQ_MASK                    0x000001FFu
#define GBK_IRQ_CLIP                    0x00000001u
#define GBK_IRQ_CAL_SAT                 0x00000002u
#define GBK_IRQ_ADAPT_SAT               0x00000004u
#define GBK_IRQ_CDR_SAT                 0x00000008u
#define GBK_IRQ_SEQ_TIMEOUT             0x00000010u
#define GBK_IRQ_SEQ_DONE                0x00000020u
#define GBK_IRQ_LOL                     0x00000040u
#define GBK_IRQ_PRBS_ERR                0x00000080u
#define GBK_IRQ_MON_SAT                 0x00000100u

/* -----------------------------------------------------------------------------
 * Coefficient shadows
 * -------------------------------------------------------------------------- */
#define GBK_FFE_TAPS                    12u
#define GBK_FFE_TAP(k)                  (0x0040u + 4u * (unsigned)(k))
#define GBK_FFE_TAP_RESET(k)            ((unsigned)(k) == 2u ? 0x00000050u : \
                                         (unsigned)(k) == 1u || (unsigned)(k) == 3u ? 0x000000F8u : 0x00000000u)
#define GBK_FFE_TAP_TAP_SHIFT           0
#define GBK_FFE_TAP_TAP_MASK            0x000000FFu

/* Range 0..11, a larger value stores 11 */
#define GBK_FFE_CURSOR                  0x0070u
#define GBK_FFE_CURSOR_RESET            0x00000002u
#define GBK_FFE_CURSOR_P_SHIFT          0
#define GBK_FFE_CURSOR_P_MASK           0x0000000Fu
#define GBK_FFE_CURSOR_P_MAX            11u

#define GBK_DFE_TAP                     0x0074u
#define GBK_DFE_TAP_RESET               0x00000009u
#define GBK_DFE_TAP_TAP_SHIFT           0
#define GBK_DFE_TAP_TAP_MASK            0x000000FFu

#define GBK_LEVELS                      0x0078u
#define GBK_LEVELS_RESET                0x6020E0A0u
#define GBK_LEVELS_L0_SHIFT             0
#define GBK_LEVELS_L0_MASK              0x000000FFu
#define GBK_LEVELS_L1_SHIFT             8
#define GBK_LEVELS_L1_MASK              0x0000FF00u
#define GBK_LEVELS_L2_SHIFT             16
#define GBK_LEVELS_L2_MASK              0x00FF0000u
#define GBK_LEVELS_L3_SHIFT             24
#define GBK_LEVELS_L3_MASK              0xFF000000u

#define GBK_THRESH                      0x007Cu
#define GBK_THRESH_RESET                0x004000C0u
#define GBK_THRESH_T0_SHIFT             0
#define GBK_THRESH_T0_MASK              0x000000FFu
#define GBK_THRESH_T1_SHIFT             8
#define GBK_THRESH_T1_MASK              0x0000FF00u
#define GBK_THRESH_T2_SHIFT             16
#define GBK_THRESH_T2_MASK              0x00FF0000u

#define GBK_ALPHA                       0x0080u
#define GBK_ALPHA_RESET                 0x00000000u
#define GBK_ALPHA_ALPHA_SHIFT           0
#define GBK_ALPHA_ALPHA_MASK            0x000000FFu

/* MLSE_EN is read-only zero where no detector is built */
#define GBK_MODE                        0x0084u
#define GBK_MODE_RESET                  0x00000000u
#define GBK_MODE_PRECODE_SHIFT          0
#define GBK_MODE_PRECODE_MASK           0x00000001u
#define GBK_MODE_MLSE_EN_SHIFT          1
#define GBK_MODE_MLSE_EN_MASK           0x00000002u
#define GBK_MODE_THRESH_PROG_SHIFT      2
#define GBK_MODE_THRESH_PROG_MASK       0x00000004u

/* -----------------------------------------------------------------------------
 * Active set, read only, same fields as the shadows
 * -------------------------------------------------------------------------- */
#define GBK_ACT_FFE_TAP(k)              (0x00C0u + 4u * (unsigned)(k))
#define GBK_ACT_FFE_TAP_RESET(k)        GBK_FFE_TAP_RESET(k)
#define GBK_ACT_FFE_CURSOR              0x00F0u
#define GBK_ACT_FFE_CURSOR_RESET        GBK_FFE_CURSOR_RESET
#define GBK_ACT_DFE_TAP                 0x00F4u
#define GBK_ACT_DFE_TAP_RESET           GBK_DFE_TAP_RESET
#define GBK_ACT_LEVELS                  0x00F8u
#define GBK_ACT_LEVELS_RESET            GBK_LEVELS_RESET
#define GBK_ACT_THRESH                  0x00FCu
#define GBK_ACT_THRESH_RESET            GBK_THRESH_RESET
#define GBK_ACT_ALPHA                   0x0100u
#define GBK_ACT_ALPHA_RESET             GBK_ALPHA_RESET
#define GBK_ACT_MODE                    0x0104u
#define GBK_ACT_MODE_RESET              GBK_MODE_RESET

/* -----------------------------------------------------------------------------
 * Calibration
 * -------------------------------------------------------------------------- */
#define GBK_CAL_CTRL                    0x0200u
#define GBK_CAL_CTRL_RESET              0x00000010u
#define GBK_CAL_CTRL_OFS_EN_SHIFT       0
#define GBK_CAL_CTRL_OFS_EN_MASK        0x00000001u
#define GBK_CAL_CTRL_GAIN_EN_SHIFT      1
#define GBK_CAL_CTRL_GAIN_EN_MASK       0x00000002u
#define GBK_CAL_CTRL_SKEW_EN_SHIFT      2
#define GBK_CAL_CTRL_SKEW_EN_MASK       0x00000004u
#define GBK_CAL_CTRL_GEAR_EN_SHIFT      4
#define GBK_CAL_CTRL_GEAR_EN_MASK       0x00000010u

/* WIN_LOG2 range 8..15, SUB_LOG2 range 4..WIN_LOG2 */
#define GBK_CAL_WINDOW                  0x0204u
#define GBK_CAL_WINDOW_RESET            0x0000008Cu
#define GBK_CAL_WINDOW_WIN_LOG2_SHIFT   0
#define GBK_CAL_WINDOW_WIN_LOG2_MASK    0x0000000Fu
#define GBK_CAL_WINDOW_WIN_LOG2_MIN     8u
#define GBK_CAL_WINDOW_WIN_LOG2_MAX     15u
#define GBK_CAL_WINDOW_SUB_LOG2_SHIFT   4
#define GBK_CAL_WINDOW_SUB_LOG2_MASK    0x000000F0u
#define GBK_CAL_WINDOW_SUB_LOG2_MIN     4u

#define GBK_CAL_GAIN                    0x0208u
#define GBK_CAL_GAIN_RESET              0x00000233u
#define GBK_CAL_GAIN_OFS_SHIFT_SHIFT    0
#define GBK_CAL_GAIN_OFS_SHIFT_MASK     0x0000000Fu
#define GBK_CAL_GAIN_GAIN_SHIFT_SHIFT   4
#define GBK_CAL_GAIN_GAIN_SHIFT_MASK    0x000000F0u
#define GBK_CAL_GAIN_SKEW_SHIFT_SHIFT   8
#define GBK_CAL_GAIN_SKEW_SHIFT_MASK    0x00000F00u

#define GBK_CAL_FLOOR                   0x020Cu
#define GBK_CAL_FLOOR_RESET             0x50006000u
#define GBK_CAL_FLOOR_WINDOW_SHIFT      0
#define GBK_CAL_FLOOR_WINDOW_MASK       0x0000FFFFu
#define GBK_CAL_FLOOR_SUB_SHIFT         16
#define GBK_CAL_FLOOR_SUB_MASK          0xFFFF0000u

/* SAT bits are sticky, write one to clear */
#define GBK_CAL_STATUS                  0x0210u
#define GBK_CAL_STATUS_RESET            0x00000000u
#define GBK_CAL_STATUS_SETTLED_SHIFT    0
#define GBK_CAL_STATUS_SETTLED_MASK     0x00000007u
#define GBK_CAL_STATUS_DISCARDED_SHIFT  3
#define GBK_CAL_STATUS_DISCARDED_MASK   0x00000008u
#define GBK_CAL_STATUS_SAT_SHIFT        8
#define GBK_CAL_STATUS_SAT_MASK         0x00000700u

#define GBK_CAL_SKEW_GEAR               0x0214u
#define GBK_CAL_SKEW_GEAR_RESET         0x00000401u
#define GBK_CAL_SKEW_GEAR_FAST_SHIFT_SHIFT   0
#define GBK_CAL_SKEW_GEAR_FAST_SHIFT_MASK    0x0000000Fu
#define GBK_CAL_SKEW_GEAR_FAST_WINDOWS_SHIFT 8
#define GBK_CAL_SKEW_GEAR_FAST_WINDOWS_MASK  0x0000FF00u

/* Settle bounds in 1/16 of a trim code */
#define GBK_CAL_BOUND                   0x0218u
#define GBK_CAL_BOUND_RESET             0x0030A080u
#define GBK_CAL_BOUND_OFS_SHIFT         0
#define GBK_CAL_BOUND_OFS_MASK          0x000000FFu
#define GBK_CAL_BOUND_GAIN_SHIFT        8
#define GBK_CAL_BOUND_GAIN_MASK         0x0000FF00u
#define GBK_CAL_BOUND_SKEW_SHIFT        16
#define GBK_CAL_BOUND_SKEW_MASK         0x00FF0000u

/* Per-interleave arrays, k < SYMBOLS/2 */
#define GBK_TRIM(k)                     (0x1000u + 4u * (unsigned)(k))
#define GBK_TRIM_RESET                  0x00000000u
#define GBK_TRIM_OFFSET_SHIFT           0
#define GBK_TRIM_OFFSET_MASK            0x0000003Fu
#define GBK_TRIM_GAIN_SHIFT             8
#define GBK_TRIM_GAIN_MASK              0x00003F00u
#define GBK_TRIM_DELAY_SHIFT            16
#define GBK_TRIM_DELAY_MASK             0x003F0000u

#define GBK_RES(k)                      (0x1100u + 4u * (unsigned)(k))
#define GBK_RES_RESET                   0x00000000u
#define GBK_RES_OFFSET_SHIFT            0
#define GBK_RES_OFFSET_MASK             0x000000FFu
#define GBK_RES_GAIN_SHIFT              16
#define GBK_RES_GAIN_MASK               0x00FF0000u

/* Sticky, write one to clear. CLIP(1) exists only when SYMBOLS/2 > 32. */
#define GBK_CLIP(w)                     (0x1200u + 4u * (unsigned)(w))
#define GBK_CLIP_RESET                  0x00000000u
#define GBK_CLIP_BIT(k)                 (1u << ((unsigned)(k) % 32u))

/* -----------------------------------------------------------------------------
 * CDR
 * -------------------------------------------------------------------------- */
#define GBK_CDR_CTRL                    0x0300u
#define GBK_CDR_CTRL_RESET              0x0000A40Eu
#define GBK_CDR_CTRL_EN_SHIFT           0
#define GBK_CDR_CTRL_EN_MASK            0x00000001u
#define GBK_CDR_CTRL_FD_EN_SHIFT        1
#define GBK_CDR_CTRL_FD_EN_MASK         0x00000002u
#define GBK_CDR_CTRL_GEAR_EN_SHIFT      2
#define GBK_CDR_CTRL_GEAR_EN_MASK       0x00000004u
#define GBK_CDR_CTRL_DFE_SUB_SHIFT      3
#define GBK_CDR_CTRL_DFE_SUB_MASK       0x00000008u
#define GBK_CDR_CTRL_KP_SHIFT_SHIFT     8
#define GBK_CDR_CTRL_KP_SHIFT_MASK      0x00000F00u
#define GBK_CDR_CTRL_KI_SHIFT_SHIFT     12
#define GBK_CDR_CTRL_KI_SHIFT_MASK      0x0000F000u

#define GBK_PI_CODE                     0x0304u
#define GBK_PI_CODE_RESET               0x00000000u
#define GBK_PI_CODE_CODE_SHIFT          0
#define GBK_PI_CODE_CODE_MASK           0x0000007Fu

#define GBK_CDR_PHASE                   0x0308u
#define GBK_CDR_PHASE_RESET             0x00000000u
#define GBK_CDR_PHASE_PHASE_SHIFT       0
#define GBK_CDR_PHASE_PHASE_MASK        0x0000FFFFu

#define GBK_CDR_FREQ                    0x030Cu
#define GBK_CDR_FREQ_RESET              0x00000000u
#define GBK_CDR_FREQ_FREQ_SHIFT         0
#define GBK_CDR_FREQ_FREQ_MASK          0x00FFFFFFu

/* Bits 8 to 11 are sticky, write one to clear */
#define GBK_CDR_STATUS                  0x0310u
#define GBK_CDR_STATUS_RESET            0x00000000u
#define GBK_CDR_STATUS_LOCKED_SHIFT     0
#define GBK_CDR_STATUS_LOCKED_MASK      0x00000001u
#define GBK_CDR_STATUS_FD_ARMED_SHIFT   1
#define GBK_CDR_STATUS_FD_ARMED_MASK    0x00000002u
#define GBK_CDR_STATUS_SETTLED_SHIFT    2
#define GBK_CDR_STATUS_SETTLED_MASK     0x00000004u
#define GBK_CDR_STATUS_FREQ_SAT_SHIFT   8
#define GBK_CDR_STATUS_FREQ_SAT_MASK    0x00000100u
#define GBK_CDR_STATUS_SLIP_SHIFT       9
#define GBK_CDR_STATUS_SLIP_MASK        0x00000200u
#define GBK_CDR_STATUS_SUM_SAT_SHIFT    10
#define GBK_CDR_STATUS_SUM_SAT_MASK     0x00000400u
#define GBK_CDR_STATUS_STEPS_SAT_SHIFT  11
#define GBK_CDR_STATUS_STEPS_SAT_MASK   0x00000800u

#define GBK_CDR_LOCK                    0x0314u
#define GBK_CDR_LOCK_RESET              0x02FF0080u
#define GBK_CDR_LOCK_DWELL_SHIFT        0
#define GBK_CDR_LOCK_DWELL_MASK         0x0000FFFFu
#define GBK_CDR_LOCK_LIMIT_SHIFT        16
#define GBK_CDR_LOCK_LIMIT_MASK         0x00FF0000u
#define GBK_CDR_LOCK_AMBIG_SHIFT        24
#define GBK_CDR_LOCK_AMBIG_MASK         0xFF000000u

#define GBK_CDR_FD                      0x0318u
#define GBK_CDR_FD_RESET                0x00000C45u
#define GBK_CDR_FD_FD_SHIFT_SHIFT       0
#define GBK_CDR_FD_FD_SHIFT_MASK        0x0000000Fu
#define GBK_CDR_FD_MEAN_SHIFT_SHIFT     4
#define GBK_CDR_FD_MEAN_SHIFT_MASK      0x00000070u
#define GBK_CDR_FD_KA_SHIFT_SHIFT       8
#define GBK_CDR_FD_KA_SHIFT_MASK        0x00000F00u

#define GBK_CDR_SETTLE                  0x031Cu
#define GBK_CDR_SETTLE_RESET            0x00800040u
#define GBK_CDR_SETTLE_MEAN_LIMIT_SHIFT 0
#define GBK_CDR_SETTLE_MEAN_LIMIT_MASK  0x0000FFFFu
#define GBK_CDR_SETTLE_SLIP_SHIFT       16
#define GBK_CDR_SETTLE_SLIP_MASK        0x00FF0000u

/* -----------------------------------------------------------------------------
 * Adaptation
 * -------------------------------------------------------------------------- */
/* N_LOG2 range 3..15 */
#define GBK_ADAPT_CTRL                  0x0380u
#define GBK_ADAPT_CTRL_RESET            0x00000640u
#define GBK_ADAPT_CTRL_EN_SHIFT         0
#define GBK_ADAPT_CTRL_EN_MASK          0x00000001u
#define GBK_ADAPT_CTRL_N_LOG2_SHIFT     4
#define GBK_ADAPT_CTRL_N_LOG2_MASK      0x000000F0u
#define GBK_ADAPT_CTRL_N_LOG2_MIN       3u
#define GBK_ADAPT_CTRL_FRZ_FFE_SHIFT    8
#define GBK_ADAPT_CTRL_FRZ_FFE_MASK     0x00000100u
#define GBK_ADAPT_CTRL_FRZ_MAIN_SHIFT   9
#define GBK_ADAPT_CTRL_FRZ_MAIN_MASK    0x00000200u
#define GBK_ADAPT_CTRL_FRZ_PRE1_SHIFT   10
#define GBK_ADAPT_CTRL_FRZ_PRE1_MASK    0x00000400u
#define GBK_ADAPT_CTRL_FRZ_DFE_SHIFT    11
#define GBK_ADAPT_CTRL_FRZ_DFE_MASK     0x00000800u
#define GBK_ADAPT_CTRL_FRZ_ALPHA_SHIFT  12
#define GBK_ADAPT_CTRL_FRZ_ALPHA_MASK   0x00001000u
#define GBK_ADAPT_CTRL_FRZ_LEVELS_SHIFT 13
#define GBK_ADAPT_CTRL_FRZ_LEVELS_MASK  0x00002000u

/* Acquisition steps. Each step n adds 2^n / 256 of a coefficient LSB per
 * unit of block sum. ADAPT_TRACK holds the tracking steps in the same layout. */
#define GBK_ADAPT_STEP                  0x0384u
#define GBK_ADAPT_STEP_RESET            0x00002222u
#define GBK_ADAPT_STEP_FFE_SHIFT        0
#define GBK_ADAPT_STEP_FFE_MASK         0x0000000Fu
#define GBK_ADAPT_STEP_DFE_SHIFT        4
#define GBK_ADAPT_STEP_DFE_MASK         0x000000F0u
#define GBK_ADAPT_STEP_ALPHA_SHIFT      8
#define GBK_ADAPT_STEP_ALPHA_MASK       0x00000F00u
#define GBK_ADAPT_STEP_LEVEL_SHIFT      12
#define GBK_ADAPT_STEP_LEVEL_MASK       0x0000F000u

/* Resets to one transition for every eight symbols of the word */
#define GBK_ADAPT_FLOOR                 0x0388u
#define GBK_ADAPT_FLOOR_RESET(symbols)  ((unsigned)(symbols) / 8u)
#define GBK_ADAPT_FLOOR_FLOOR_SHIFT     0
#define GBK_ADAPT_FLOOR_FLOOR_MASK      0x000000FFu

/* LIMIT is sticky, write one to clear */
#define GBK_ADAPT_STATUS                0x038Cu
#define GBK_ADAPT_STATUS_RESET          0x00000000u
#define GBK_ADAPT_STATUS_UPDATES_SHIFT  0
#define GBK_ADAPT_STATUS_UPDATES_MASK   0x0000FFFFu
#define GBK_ADAPT_STATUS_LIMIT_SHIFT    16
#define GBK_ADAPT_STATUS_LIMIT_MASK     0x00010000u
#define GBK_ADAPT_STATUS_TRACKING_SHIFT 20
#define GBK_ADAPT_STATUS_TRACKING_MASK  0x00F00000u
#define GBK_ADAPT_STATUS_SETTLED_SHIFT  24
#define GBK_ADAPT_STATUS_SETTLED_MASK   0x0F000000u

/* Bits of TRACKING, SETTLED and RESTART, one per loop */
#define GBK_ADAPT_LOOP_FFE              0
#define GBK_ADAPT_LOOP_DFE              1
#define GBK_ADAPT_LOOP_ALPHA            2
#define GBK_ADAPT_LOOP_LEVELS           3

#define GBK_ADAPT_TRACK                 0x0390u
#define GBK_ADAPT_TRACK_RESET           0x00000000u
#define GBK_ADAPT_TRACK_FFE_SHIFT       0
#define GBK_ADAPT_TRACK_FFE_MASK        0x0000000Fu
#define GBK_ADAPT_TRACK_DFE_SHIFT       4
#define GBK_ADAPT_TRACK_DFE_MASK        0x000000F0u
#define GBK_ADAPT_TRACK_ALPHA_SHIFT     8
#define GBK_ADAPT_TRACK_ALPHA_MASK      0x00000F00u
#define GBK_ADAPT_TRACK_LEVEL_SHIFT     12
#define GBK_ADAPT_TRACK_LEVEL_MASK      0x0000F000u

/* RESTART is write one for a single-cycle action, reads zero */
#define GBK_ADAPT_GEAR                  0x0394u
#define GBK_ADAPT_GEAR_RESET            0x00000000u
#define GBK_ADAPT_GEAR_ACQ_UPDATES_SHIFT 0
#define GBK_ADAPT_GEAR_ACQ_UPDATES_MASK 0x0000FFFFu
#define GBK_ADAPT_GEAR_RESTART_SHIFT    16
#define GBK_ADAPT_GEAR_RESTART_MASK     0x000F0000u

/* WIN_LOG2 range 1..12 */
#define GBK_ADAPT_SETTLE                0x0398u
#define GBK_ADAPT_SETTLE_RESET          0x00070200u
#define GBK_ADAPT_SETTLE_LIMIT_SHIFT    0
#define GBK_ADAPT_SETTLE_LIMIT_MASK     0x0000FFFFu
#define GBK_ADAPT_SETTLE_WIN_LOG2_SHIFT 16
#define GBK_ADAPT_SETTLE_WIN_LOG2_MASK  0x000F0000u
#define GBK_ADAPT_SETTLE_WIN_LOG2_MIN   1u
#define GBK_ADAPT_SETTLE_WIN_LOG2_MAX   12u

/* Bursts and holds in tracking, one EN bit and one 4-bit field per loop */
#define GBK_ADAPT_HOLDS                 0x03A0u
#define GBK_ADAPT_HOLDS_RESET           0x0000000Fu
#define GBK_ADAPT_HOLDS_EN_SHIFT        0
#define GBK_ADAPT_HOLDS_EN_MASK         0x0000000Fu

/* Burst of 2^BL updates */
#define GBK_ADAPT_BURST                 0x03A4u
#define GBK_ADAPT_BURST_RESET           0x00006666u
#define GBK_ADAPT_BURST_BL_MASK         0x0000FFFFu

/* Hold of 2^HL updates */
#define GBK_ADAPT_HOLD                  0x03A8u
#define GBK_ADAPT_HOLD_RESET            0x00008888u
#define GBK_ADAPT_HOLD_HL_MASK          0x0000FFFFu

#define GBK_ADAPT_PHASE                 0x03ACu
#define GBK_ADAPT_PHASE_RESET           0x00000000u
#define GBK_ADAPT_PHASE_BURST_SHIFT     0
#define GBK_ADAPT_PHASE_BURST_MASK      0x0000000Fu
#define GBK_ADAPT_PHASE_HOLD_SHIFT      4
#define GBK_ADAPT_PHASE_HOLD_MASK       0x000000F0u

/* -----------------------------------------------------------------------------
 * Link monitor, reads zero in a build without the monitor
 * -------------------------------------------------------------------------- */
/* SNAPSHOT and CLEAR are write one for a single-cycle action, read zero */
#define GBK_MON_CTRL                    0x0400u
#define GBK_MON_CTRL_RESET              0x00000A00u
#define GBK_MON_CTRL_EN_SHIFT           0
#define GBK_MON_CTRL_EN_MASK            0x00000001u
#define GBK_MON_CTRL_PRBS_EN_SHIFT      1
#define GBK_MON_CTRL_PRBS_EN_MASK       0x00000002u
#define GBK_MON_CTRL_SNAPSHOT_SHIFT     2
#define GBK_MON_CTRL_SNAPSHOT_MASK      0x00000004u
#define GBK_MON_CTRL_CLEAR_SHIFT        3
#define GBK_MON_CTRL_CLEAR_MASK         0x00000008u
#define GBK_MON_CTRL_MSE_LOG2_SHIFT     8
#define GBK_MON_CTRL_MSE_LOG2_MASK      0x00000F00u
#define GBK_MON_CTRL_HIST_SHIFT_SHIFT   12
#define GBK_MON_CTRL_HIST_SHIFT_MASK    0x0000F000u

#define GBK_MON_MSE                     0x0404u
#define GBK_MON_MSE_RESET               0x00000000u

#define GBK_MON_STATUS                  0x0408u
#define GBK_MON_STATUS_RESET            0x00000000u
#define GBK_MON_STATUS_PRBS_SYNC_SHIFT  0
#define GBK_MON_STATUS_PRBS_SYNC_MASK   0x00000001u
#define GBK_MON_STATUS_LOL_SHIFT        1
#define GBK_MON_STATUS_LOL_MASK         0x00000002u

#define GBK_MON_LOL                     0x040Cu
#define GBK_MON_LOL_RESET               0xFFFFFFFFu

/* 48-bit counters, HI holds bits 47:32 in bits 15:0 */
#define GBK_MON_BITS_LO                 0x0410u
#define GBK_MON_BITS_HI                 0x0414u
#define GBK_MON_BERR_LO                 0x0418u
#define GBK_MON_BERR_HI                 0x041Cu
#define GBK_MON_SERR_LO                 0x0420u
#define GBK_MON_SERR_HI                 0x0424u
#define GBK_MON_COUNTER_RESET           0x00000000u
#define GBK_MON_COUNTER_HI_MASK         0x0000FFFFu

/* Bin b of level l */
#define GBK_MON_HIST_LEVELS             4u
#define GBK_MON_HIST_BINS               16u
#define GBK_MON_HIST(l, b)              (0x0500u + 4u * (16u * (unsigned)(l) + (unsigned)(b)))
#define GBK_MON_HIST_RESET              0x00000000u
#define GBK_MON_HIST_COUNT_SHIFT        0
#define GBK_MON_HIST_COUNT_MASK         0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Sequencer
 * -------------------------------------------------------------------------- */
/* START is write one for a single-cycle action, reads zero */
#define GBK_SEQ_CTRL                    0x0600u
#define GBK_SEQ_CTRL_RESET              0x00000000u
#define GBK_SEQ_CTRL_START_SHIFT        0
#define GBK_SEQ_CTRL_START_MASK         0x00000001u
#define GBK_SEQ_CTRL_STOP_ON_TIMEOUT_SHIFT 1
#define GBK_SEQ_CTRL_STOP_ON_TIMEOUT_MASK  0x00000002u
#define GBK_SEQ_CTRL_SKIP_SHIFT         8
#define GBK_SEQ_CTRL_SKIP_MASK          0x00007F00u

#define GBK_SEQ_STATUS                  0x0604u
#define GBK_SEQ_STATUS_RESET            0x00000000u
#define GBK_SEQ_STATUS_PHASE_SHIFT      0
#define GBK_SEQ_STATUS_PHASE_MASK       0x00000007u
#define GBK_SEQ_STATUS_BUSY_SHIFT       3
#define GBK_SEQ_STATUS_BUSY_MASK        0x00000008u
#define GBK_SEQ_STATUS_DONE_SHIFT       4
#define GBK_SEQ_STATUS_DONE_MASK        0x00000010u
#define GBK_SEQ_STATUS_COMPLETED_SHIFT  8
#define GBK_SEQ_STATUS_COMPLETED_MASK   0x00007F00u
#define GBK_SEQ_STATUS_TIMED_OUT_SHIFT  16
#define GBK_SEQ_STATUS_TIMED_OUT_MASK   0x007F0000u

/* Phases in order: offset, gain, skew, CDR lock, FFE, DFE, MLSE */
#define GBK_SEQ_PHASES                  7u
#define GBK_SEQ_TIMEOUT(p)              (0x0620u + 4u * (unsigned)(p))
/* Reset timeouts are the phase budgets of a bring-up from reset */
#define GBK_SEQ_TIMEOUT_RESET(p)        ((p) == 0u ? 0x00001E00u : (p) == 1u ? 0x00002200u : \
                                         (p) == 2u ? 0x0000C000u : (p) == 3u ? 0x00001100u : \
                                         0x00010000u)
#define GBK_SEQ_TIMEOUT_CYCLES_SHIFT    0
#define GBK_SEQ_TIMEOUT_CYCLES_MASK     0x00FFFFFFu

#endif /* GBK_REGS_H */
