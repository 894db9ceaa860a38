/* Erding-OFDM receiver registers (APB4, 32-bit, byte offsets from the block base) */
#ifndef ERD_REGS_H
#define ERD_REGS_H

#include <stdint.h>

#define ERD_FIELD(reg, field, value) \
    (((uint32_t)(value) << reg##_##field##_SHIFT) & reg##_##field##_MASK)
#define ERD_GET(reg, field, word) \
    (((uint32_t)(word) & reg##_##field##_MASK) >> reg##_##field##_SHIFT)

/* Identification and control */
#define ERD_ID                      0x000u
#define ERD_ID_RESET                0x45524401u

#define ERD_CTRL                    0x004u
#define ERD_CTRL_ENABLE_SHIFT       0
#define ERD_CTRL_ENABLE_MASK        0x00000001u
#define ERD_CTRL_SLEEP_SHIFT        1
#define ERD_CTRL_SLEEP_MASK         0x00000002u
#define ERD_CTRL_PWR_OFF_SHIFT      2
#define ERD_CTRL_PWR_OFF_MASK       0x00000004u
#define ERD_CTRL_RESET              0x00000000u

#define ERD_COMMIT                  0x008u
#define ERD_COMMIT_REQ_SHIFT        0
#define ERD_COMMIT_REQ_MASK         0x00000001u

#define ERD_STATUS                  0x00Cu
#define ERD_STATUS_LOCK_SHIFT           0
#define ERD_STATUS_LOCK_MASK            0x00000001u
#define ERD_STATUS_TIMING_VALID_SHIFT   1
#define ERD_STATUS_TIMING_VALID_MASK    0x00000002u
#define ERD_STATUS_COMMIT_PENDING_SHIFT 2
#define ERD_STATUS_COMMIT_PENDING_MASK  0x00000004u
#define ERD_STATUS_BANK_SHIFT           3
#define ERD_STATUS_BANK_MASK            0x00000008u
#define ERD_STATUS_MAP_BANK_SHIFT       4
#define ERD_STATUS_MAP_BANK_MASK        0x00000010u
#define ERD_STATUS_MAP_BUSY_SHIFT       5
#define ERD_STATUS_MAP_BUSY_MASK        0x00000020u
#define ERD_STATUS_PWR_READY_SHIFT      6
#define ERD_STATUS_PWR_READY_MASK       0x00000040u
#define ERD_STATUS_ASLEEP_SHIFT         7
#define ERD_STATUS_ASLEEP_MASK          0x00000080u
#define ERD_STATUS_ACQ_STATE_SHIFT      8
#define ERD_STATUS_ACQ_STATE_MASK       0x00000F00u
#define ERD_STATUS_OUT_HELD_SHIFT       12
#define ERD_STATUS_OUT_HELD_MASK        0x00001000u
#define ERD_STATUS_EPOCH_SHIFT          16
#define ERD_STATUS_EPOCH_MASK           0x00FF0000u

/* Synchronizer states in STATUS.ACQ_STATE */
#define ERD_ACQ_IDLE                0u
#define ERD_ACQ_DETECT              1u
#define ERD_ACQ_FINE                2u
#define ERD_ACQ_FRAC                3u
#define ERD_ACQ_INT                 4u
#define ERD_ACQ_PHASE               5u
#define ERD_ACQ_FRAC2               6u
#define ERD_ACQ_TRACK               7u
#define ERD_ACQ_LOCKED              8u
#define ERD_ACQ_VERIFY              9u
#define ERD_ACQ_SLEEP               10u
#define ERD_ACQ_SCAN                11u

/* Events: IRQ_STATUS bit and COUNT index */
#define ERD_EV_LOCK_ACQUIRED        0u
#define ERD_EV_LOCK_LOST            1u
#define ERD_EV_OUT_DROP             2u
#define ERD_EV_DROPOUT              3u
#define ERD_EV_DRIFT                4u
#define ERD_EV_MODE_CHANGE          5u
#define ERD_EV_RESTART              6u
#define ERD_EV_INT_FAIL             7u
#define ERD_EV_SLIP                 8u
#define ERD_EV_PWR_TIMEOUT          9u
#define ERD_EV_RETUNE_TIMEOUT       10u
#define ERD_EV_WARM_FAIL            11u
#define ERD_EVENTS                  12u

/* Interrupts: IRQ_STATUS is write-1-to-clear, IRQ_MASK enables o_irq */
#define ERD_IRQ_STATUS              0x010u
#define ERD_IRQ_MASK                0x014u
#define ERD_IRQ_LOCK_ACQUIRED       (1u << ERD_EV_LOCK_ACQUIRED)
#define ERD_IRQ_LOCK_LOST           (1u << ERD_EV_LOCK_LOST)
#define ERD_IRQ_OUT_DROP            (1u << ERD_EV_OUT_DROP)
#define ERD_IRQ_DROPOUT             (1u << ERD_EV_DROPOUT)
#define ERD_IRQ_DRIFT               (1u << ERD_EV_DRIFT)
#define ERD_IRQ_MODE_CHANGE         (1u << ERD_EV_MODE_CHANGE)
#define ERD_IRQ_RESTART             (1u << ERD_EV_RESTART)
#define ERD_IRQ_INT_FAIL            (1u << ERD_EV_INT_FAIL)
#define ERD_IRQ_SLIP                (1u << ERD_EV_SLIP)
#define ERD_IRQ_PWR_TIMEOUT         (1u << ERD_EV_PWR_TIMEOUT)
#define ERD_IRQ_RETUNE_TIMEOUT      (1u << ERD_EV_RETUNE_TIMEOUT)
#define ERD_IRQ_WARM_FAIL           (1u << ERD_EV_WARM_FAIL)
#define ERD_IRQ_COMMIT_DONE         (1u << 12)
#define ERD_IRQ_ALL                 0x00001FFFu

/* Shadow registers, applied by a commit */
#define ERD_MODE                    0x018u
#define ERD_MODE_MODE_SHIFT         0
#define ERD_MODE_MODE_MASK          0x00000003u
#define ERD_MODE_GUARD_SHIFT        2
#define ERD_MODE_GUARD_MASK         0x0000000Cu
#define ERD_MODE_BW_SHIFT           4
#define ERD_MODE_BW_MASK            0x00000030u
#define ERD_MODE_AUTO_SHIFT         6
#define ERD_MODE_AUTO_MASK          0x00000040u
#define ERD_MODE_RESET              0x00000000u
#define ERD_MODE_2K                 0u
#define ERD_MODE_4K                 1u
#define ERD_MODE_8K                 2u
#define ERD_GUARD_1_32              0u
#define ERD_GUARD_1_16              1u
#define ERD_GUARD_1_8               2u
#define ERD_GUARD_1_4               3u
#define ERD_BW_8MHZ                 0u
#define ERD_BW_7MHZ                 1u
#define ERD_BW_6MHZ                 2u

#define ERD_PILOT                   0x01Cu
#define ERD_PILOT_SP_SPACING_SHIFT  0
#define ERD_PILOT_SP_SPACING_MASK   0x0000001Fu
#define ERD_PILOT_SP_SHIFT_SHIFT    8
#define ERD_PILOT_SP_SHIFT_MASK     0x00001F00u
#define ERD_PILOT_RESET             0x0000030Cu

#define ERD_BOOST                   0x020u
#define ERD_BOOST_BOOST_SHIFT       0
#define ERD_BOOST_BOOST_MASK        0x0000FFFFu
#define ERD_BOOST_RESET             0x00005555u

#define ERD_PRBS                    0x024u
#define ERD_PRBS_POLY_SHIFT         0
#define ERD_PRBS_POLY_MASK          0x000007FFu
#define ERD_PRBS_SEED_SHIFT         16
#define ERD_PRBS_SEED_MASK          0x07FF0000u
#define ERD_PRBS_RESET              0x07FF0005u

#define ERD_CP_COUNT                0x028u
#define ERD_CP_COUNT_N2K_SHIFT      0
#define ERD_CP_COUNT_N2K_MASK       0x0000007Fu
#define ERD_CP_COUNT_N4K_SHIFT      8
#define ERD_CP_COUNT_N4K_MASK       0x0000FF00u
#define ERD_CP_COUNT_N8K_SHIFT      16
#define ERD_CP_COUNT_N8K_MASK       0x01FF0000u
#define ERD_CP_COUNT_RESET          0x00000000u
#define ERD_CP_COUNT_N2K_MAX        64u
#define ERD_CP_COUNT_N4K_MAX        128u
#define ERD_CP_COUNT_N8K_MAX        256u

#define ERD_CPC                     0x02Cu
#define ERD_CPC_L_FINE_SHIFT        0
#define ERD_CPC_L_FINE_MASK         0x0000000Fu
#define ERD_CPC_RHO_SHIFT           4
#define ERD_CPC_RHO_MASK            0x00000FF0u
#define ERD_CPC_L_DET_SHIFT         12
#define ERD_CPC_L_DET_MASK          0x0000F000u
#define ERD_CPC_RESET               0x00004E64u

#define ERD_ACQ                     0x030u
#define ERD_ACQ_N_LOSS_SHIFT        0
#define ERD_ACQ_N_LOSS_MASK         0x0000000Fu
#define ERD_ACQ_LOCK_FRAC_SHIFT     4
#define ERD_ACQ_LOCK_FRAC_MASK      0x00000FF0u
#define ERD_ACQ_MON_PERIODS_SHIFT   12
#define ERD_ACQ_MON_PERIODS_MASK    0x0000F000u
#define ERD_ACQ_RESET               0x00004804u

#define ERD_DC                      0x034u
#define ERD_DC_SHIFT_SHIFT          0
#define ERD_DC_SHIFT_MASK           0x0000000Fu
#define ERD_DC_RESET                0x0000000Fu

#define ERD_CSI                     0x038u
#define ERD_CSI_GAIN_SHIFT          0
#define ERD_CSI_GAIN_MASK           0x000000FFu
#define ERD_CSI_RESET               0x00000040u

#define ERD_CHE                     0x03Cu
#define ERD_CHE_FIR_SET_SHIFT       0
#define ERD_CHE_FIR_SET_MASK        0x00000003u
#define ERD_CHE_RESET               0x00000000u

#define ERD_TRK                     0x040u
#define ERD_TRK_F_SHIFT             0
#define ERD_TRK_F_MASK              0x0000007Fu
#define ERD_TRK_M_SHIFT             8
#define ERD_TRK_M_MASK              0x00003F00u
#define ERD_TRK_GEAR_SHIFT          16
#define ERD_TRK_GEAR_MASK           0x00FF0000u
#define ERD_TRK_SEED_SHIFT          24
#define ERD_TRK_SEED_MASK           0x01000000u
#define ERD_TRK_RESET               0x01101E01u
#define ERD_TRK_F_MIN               1u
#define ERD_TRK_F_MAX               64u
#define ERD_TRK_M_MIN               2u
#define ERD_TRK_M_MAX               32u
#define ERD_TRK_F_MAX_ANY_M         4u

/* F above 4 is refused unless M = 2 */
static inline int erd_trk_fm_ok(uint32_t f, uint32_t m)
{
    return f >= ERD_TRK_F_MIN && f <= ERD_TRK_F_MAX && m >= ERD_TRK_M_MIN &&
           m <= ERD_TRK_M_MAX && (f <= ERD_TRK_F_MAX_ANY_M || m == ERD_TRK_M_MIN);
}

/* Nominal ratio W0 and its reciprocal per bandwidth, unsigned Q2.30 */
#define ERD_RATIO(bw)               (0x050u + 4u * (uint32_t)(bw))
#define ERD_RECIP(bw)               (0x060u + 4u * (uint32_t)(bw))
#define ERD_RATIO_RESET             0x40000000u
#define ERD_RECIP_RESET             0x40000000u
#define ERD_Q2_30_ONE               0x40000000u

/* Loop gains per mode, loop (0 CFO, 1 SCO) and gear, unsigned Q0.16 */
#define ERD_LOOP_CFO                0u
#define ERD_LOOP_SCO                1u
#define ERD_GAIN(mode, loop, gear) \
    (0x080u + 4u * (4u * (uint32_t)(mode) + 2u * (uint32_t)(loop) + (uint32_t)(gear)))
#define ERD_GAIN_KP_SHIFT           0
#define ERD_GAIN_KP_MASK            0x0000FFFFu
#define ERD_GAIN_KI_SHIFT           16
#define ERD_GAIN_KI_MASK            0xFFFF0000u
#define ERD_GAIN_RESET_2K           0x08001000u
#define ERD_GAIN_RESET_4K           0x10002000u
#define ERD_GAIN_RESET_8K           0x20004000u
#define ERD_GAIN_RESET_SCO_PULL     0x0000C000u
#define ERD_GAIN_RESET_SCO_GEAR1    0x00008000u

/* Gains of the steady SCO gear per mode, KP and KI as in GAIN */
#define ERD_SCO_GAIN_STEADY(mode)   (0x0B0u + 4u * (uint32_t)(mode))
#define ERD_SCO_GAIN_STEADY_RESET   0x00004000u

/* Event counters, indexed like the IRQ bits; any write clears one */
#define ERD_COUNT(event)            (0x0C0u + 4u * (uint32_t)(event))
#define ERD_COUNT_VALUE_MASK        0x0000FFFFu

/* Estimates */
#define ERD_CFO_EST                 0x0F0u
#define ERD_TIMING_EST              0x0F4u
#define ERD_TIMING_EST_MASK         0x00003FFFu
#define ERD_INT_EST                 0x0F8u
#define ERD_INT_EST_MASK            0x0000007Fu

static inline int32_t erd_int_est(uint32_t word)
{
    return (int32_t)((word & ERD_INT_EST_MASK) ^ 0x40u) - 0x40;
}

/* SCO loop word added to W0, signed Q2.30 */
#define ERD_SCO_EST                 0x100u

/* Smoothed channel delay, signed, 1/256 of a 1x sample */
#define ERD_DELAY_EST               0x104u
#define ERD_DELAY_EST_MASK          0x0000FFFFu
#define ERD_DELAY_EST_FRAC          8

static inline int32_t erd_delay_est(uint32_t word)
{
    return (int32_t)((word & ERD_DELAY_EST_MASK) ^ 0x8000u) - 0x8000;
}

/* Mode and guard in use, tracking gear, blind detection result in use, SCO loop state */
#define ERD_DETECT                  0x108u
#define ERD_DETECT_MODE_SHIFT       0
#define ERD_DETECT_MODE_MASK        0x00000003u
#define ERD_DETECT_GUARD_SHIFT      2
#define ERD_DETECT_GUARD_MASK       0x0000000Cu
#define ERD_DETECT_GEAR_SHIFT       4
#define ERD_DETECT_GEAR_MASK        0x00000010u
#define ERD_DETECT_DETECTED_SHIFT   5
#define ERD_DETECT_DETECTED_MASK    0x00000020u
#define ERD_DETECT_SCO_BATCH_SHIFT  6
#define ERD_DETECT_SCO_BATCH_MASK   0x00000040u
#define ERD_DETECT_SCO_STEADY_SHIFT 7
#define ERD_DETECT_SCO_STEADY_MASK  0x00000080u

/* Rejected SCO batches and batch-driven SCO updates, saturating; a write clears both */
#define ERD_SCO_BATCH               0x10Cu
#define ERD_SCO_BATCH_REJECTED_SHIFT 0
#define ERD_SCO_BATCH_REJECTED_MASK 0x0000FFFFu
#define ERD_SCO_BATCH_UPDATES_SHIFT 16
#define ERD_SCO_BATCH_UPDATES_MASK  0xFFFF0000u

/* Scan contexts: PARK and RESTORE are write pulses, reads give the status */
#define ERD_SCAN                    0x110u
#define ERD_SCAN_PARK_MASK          0x00000001u
#define ERD_SCAN_RESTORE_MASK       0x00000002u
#define ERD_SCAN_SLOT_SHIFT         4
#define ERD_SCAN_SLOT_MASK          0x00000010u
#define ERD_SCAN_BUSY_MASK          0x00000001u
#define ERD_SCAN_VALID_SHIFT        1
#define ERD_SCAN_VALID_MASK         0x00000006u
#define ERD_SCAN_LAST_SLOT_SHIFT    4
#define ERD_SCAN_LAST_SLOT_MASK     0x00000010u

/* Frequency-interpolator coefficients, signed Q1.14; sets in use refuse writes */
#define ERD_FIR(set, phase, tap) \
    (0x400u + 4u * (32u * (uint32_t)(set) + 8u * (uint32_t)(phase) + (uint32_t)(tap)))
#define ERD_FIR_COEF_MASK           0x0000FFFFu
#define ERD_FIR_SETS                4u
#define ERD_FIR_PHASES              4u
#define ERD_FIR_TAPS                8u

/* Continual-pilot positions in the idle map bank */
#define ERD_MAP(index)              (0x800u + 4u * (uint32_t)(index))
#define ERD_MAP_POSITION_MASK       0x00001FFFu
#define ERD_MAP_DEPTH               512u
#define ERD_MAP_BASE_2K             0u
#define ERD_MAP_BASE_4K             64u
#define ERD_MAP_BASE_8K             192u

/* SRAM power states of o_pwr_req and i_pwr_ack, two bits per group from group 0
   at bit 0. Outside reset every change of a request is one bit, and 2 is never
   driven. Reset drops every request to off at once. */
#define ERD_PWR_OFF                 0x0u
#define ERD_PWR_RET                 0x1u
#define ERD_PWR_ON                  0x3u
#define ERD_PWR_STATE_BITS          2u
#define ERD_PWR_GROUPS              5u
#define ERD_PWR_GRP_CPC             0u
#define ERD_PWR_GRP_FFT             1u
#define ERD_PWR_GRP_EST             2u
#define ERD_PWR_GRP_SBM             3u
#define ERD_PWR_GRP_OUT             4u

#endif
