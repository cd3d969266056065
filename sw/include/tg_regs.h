/* -----------------------------------------------------------------------------
 * tg_regs.h : Tregaron-TTC register offsets and fields
 * -------------------------------------------------------------------------- */

#ifndef TG_REGS_H
#define TG_REGS_H

#define TG_NUM_CHAN                 4u
#define TG_NUM_TONE                 5u

/* =============================================================================
 * Blocks
 * ========================================================================== */

#define TG_SHADOW_BASE(c)           (0x1000u + 0x100u * (c))
#define TG_ACTIVE_BASE(c)           (0x2000u + 0x100u * (c))
#define TG_STATUS_BASE(c)           (0x3000u + 0x100u * (c))

/* =============================================================================
 * Global registers
 * ========================================================================== */

#define TG_ID                       0x0000u
#define TG_VERSION                  0x0004u
#define TG_AGC_CTRL                 0x0010u
#define TG_AGC_LOOP                 0x0014u
#define TG_AGC_LIMIT                0x0018u
#define TG_MEAS_CTRL                0x0020u
#define TG_EPOCH_STEP_LO            0x0024u
#define TG_EPOCH_STEP_HI            0x0028u
#define TG_PPS_TOL                  0x002Cu
#define TG_DDS_SCALE                0x0030u
#define TG_OUT_CTRL                 0x0034u
#define TG_COMMIT                   0x0040u
#define TG_IRQ_STATUS               0x0050u
#define TG_IRQ_ENABLE               0x0054u

#define TG_ID_VALUE                 0x54475454u

#define TG_VERSION_MAJOR_SHIFT      24u
#define TG_VERSION_MAJOR_MASK       0xFF000000u
#define TG_VERSION_MINOR_SHIFT      16u
#define TG_VERSION_MINOR_MASK       0x00FF0000u
#define TG_VERSION_CHANNELS_SHIFT   8u
#define TG_VERSION_CHANNELS_MASK    0x0000FF00u
#define TG_VERSION_TONES_SHIFT      0u
#define TG_VERSION_TONES_MASK       0x000000FFu

#define TG_AGC_CTRL_ENABLE_SHIFT    0u
#define TG_AGC_CTRL_ENABLE_MASK     0x00000001u
#define TG_AGC_CTRL_HOLD_SHIFT      1u
#define TG_AGC_CTRL_HOLD_MASK       0x00000002u
#define TG_AGC_CTRL_BLOCK_SHIFT     8u
#define TG_AGC_CTRL_BLOCK_MASK      0x00001F00u
#define TG_AGC_CTRL_MANUAL_SHIFT    16u
#define TG_AGC_CTRL_MANUAL_MASK     0x0FFF0000u

#define TG_AGC_LOOP_TARGET_SHIFT    0u
#define TG_AGC_LOOP_TARGET_MASK     0x0000FFFFu
#define TG_AGC_LOOP_GAIN_SHIFT      16u
#define TG_AGC_LOOP_GAIN_MASK       0x00FF0000u

#define TG_AGC_LIMIT_STEP_SHIFT     0u
#define TG_AGC_LIMIT_STEP_MASK      0x00000FFFu
#define TG_AGC_LIMIT_OR_SHIFT       16u
#define TG_AGC_LIMIT_OR_MASK        0xFFFF0000u

#define TG_MEAS_CTRL_PPS_EN_SHIFT   0u
#define TG_MEAS_CTRL_PPS_EN_MASK    0x00000001u
#define TG_MEAS_CTRL_EPOCHS_SHIFT   8u
#define TG_MEAS_CTRL_EPOCHS_MASK    0x00007F00u
#define TG_MEAS_CTRL_DDS_CHAN_SHIFT 16u
#define TG_MEAS_CTRL_DDS_CHAN_MASK  0x00030000u

#define TG_EPOCH_STEP_HI_MASK       0x0000FFFFu
#define TG_PPS_TOL_MASK             0x0000FFFFu

#define TG_OUT_CTRL_MEAS_EN         0x00000001u
#define TG_OUT_CTRL_SYMBOL_EN       0x00000002u
#define TG_OUT_CTRL_EVENT_EN        0x00000004u

#define TG_COMMIT_CHAN(c)           (1u << (c))

/* =============================================================================
 * Interrupts
 * ========================================================================== */

#define TG_IRQ_STATE                0x00000001u
#define TG_IRQ_LOCK_LOSS            0x00000002u
#define TG_IRQ_FALSE_LOCK           0x00000004u
#define TG_IRQ_SLIP                 0x00000008u
#define TG_IRQ_ACQ_TIMEOUT          0x00000010u
#define TG_IRQ_PPS                  0x00000020u
#define TG_IRQ_OVERFLOW             0x00000040u
#define TG_IRQ_DETECT               0x00000080u
#define TG_IRQ_ALL                  0x000000FFu

/* =============================================================================
 * Global status
 * ========================================================================== */

#define TG_FRONT_AGC                0x0100u
#define TG_CLIP_SAMPLES             0x0104u
#define TG_CLIP_BURSTS              0x0108u
#define TG_PPS_STATUS               0x0110u
#define TG_PPS_COUNTS               0x0114u
#define TG_SAMPLE_COUNT_LO          0x0118u
#define TG_SAMPLE_COUNT_HI          0x011Cu
#define TG_OUT_OVERFLOW             0x0120u
#define TG_OUT_SEQUENCE             0x0124u
#define TG_OUT_FIFO_LEVEL           0x0128u

#define TG_FRONT_AGC_WORD_SHIFT     0u
#define TG_FRONT_AGC_WORD_MASK      0x00000FFFu
#define TG_FRONT_AGC_POWER_SHIFT    16u
#define TG_FRONT_AGC_POWER_MASK     0xFFFF0000u

#define TG_PPS_STATUS_VALID         0x00000001u
#define TG_PPS_COUNTS_MISSING_SHIFT 0u
#define TG_PPS_COUNTS_MISSING_MASK  0x0000FFFFu
#define TG_PPS_COUNTS_EARLY_SHIFT   16u
#define TG_PPS_COUNTS_EARLY_MASK    0xFFFF0000u

#define TG_OUT_FIFO_LEVEL_MASK      0x00000FFFu

/* =============================================================================
 * Channel set, offsets from TG_SHADOW_BASE or TG_ACTIVE_BASE
 * ========================================================================== */

#define TG_SET_MODE                 0x00u
#define TG_SET_NOMINAL_LO           0x04u
#define TG_SET_NOMINAL_HI           0x08u
#define TG_SET_ACQ_CTRL             0x0Cu
#define TG_SET_ACQ_THR              0x10u
#define TG_SET_LINE_MIN_RATE        0x14u
#define TG_SET_SEARCH_TIMEOUT       0x18u
#define TG_SET_LOCK_THR             0x1Cu
#define TG_SET_LOCK_CTRL            0x20u
#define TG_SET_PULLIN_TIMEOUT       0x24u
#define TG_SET_COAST_TIMEOUT        0x28u
#define TG_SET_LOOP_DWELL           0x2Cu
#define TG_SET_SC_FREQ              0x30u
#define TG_SET_SYM_RATE             0x34u
#define TG_SET_SOFT_CTRL            0x38u
#define TG_SET_CONSIST_THR          0x3Cu
#define TG_SET_REF_TIME_LO          0x40u
#define TG_SET_REF_TIME_HI          0x44u

#define TG_SET_TONE(k)              (0x60u + 0x20u * (k))
#define TG_TONE_FREQ                0x00u
#define TG_TONE_AID                 0x04u
#define TG_TONE_LEVEL               0x08u
#define TG_TONE_REF_PHASE           0x0Cu
#define TG_TONE_REF_FREQ_LO         0x10u
#define TG_TONE_REF_FREQ_HI         0x14u
#define TG_TONE_CHAIN               0x18u

#define TG_MODE_ENABLE              0x00000001u
#define TG_MODE_MOD_SHIFT           1u
#define TG_MODE_MOD_MASK            0x00000006u
#define TG_MODE_SUBCARRIER          0x00000010u
#define TG_MODE_BW_SHIFT            8u
#define TG_MODE_BW_MASK             0x00000700u
#define TG_MODE_Q_RATE_SHIFT        12u
#define TG_MODE_Q_RATE_MASK         0x00007000u
#define TG_MODE_TONE_EN_SHIFT       16u
#define TG_MODE_TONE_EN_MASK        0x001F0000u
#define TG_MODE_CHAIN_EN_SHIFT      24u
#define TG_MODE_CHAIN_EN_MASK       0x1F000000u

#define TG_MOD_PM                   0u
#define TG_MOD_BPSK                 1u
#define TG_MOD_QPSK                 2u
#define TG_MOD_UQPSK                3u

#define TG_BW_10HZ                  0u
#define TG_BW_30HZ                  1u
#define TG_BW_100HZ                 2u
#define TG_BW_300HZ                 3u
#define TG_BW_1000HZ                4u
#define TG_BW_2000HZ                5u

#define TG_NOMINAL_HI_MASK          0x000000FFu

#define TG_ACQ_CTRL_BINS_SHIFT      0u
#define TG_ACQ_CTRL_BINS_MASK       0x00000FFFu
#define TG_ACQ_CTRL_K_LOG2_SHIFT    16u
#define TG_ACQ_CTRL_K_LOG2_MASK     0x00030000u
#define TG_ACQ_CTRL_M8              0x00100000u

#define TG_ACQ_THR_RATIO_SHIFT      0u
#define TG_ACQ_THR_RATIO_MASK       0x0000FFFFu
#define TG_ACQ_THR_VAR_SHIFT        16u
#define TG_ACQ_THR_VAR_MASK         0xFFFF0000u

#define TG_TIMEOUT_MASK             0x000FFFFFu

#define TG_LOCK_THR_PHASE_SHIFT     0u
#define TG_LOCK_THR_PHASE_MASK      0x0000FFFFu
#define TG_LOCK_THR_FREQ_SHIFT      16u
#define TG_LOCK_THR_FREQ_MASK       0xFFFF0000u

#define TG_LOCK_CTRL_COUNT_MASK     0x000000FFu

#define TG_LOOP_DWELL_NARROW_SHIFT  0u
#define TG_LOOP_DWELL_NARROW_MASK   0x0000FFFFu
#define TG_LOOP_DWELL_SBT_SHIFT     16u
#define TG_LOOP_DWELL_SBT_MASK      0xFFFF0000u

#define TG_SOFT_CTRL_TARGET_MASK    0x000000FFu
#define TG_CONSIST_THR_MASK         0x0000FFFFu

#define TG_TONE_LEVEL_INDEX_SHIFT   0u
#define TG_TONE_LEVEL_INDEX_MASK    0x0000FFFFu
#define TG_TONE_LEVEL_AMP_SHIFT     16u
#define TG_TONE_LEVEL_AMP_MASK      0xFFFF0000u

#define TG_TONE_REF_FREQ_HI_MASK    0x0000FFFFu

#define TG_TONE_CHAIN_RATIO_SHIFT   0u
#define TG_TONE_CHAIN_RATIO_MASK    0x000000FFu
#define TG_TONE_CHAIN_A_SHIFT       8u
#define TG_TONE_CHAIN_A_MASK        0x00000700u
#define TG_TONE_CHAIN_B_SHIFT       12u
#define TG_TONE_CHAIN_B_MASK        0x00007000u
#define TG_TONE_CHAIN_DIFF          0x00010000u
#define TG_TONE_CHAIN_STEP_EN       0x01000000u

/* =============================================================================
 * Channel status, offsets from TG_STATUS_BASE
 * ========================================================================== */

#define TG_STA_STATE                0x00u
#define TG_STA_FREQ_LO              0x04u
#define TG_STA_FREQ_HI              0x08u
#define TG_STA_RATE                 0x0Cu
#define TG_STA_LOCK                 0x10u
#define TG_STA_AMPLITUDE            0x14u
#define TG_STA_T_TICK_LO            0x18u
#define TG_STA_T_TICK_HI            0x1Cu
#define TG_STA_COUNTS               0x20u
#define TG_STA_LOOKS                0x24u

#define TG_STATE_SUP_SHIFT          0u
#define TG_STATE_SUP_MASK           0x00000007u
#define TG_STATE_LOOP_MODE_SHIFT    4u
#define TG_STATE_LOOP_MODE_MASK     0x00000070u
#define TG_STATE_BW_SHIFT           8u
#define TG_STATE_BW_MASK            0x00000700u
#define TG_STATE_FREQ_LOCK          0x00001000u
#define TG_STATE_PHASE_LOCK         0x00002000u
#define TG_STATE_COMMIT_PENDING     0x00010000u

#define TG_SUP_IDLE                 0u
#define TG_SUP_SEARCH               1u
#define TG_SUP_PULL_IN              2u
#define TG_SUP_TRACK                3u
#define TG_SUP_COAST                4u

#define TG_STA_LOCK_METRIC_SHIFT    0u
#define TG_STA_LOCK_METRIC_MASK     0x0000FFFFu
#define TG_STA_LOCK_VAR_SHIFT       16u
#define TG_STA_LOCK_VAR_MASK        0xFFFF0000u

#define TG_STA_COUNTS_SLIPS_SHIFT   0u
#define TG_STA_COUNTS_SLIPS_MASK    0x0000FFFFu
#define TG_STA_COUNTS_FALSE_SHIFT   16u
#define TG_STA_COUNTS_FALSE_MASK    0xFFFF0000u

/* =============================================================================
 * Record header, word 0 of every stream record
 * ========================================================================== */

#define TG_REC_TYPE_SHIFT           28u
#define TG_REC_TYPE_MASK            0xF0000000u
#define TG_REC_CHAN_SHIFT           26u
#define TG_REC_CHAN_MASK            0x0C000000u
#define TG_REC_LENGTH_SHIFT         16u
#define TG_REC_LENGTH_MASK          0x00FF0000u
#define TG_REC_INFO_MASK            0x0000FFFFu

#define TG_REC_MEAS                 1u
#define TG_REC_SYMBOL               2u
#define TG_REC_EVENT                3u

#define TG_REC_SYMBOL_LENGTH        12u
#define TG_REC_SYMBOL_Q_BRANCH      0x00000001u

#define TG_REC_EVENT_LENGTH         5u
#define TG_REC_EVENT_CODE_MASK      0x0000000Fu
#define TG_REC_EVENT_SOURCE_SHIFT   8u
#define TG_REC_EVENT_SOURCE_MASK    0x00000300u

#endif /* TG_REGS_H */
