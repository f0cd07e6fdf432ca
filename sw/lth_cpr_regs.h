/* Louth-CPR register map. Offsets are byte offsets, masks are in place. */
#ifndef LTH_CPR_REGS_H
#define LTH_CPR_REGS_H

#define LTH_CPR_ID_VALUE 0x4C544843u

/* Offsets */
#define LTH_CPR_ID 0x000u
#define LTH_CPR_BUILD 0x004u
#define LTH_CPR_TIMING 0x008u
#define LTH_CPR_CTRL 0x010u
#define LTH_CPR_MODE 0x014u
#define LTH_CPR_WINDOW 0x018u
#define LTH_CPR_SLICER 0x01Cu
#define LTH_CPR_LOOP 0x020u
#define LTH_CPR_PRELOAD 0x024u
#define LTH_CPR_LOCK_THR 0x028u
#define LTH_CPR_VOTE 0x02Cu
#define LTH_CPR_STATUS 0x030u
#define LTH_CPR_IRQ_MASK 0x034u
#define LTH_CPR_VAR_CTRL 0x038u
#define LTH_CPR_FREQ 0x040u
#define LTH_CPR_WEIGHT(i) (0x080u + 4u * (unsigned)(i))
#define LTH_CPR_PILOT_SEQ(i) (0x100u + 4u * (unsigned)(i))
#define LTH_CPR_SLIP_CNT(p) (0x200u + 0x20u * (unsigned)(p))
#define LTH_CPR_PILOT_CNT(p) (0x204u + 0x20u * (unsigned)(p))
#define LTH_CPR_PILOT_ERR(p) (0x208u + 0x20u * (unsigned)(p))
#define LTH_CPR_VAR(p) (0x20Cu + 0x20u * (unsigned)(p))

#define LTH_CPR_WEIGHTS 32u
#define LTH_CPR_PILOT_SEQ_LEN 64u
#define LTH_CPR_POLS 2u

/* BUILD */
#define LTH_CPR_BUILD_HAS_ML_SHIFT 0
#define LTH_CPR_BUILD_HAS_ML_MASK 0x00000001u
#define LTH_CPR_BUILD_HAS_CROSS_SHIFT 1
#define LTH_CPR_BUILD_HAS_CROSS_MASK 0x00000002u
#define LTH_CPR_BUILD_HAS_TRACKER_SHIFT 2
#define LTH_CPR_BUILD_HAS_TRACKER_MASK 0x00000004u
#define LTH_CPR_BUILD_LANES_SHIFT 16
#define LTH_CPR_BUILD_LANES_MASK 0xFFFF0000u

/* TIMING */
#define LTH_CPR_TIMING_LATENCY_SHIFT 0
#define LTH_CPR_TIMING_LATENCY_MASK 0x000000FFu
#define LTH_CPR_TIMING_D_SHIFT 8
#define LTH_CPR_TIMING_D_MASK 0x0000FF00u
#define LTH_CPR_TIMING_VALUE 0x00002036u

/* CTRL */
#define LTH_CPR_CTRL_COMMIT_SHIFT 0
#define LTH_CPR_CTRL_COMMIT_MASK 0x00000001u
#define LTH_CPR_CTRL_PRELOAD_SHIFT 1
#define LTH_CPR_CTRL_PRELOAD_MASK 0x00000002u
#define LTH_CPR_CTRL_CLEAR_STATS_SHIFT 8
#define LTH_CPR_CTRL_CLEAR_STATS_MASK 0x00000100u
#define LTH_CPR_CTRL_RESET 0x00000000u

/* MODE */
#define LTH_CPR_MODE_MOD_SHIFT 0
#define LTH_CPR_MODE_MOD_MASK 0x00000003u
#define LTH_CPR_MODE_JOINT_SHIFT 4
#define LTH_CPR_MODE_JOINT_MASK 0x00000010u
#define LTH_CPR_MODE_TRK_EN_SHIFT 8
#define LTH_CPR_MODE_TRK_EN_MASK 0x00000100u
#define LTH_CPR_MODE_RESET 0x00000000u

#define LTH_CPR_MOD_16QAM 0u
#define LTH_CPR_MOD_32QAM 1u
#define LTH_CPR_MOD_64QAM 2u
#define LTH_CPR_MOD_128QAM 3u

/* WINDOW, odd lengths up to min(255, 2*LANES-1) and min(63, 2*LANES-1) */
#define LTH_CPR_WINDOW_N1_SHIFT 0
#define LTH_CPR_WINDOW_N1_MASK 0x000000FFu
#define LTH_CPR_WINDOW_N2_SHIFT 16
#define LTH_CPR_WINDOW_N2_MASK 0x003F0000u
/* Builds with LANES below 16 reset N1 and N2 to 2*LANES-1 where that is lower.
 * Without the ML stage N2 reads 0 and is not checked on a write. */
#define LTH_CPR_WINDOW_RESET 0x000F0011u

/* SLICER
 * RSHIFT is the smallest value with (R_outer + 4 * sigma) * 1.64676 < 31 << RSHIFT,
 * where R_outer is the outer ring (sqrt 18, 34, 98 or 170 half-spacings) and sigma
 * the noise per axis, both in input LSBs. It is 5 at the operating points. */
#define LTH_CPR_SLICER_SPACING_SHIFT 0
#define LTH_CPR_SLICER_SPACING_MASK 0x00003FFFu
#define LTH_CPR_SLICER_RSHIFT_SHIFT 16
#define LTH_CPR_SLICER_RSHIFT_MASK 0x00070000u
#define LTH_CPR_SLICER_SPACING_MIN 16u
#define LTH_CPR_SLICER_RESET 0x00040400u

/* LOOP, PRELOAD, LOCK_THR and FREQ are unmapped without the tracker. MODE.TRK_EN
 * then reads 0 and a write of 1 to it is refused, and CTRL.PRELOAD reads 0. */

/* LOOP, KI from log2(LANES) + 3 and KP 0 or from max(1, log2(LANES) - 2) */
#define LTH_CPR_LOOP_KI_SHIFT 0
#define LTH_CPR_LOOP_KI_MASK 0x0000001Fu
#define LTH_CPR_LOOP_KP_SHIFT 8
#define LTH_CPR_LOOP_KP_MASK 0x00001F00u
#define LTH_CPR_LOOP_SHIFT_MAX 24u
#define LTH_CPR_LOOP_RESET 0x0000000Au

/* PRELOAD, signed */
#define LTH_CPR_PRELOAD_VALUE_SHIFT 0
#define LTH_CPR_PRELOAD_VALUE_MASK 0x0000FFFFu
#define LTH_CPR_PRELOAD_RESET 0x00000000u

/* LOCK_THR */
#define LTH_CPR_LOCK_THR_VALUE_SHIFT 0
#define LTH_CPR_LOCK_THR_VALUE_MASK 0x0000FFFFu
#define LTH_CPR_LOCK_THR_RESET 0x00007530u

/* VOTE */
#define LTH_CPR_VOTE_VALUE_SHIFT 0
#define LTH_CPR_VOTE_VALUE_MASK 0x00000007u
#define LTH_CPR_VOTE_MIN 1u
#define LTH_CPR_VOTE_MAX 4u
#define LTH_CPR_VOTE_RESET 0x00000002u

/* STATUS and IRQ_MASK */
#define LTH_CPR_STATUS_SLIP_SHIFT 0
#define LTH_CPR_STATUS_SLIP_MASK 0x00000001u
#define LTH_CPR_STATUS_TRK_SAT_SHIFT 1
#define LTH_CPR_STATUS_TRK_SAT_MASK 0x00000002u
#define LTH_CPR_STATUS_TRK_UNLOCK_SHIFT 2
#define LTH_CPR_STATUS_TRK_UNLOCK_MASK 0x00000004u
#define LTH_CPR_STATUS_CNT_SAT_SHIFT 3
#define LTH_CPR_STATUS_CNT_SAT_MASK 0x00000008u
#define LTH_CPR_STATUS_PILOT_DENSE_SHIFT 4
#define LTH_CPR_STATUS_PILOT_DENSE_MASK 0x00000010u
#define LTH_CPR_STATUS_ALL_MASK 0x0000001Fu
#define LTH_CPR_STATUS_RESET 0x00000000u
#define LTH_CPR_IRQ_MASK_RESET 0x00000000u

/* VAR_CTRL */
#define LTH_CPR_VAR_CTRL_VAR_LOG2_SHIFT 0
#define LTH_CPR_VAR_CTRL_VAR_LOG2_MASK 0x0000001Fu
#define LTH_CPR_VAR_CTRL_VAR_LOG2_MAX 20u
#define LTH_CPR_VAR_CTRL_RESET 0x0000000Au

/* FREQ */
#define LTH_CPR_FREQ_W_SHIFT 0
#define LTH_CPR_FREQ_W_MASK 0x0000FFFFu
#define LTH_CPR_FREQ_LOCK_SHIFT 16
#define LTH_CPR_FREQ_LOCK_MASK 0x00010000u
#define LTH_CPR_FREQ_RESET 0x00000000u

/* Tables
 * Bin i holds |x| * 1.64676 / 2^RSHIFT in [i, i + 1). 16QAM loads the A4 table,
 * WEIGHT[i] = round(127 * a_i / a_max), where a_i is the cos 4phi coefficient of
 * the log-likelihood on the circle through the bin centre at the link's Es/N0.
 * 32, 64 and 128QAM load the ratio table, WEIGHT[i] = round(127 * q_i / q_max)
 * with q_i = E[cos 4a; bin i] / E[sin^2 4a; bin i] over the constellation plus
 * Gaussian noise at the link's Es/N0 capped at 40 dB, and q_i = 0 for a bin that
 * gets under 0.1% of the symbols. The A4 table keeps the stage-1 slip rate of
 * the short 16QAM window low. Without phase noise every format sets N1 and N2
 * to their largest legal values, which makes quarter-turn steps of stage 1
 * rare from 16 lanes up. */
#define LTH_CPR_WEIGHT_VALUE_MASK 0x000000FFu
#define LTH_CPR_WEIGHT_RESET 0x00000000u
#define LTH_CPR_PILOT_SEQ_VALUE_MASK 0x00000003u
#define LTH_CPR_PILOT_SEQ_RESET 0x00000000u

/* Statistics */
#define LTH_CPR_STATS_RESET 0x00000000u

#endif
