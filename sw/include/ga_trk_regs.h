/* =============================================================================
 * ga_trk_regs.h : ga_trk register map, fields and formats
 * ============================================================================= */

#ifndef GA_TRK_REGS_H
#define GA_TRK_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Register offsets (byte addresses)
 * ----------------------------------------------------------------------------- */
#define GA_TRK_REG_ID                 0x000u
#define GA_TRK_REG_CTRL               0x004u
#define GA_TRK_REG_STATUS             0x008u
#define GA_TRK_REG_IF_WORD            0x00Cu
#define GA_TRK_REG_TIC_LO             0x010u
#define GA_TRK_REG_TIC_HI             0x014u
#define GA_TRK_REG_TIC_PERIOD         0x018u
#define GA_TRK_REG_SEQ                0x01Cu
#define GA_TRK_REG_IRQ_STATUS         0x020u
#define GA_TRK_REG_IRQ_ENABLE         0x024u
#define GA_TRK_REG_CMD_ERR            0x028u
#define GA_TRK_REG_DROP_COUNT         0x02Cu
#define GA_TRK_REG_RPT_LO             0x030u
#define GA_TRK_REG_RPT_HI             0x034u
#define GA_TRK_REG_RPT_EN_LO          0x038u
#define GA_TRK_REG_RPT_EN_HI          0x03Cu
#define GA_TRK_REG_WRITTEN_LO         0x040u
#define GA_TRK_REG_WRITTEN_HI         0x044u
#define GA_TRK_REG_LOAD               0x048u
#define GA_TRK_REG_CMD_SAMPLE_LO      0x080u
#define GA_TRK_REG_CMD_SAMPLE_HI      0x084u
#define GA_TRK_REG_CMD_CARR           0x088u
#define GA_TRK_REG_CMD_CODE           0x08Cu
#define GA_TRK_REG_CMD_FRAC           0x090u
#define GA_TRK_REG_CMD_PARAM          0x094u
#define GA_TRK_REG_CMD                0x098u
#define GA_TRK_REG_COEF               0x100u
#define GA_TRK_REG_CHAN_STATUS        0x200u
#define GA_TRK_REG_MEAS               0x1000u

/* Coefficient word w of set s, status of channel c, word w of channel c */
#define GA_TRK_REG_COEF_WORD(s, w)    (GA_TRK_REG_COEF + 32u * (s) + 4u * (w))
#define GA_TRK_REG_CHAN_STS(c)        (GA_TRK_REG_CHAN_STATUS + 4u * (c))
#define GA_TRK_REG_MEAS_WORD(c, w)    (GA_TRK_REG_MEAS + 32u * (c) + 4u * (w))

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */
#define GA_TRK_ID_VALUE               0x47540104u
#define GA_TRK_CTRL_RESET             0x00000000u
#define GA_TRK_STATUS_RESET           0x00000000u
#define GA_TRK_IF_WORD_RESET          0x00000000u
#define GA_TRK_TIC_LO_RESET           0x00000000u
#define GA_TRK_TIC_HI_RESET           0x00000000u
#define GA_TRK_TIC_PERIOD_RESET       0x00000000u
#define GA_TRK_SEQ_RESET              0x00000000u
#define GA_TRK_IRQ_STATUS_RESET       0x00000000u
#define GA_TRK_IRQ_ENABLE_RESET       0x00000000u
#define GA_TRK_CMD_ERR_RESET          0x00000000u
#define GA_TRK_DROP_COUNT_RESET       0x00000000u
#define GA_TRK_RPT_EN_LO_RESET        0xFFFFFFFFu
#define GA_TRK_RPT_EN_HI_RESET        0x0000FFFFu
#define GA_TRK_WRITTEN_LO_RESET       0x00000000u
#define GA_TRK_WRITTEN_HI_RESET       0x00000000u
#define GA_TRK_LOAD_RESET             0x00000000u
#define GA_TRK_CMD_SAMPLE_LO_RESET    0x00000000u
#define GA_TRK_CMD_SAMPLE_HI_RESET    0x00000000u
#define GA_TRK_CMD_CARR_RESET         0x00000000u
#define GA_TRK_CMD_CODE_RESET         0x10000000u
#define GA_TRK_CMD_FRAC_RESET         0x00000000u
#define GA_TRK_CMD_PARAM_RESET        0x00000000u
#define GA_TRK_COEF_RESET             0x00000000u

/* -----------------------------------------------------------------------------
 * ID fields and release
 * ----------------------------------------------------------------------------- */
#define GA_TRK_ID_BLOCK_SHIFT         16u
#define GA_TRK_ID_BLOCK_MASK          0xFFFF0000u
#define GA_TRK_ID_MAJOR_SHIFT         8u
#define GA_TRK_ID_MAJOR_MASK          0x0000FF00u
#define GA_TRK_ID_MINOR_SHIFT         0u
#define GA_TRK_ID_MINOR_MASK          0x000000FFu

#define GA_TRK_ID_BLOCK               0x4754u
#define GA_TRK_ID_MAJOR               1u
#define GA_TRK_ID_MINOR               4u

/* -----------------------------------------------------------------------------
 * CTRL and STATUS fields
 * ----------------------------------------------------------------------------- */
#define GA_TRK_CTRL_ENABLE_SHIFT      0u
#define GA_TRK_CTRL_ENABLE_MASK       0x00000001u

#define GA_TRK_STATUS_ENABLED_SHIFT   0u
#define GA_TRK_STATUS_ENABLED_MASK    0x00000001u
#define GA_TRK_STATUS_HALTED_SHIFT    1u
#define GA_TRK_STATUS_HALTED_MASK     0x00000002u
#define GA_TRK_STATUS_CMD_BUSY_SHIFT  2u
#define GA_TRK_STATUS_CMD_BUSY_MASK   0x00000004u
#define GA_TRK_STATUS_RPT_COUNT_SHIFT 8u
#define GA_TRK_STATUS_RPT_COUNT_MASK  0x00007F00u

/* -----------------------------------------------------------------------------
 * Carrier, TIC and sequence fields
 * ----------------------------------------------------------------------------- */
#define GA_TRK_IF_WORD_MASK           0xFFFFFFFFu
#define GA_TRK_TIC_LO_MASK            0xFFFFFFFFu
#define GA_TRK_TIC_HI_MASK            0x0000FFFFu
#define GA_TRK_TIC_PERIOD_MASK        0xFFFFFFFFu
#define GA_TRK_TIC_PERIOD_MIN         2048u
#define GA_TRK_SEQ_MASK               0xFFFFFFFFu

/* -----------------------------------------------------------------------------
 * Interrupt causes, IRQ_STATUS and IRQ_ENABLE
 * ----------------------------------------------------------------------------- */
#define GA_TRK_IRQ_RPT                0u
#define GA_TRK_IRQ_SET                1u
#define GA_TRK_IRQ_STATE              2u
#define GA_TRK_IRQ_CMDERR             3u
#define GA_TRK_IRQ_OVF                4u
#define GA_TRK_IRQ_OVR                5u

#define GA_TRK_IRQ_RPT_MASK           (1u << GA_TRK_IRQ_RPT)
#define GA_TRK_IRQ_SET_MASK           (1u << GA_TRK_IRQ_SET)
#define GA_TRK_IRQ_STATE_MASK         (1u << GA_TRK_IRQ_STATE)
#define GA_TRK_IRQ_CMDERR_MASK        (1u << GA_TRK_IRQ_CMDERR)
#define GA_TRK_IRQ_OVF_MASK           (1u << GA_TRK_IRQ_OVF)
#define GA_TRK_IRQ_OVR_MASK           (1u << GA_TRK_IRQ_OVR)
#define GA_TRK_IRQ_ALL_MASK           0x0000003Fu

/* -----------------------------------------------------------------------------
 * CMD_ERR, DROP_COUNT and LOAD fields
 * ----------------------------------------------------------------------------- */
#define GA_TRK_ERR_REJECT_MASK        0x00000001u
#define GA_TRK_ERR_OUTSTANDING_MASK   0x00000002u
#define GA_TRK_ERR_STATE_MASK         0x00000004u
#define GA_TRK_ERR_LATE_MASK          0x00000008u
#define GA_TRK_ERR_ALL_MASK           0x0000000Fu
#define GA_TRK_ERR_CHANNEL_SHIFT      8u
#define GA_TRK_ERR_CHANNEL_MASK       0x00003F00u

#define GA_TRK_DROP_COUNT_MASK        0x0000FFFFu

#define GA_TRK_LOAD_BLOCK_SHIFT       0u
#define GA_TRK_LOAD_BLOCK_MASK        0x0000FFFFu
#define GA_TRK_LOAD_UPDATE_SHIFT      16u
#define GA_TRK_LOAD_UPDATE_MASK       0x00FF0000u

/* -----------------------------------------------------------------------------
 * Report enables and written vector
 * ----------------------------------------------------------------------------- */
#define GA_TRK_CHAN_LO_COUNT          32u
#define GA_TRK_CHAN_HI_MASK           0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Command staging and CMD fields
 * ----------------------------------------------------------------------------- */
#define GA_TRK_CMD_SAMPLE_HI_MASK     0x0000FFFFu

#define GA_TRK_PARAM_G2_SHIFT         0u
#define GA_TRK_PARAM_G2_MASK          0x000003FFu
#define GA_TRK_PARAM_LEN_SHIFT        12u
#define GA_TRK_PARAM_LEN_MASK         0x00007000u
#define GA_TRK_PARAM_BIT_PHASE_SHIFT  16u
#define GA_TRK_PARAM_BIT_PHASE_MASK   0x001F0000u
#define GA_TRK_PARAM_PULL_SET_SHIFT   24u
#define GA_TRK_PARAM_PULL_SET_MASK    0x03000000u
#define GA_TRK_PARAM_TRACK_SET_SHIFT  28u
#define GA_TRK_PARAM_TRACK_SET_MASK   0x30000000u

#define GA_TRK_CMD_OP_SHIFT           0u
#define GA_TRK_CMD_OP_MASK            0x00000003u
#define GA_TRK_CMD_CHANNEL_SHIFT      8u
#define GA_TRK_CMD_CHANNEL_MASK       0x00003F00u

#define GA_TRK_OP_START               1u
#define GA_TRK_OP_STOP                2u
#define GA_TRK_OP_CONFIG              3u

/* Integration length codes 0 to 5 select 1, 2, 4, 5, 10 and 20 ms */
#define GA_TRK_LEN_1MS                0u
#define GA_TRK_LEN_2MS                1u
#define GA_TRK_LEN_4MS                2u
#define GA_TRK_LEN_5MS                3u
#define GA_TRK_LEN_10MS               4u
#define GA_TRK_LEN_20MS               5u
#define GA_TRK_LEN_MAX                5u
#define GA_TRK_BIT_PHASE_MAX          19u

/* Code word range of a START, and its nominal value */
#define GA_TRK_CODE_NOM               0x10000000u
#define GA_TRK_CODE_MIN               0x0F000000u
#define GA_TRK_CODE_MAX               0x11000000u

/* -----------------------------------------------------------------------------
 * Coefficient set words
 * ----------------------------------------------------------------------------- */
#define GA_TRK_COEF_SETS              4u
#define GA_TRK_COEF_WORDS             8u

#define GA_TRK_COEF_K1_SHIFT          0u
#define GA_TRK_COEF_K1_MASK           0x0000FFFFu
#define GA_TRK_COEF_K2_SHIFT          16u
#define GA_TRK_COEF_K2_MASK           0xFFFF0000u
#define GA_TRK_COEF_K3_SHIFT          0u
#define GA_TRK_COEF_K3_MASK           0x0000FFFFu
#define GA_TRK_COEF_F1_SHIFT          16u
#define GA_TRK_COEF_F1_MASK           0xFFFF0000u
#define GA_TRK_COEF_F2_SHIFT          0u
#define GA_TRK_COEF_F2_MASK           0x0000FFFFu
#define GA_TRK_COEF_D1_SHIFT          16u
#define GA_TRK_COEF_D1_MASK           0xFFFF0000u
#define GA_TRK_COEF_D2_SHIFT          0u
#define GA_TRK_COEF_D2_MASK           0x0000FFFFu
#define GA_TRK_COEF_SPACING_SHIFT     16u
#define GA_TRK_COEF_SPACING_MASK      0x001F0000u
#define GA_TRK_COEF_FLL_2Q_SHIFT      24u
#define GA_TRK_COEF_FLL_2Q_MASK       0x01000000u
#define GA_TRK_COEF_LOCK_SHIFT_SHIFT  28u
#define GA_TRK_COEF_LOCK_SHIFT_MASK   0x70000000u
#define GA_TRK_COEF_S1_SHIFT          0u
#define GA_TRK_COEF_S1_MASK           0x0000001Fu
#define GA_TRK_COEF_S2_SHIFT          5u
#define GA_TRK_COEF_S2_MASK           0x000003E0u
#define GA_TRK_COEF_S3_SHIFT          10u
#define GA_TRK_COEF_S3_MASK           0x00007C00u
#define GA_TRK_COEF_SF1_SHIFT         15u
#define GA_TRK_COEF_SF1_MASK          0x000F8000u
#define GA_TRK_COEF_SF2_SHIFT         20u
#define GA_TRK_COEF_SF2_MASK          0x01F00000u
#define GA_TRK_COEF_SD1_SHIFT         25u
#define GA_TRK_COEF_SD1_MASK          0x3E000000u
#define GA_TRK_COEF_SD2_SHIFT         0u
#define GA_TRK_COEF_SD2_MASK          0x0000001Fu
#define GA_TRK_COEF_COS_THR_SHIFT     8u
#define GA_TRK_COEF_COS_THR_MASK      0x0000FF00u
#define GA_TRK_COEF_LOCK_N_SHIFT      16u
#define GA_TRK_COEF_LOCK_N_MASK       0x00FF0000u
#define GA_TRK_COEF_LOST_N_SHIFT      24u
#define GA_TRK_COEF_LOST_N_MASK       0xFF000000u
#define GA_TRK_COEF_PWR_THR_SHIFT     0u
#define GA_TRK_COEF_PWR_THR_MASK      0x0000FFFFu

/* Bits that hold a field in each word; other bits read as zero */
#define GA_TRK_COEF_W0_MASK           0xFFFFFFFFu
#define GA_TRK_COEF_W1_MASK           0xFFFFFFFFu
#define GA_TRK_COEF_W2_MASK           0xFFFFFFFFu
#define GA_TRK_COEF_W3_MASK           0x711FFFFFu
#define GA_TRK_COEF_W4_MASK           0x3FFFFFFFu
#define GA_TRK_COEF_W5_MASK           0xFFFFFF1Fu
#define GA_TRK_COEF_W6_MASK           0x0000FFFFu
#define GA_TRK_COEF_W7_MASK           0x00000000u

#define GA_TRK_SPACING_MIN            2u
#define GA_TRK_SPACING_MAX            16u

/* -----------------------------------------------------------------------------
 * Channel status, states and reasons
 * ----------------------------------------------------------------------------- */
#define GA_TRK_CHAN_STATE_SHIFT       0u
#define GA_TRK_CHAN_STATE_MASK        0x00000007u
#define GA_TRK_CHAN_REASON_SHIFT      4u
#define GA_TRK_CHAN_REASON_MASK       0x00000030u
#define GA_TRK_CHAN_OUTSTANDING_SHIFT 8u
#define GA_TRK_CHAN_OUTSTANDING_MASK  0x00000100u

#define GA_TRK_ST_IDLE                0u
#define GA_TRK_ST_WAIT                1u
#define GA_TRK_ST_PULL_IN             2u
#define GA_TRK_ST_TRACK               3u
#define GA_TRK_ST_LOST                4u

#define GA_TRK_RS_NONE                0u
#define GA_TRK_RS_WEAK                1u
#define GA_TRK_RS_LATE                2u
#define GA_TRK_RS_OVERRUN             3u

/* -----------------------------------------------------------------------------
 * Report fields, on the 64-bit value {RPT_HI, RPT_LO}
 * ----------------------------------------------------------------------------- */
#define GA_TRK_RPT_IP_SHIFT           0u
#define GA_TRK_RPT_IP_MASK            0x000000000000FFFFull
#define GA_TRK_RPT_QP_SHIFT           16u
#define GA_TRK_RPT_QP_MASK            0x00000000FFFF0000ull
#define GA_TRK_RPT_EPOCH_SHIFT        32u
#define GA_TRK_RPT_EPOCH_MASK         0x0007FFFF00000000ull
#define GA_TRK_RPT_CHANGE_SHIFT       51u
#define GA_TRK_RPT_CHANGE_MASK        0x0008000000000000ull
#define GA_TRK_RPT_PROMPT_SHIFT       52u
#define GA_TRK_RPT_PROMPT_MASK        0x0010000000000000ull
#define GA_TRK_RPT_STATE_SHIFT        53u
#define GA_TRK_RPT_STATE_MASK         0x00E0000000000000ull
#define GA_TRK_RPT_REASON_SHIFT       56u
#define GA_TRK_RPT_REASON_MASK        0x0300000000000000ull
#define GA_TRK_RPT_CHANNEL_SHIFT      58u
#define GA_TRK_RPT_CHANNEL_MASK       0xFC00000000000000ull

#define GA_TRK_RPT_FIELD(rpt, f)      (((rpt) & GA_TRK_RPT_##f##_MASK) >> GA_TRK_RPT_##f##_SHIFT)
#define GA_TRK_RPT_IP(rpt)            ((int16_t)GA_TRK_RPT_FIELD(rpt, IP))
#define GA_TRK_RPT_QP(rpt)            ((int16_t)GA_TRK_RPT_FIELD(rpt, QP))
#define GA_TRK_RPT_EPOCH(rpt)         ((uint32_t)GA_TRK_RPT_FIELD(rpt, EPOCH))
#define GA_TRK_RPT_CHANGE(rpt)        ((unsigned)GA_TRK_RPT_FIELD(rpt, CHANGE))
#define GA_TRK_RPT_PROMPT(rpt)        ((unsigned)GA_TRK_RPT_FIELD(rpt, PROMPT))
#define GA_TRK_RPT_STATE(rpt)         ((unsigned)GA_TRK_RPT_FIELD(rpt, STATE))
#define GA_TRK_RPT_REASON(rpt)        ((unsigned)GA_TRK_RPT_FIELD(rpt, REASON))
#define GA_TRK_RPT_CHANNEL(rpt)       ((unsigned)GA_TRK_RPT_FIELD(rpt, CHANNEL))

/* -----------------------------------------------------------------------------
 * Measurement words
 * ----------------------------------------------------------------------------- */
#define GA_TRK_MEAS_EPOCH             0u
#define GA_TRK_MEAS_CHIP              1u
#define GA_TRK_MEAS_CODE_FRAC         2u
#define GA_TRK_MEAS_CODE_WORD         3u
#define GA_TRK_MEAS_CARR_PHASE        4u
#define GA_TRK_MEAS_CARR_CYCLES       5u
#define GA_TRK_MEAS_CARR_WORD         6u
#define GA_TRK_MEAS_WORDS             8u

#define GA_TRK_MEAS_CHIP_SHIFT        0u
#define GA_TRK_MEAS_CHIP_MASK         0x000003FFu
#define GA_TRK_MEAS_STATE_SHIFT       16u
#define GA_TRK_MEAS_STATE_MASK        0x00070000u

#define GA_TRK_MEAS_CHIP_OF(w1)       (((w1) & GA_TRK_MEAS_CHIP_MASK) >> GA_TRK_MEAS_CHIP_SHIFT)
#define GA_TRK_MEAS_STATE_OF(w1)      (((w1) & GA_TRK_MEAS_STATE_MASK) >> GA_TRK_MEAS_STATE_SHIFT)

/* -----------------------------------------------------------------------------
 * Sizes
 * ----------------------------------------------------------------------------- */
#define GA_TRK_CHANNELS               48u
#define GA_TRK_FIFO_DEPTH             64u
#define GA_TRK_BLOCK_SAMPLES          2048u
#define GA_TRK_RPT_WAIT_MAX           6u
#define GA_TRK_CMD_TAKE_MAX           200u

#endif /* GA_TRK_REGS_H */
