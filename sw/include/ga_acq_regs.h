/* =============================================================================
 * ga_acq_regs.h : ga_acq register map, fields and codes
 * ============================================================================= */

#ifndef GA_ACQ_REGS_H
#define GA_ACQ_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets (byte addresses)
 * ----------------------------------------------------------------------------- */
#define GA_REG_ID                   0x000u
#define GA_REG_CTRL                 0x004u
#define GA_REG_STATUS               0x008u
#define GA_REG_IRQ_STATUS           0x00Cu
#define GA_REG_IRQ_ENABLE           0x010u
#define GA_REG_FE_IF                0x020u
#define GA_REG_FE_OFFSET            0x024u
#define GA_REG_FE_DEC               0x028u
#define GA_REG_FE_QUANT             0x02Cu
#define GA_REG_JOB_CODE             0x040u
#define GA_REG_JOB_DOPP             0x044u
#define GA_REG_JOB_SEARCH           0x048u
#define GA_REG_JOB_PUSH             0x04Cu
#define GA_REG_RES_INFO             0x080u
#define GA_REG_RES_PHASE            0x084u
#define GA_REG_RES_PEAK1            0x088u
#define GA_REG_RES_PEAK2            0x08Cu
#define GA_REG_RES_TAG_LO           0x090u
#define GA_REG_RES_TAG_HI           0x094u
#define GA_REG_RES_POP              0x098u

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */
#define GA_ID_VALUE                 0x47410100u
#define GA_DEC_STEP_RST             0x20080201u
#define GA_QTHR_RST                 37u

#define GA_CTRL_RESET               0x00000000u
#define GA_STATUS_RESET             0x00000000u
#define GA_IRQ_STATUS_RESET         0x00000000u
#define GA_IRQ_ENABLE_RESET         0x00000000u
#define GA_FE_IF_RESET              0x00000000u
#define GA_FE_OFFSET_RESET          0x00000000u
#define GA_FE_DEC_RESET             GA_DEC_STEP_RST
#define GA_FE_QUANT_RESET           GA_QTHR_RST
#define GA_JOB_CODE_RESET           0x00000000u
#define GA_JOB_DOPP_RESET           0x00000000u
#define GA_JOB_SEARCH_RESET         0x00000000u

/* -----------------------------------------------------------------------------
 * ID fields and release
 * ----------------------------------------------------------------------------- */
#define GA_ID_BLOCK_SHIFT           16u
#define GA_ID_BLOCK_MASK            0xFFFF0000u
#define GA_ID_MAJOR_SHIFT           8u
#define GA_ID_MAJOR_MASK            0x0000FF00u
#define GA_ID_MINOR_SHIFT           0u
#define GA_ID_MINOR_MASK            0x000000FFu

#define GA_ID_BLOCK                 0x4741u
#define GA_ID_MAJOR                 1u
#define GA_ID_MINOR                 0u

/* -----------------------------------------------------------------------------
 * CTRL and STATUS fields
 * ----------------------------------------------------------------------------- */
#define GA_CTRL_ABORT_SHIFT         0u
#define GA_CTRL_ABORT_MASK          0x00000001u

#define GA_STATUS_BUSY_SHIFT        0u
#define GA_STATUS_BUSY_MASK         0x00000001u
#define GA_STATUS_ABORT_BUSY_SHIFT  1u
#define GA_STATUS_ABORT_BUSY_MASK   0x00000002u
#define GA_STATUS_CAP_VALID_SHIFT   2u
#define GA_STATUS_CAP_VALID_MASK    0x00000004u
#define GA_STATUS_CAP_LEN_SHIFT     3u
#define GA_STATUS_CAP_LEN_MASK      0x00000078u
#define GA_STATUS_QUEUED_SHIFT      8u
#define GA_STATUS_QUEUED_MASK       0x00000F00u
#define GA_STATUS_RESULTS_SHIFT     12u
#define GA_STATUS_RESULTS_MASK      0x0001F000u

/* -----------------------------------------------------------------------------
 * Interrupt causes, IRQ_STATUS and IRQ_ENABLE
 * ----------------------------------------------------------------------------- */
#define GA_IRQ_RESULT               0u
#define GA_IRQ_JOB_ERR              1u
#define GA_IRQ_ABORT                2u

#define GA_IRQ_RESULT_MASK          (1u << GA_IRQ_RESULT)
#define GA_IRQ_JOB_ERR_MASK         (1u << GA_IRQ_JOB_ERR)
#define GA_IRQ_ABORT_MASK           (1u << GA_IRQ_ABORT)
#define GA_IRQ_ALL_MASK             0x00000007u

/* -----------------------------------------------------------------------------
 * Front end fields
 * ----------------------------------------------------------------------------- */
#define GA_FE_STEP_MASK             0xFFFFFFFFu
#define GA_FE_QUANT_THRESH_SHIFT    0u
#define GA_FE_QUANT_THRESH_MASK     0x000003FFu

/* -----------------------------------------------------------------------------
 * Job staging fields
 * ----------------------------------------------------------------------------- */
#define GA_JOB_CODE_PRN_SHIFT       0u
#define GA_JOB_CODE_PRN_MASK        0x000000FFu
#define GA_JOB_CODE_G2_INIT_SHIFT   16u
#define GA_JOB_CODE_G2_INIT_MASK    0x03FF0000u

#define GA_JOB_DOPP_CENTRE_MASK     0xFFFFFFFFu
#define GA_BIN_STEP                 0x00100000u

#define GA_JOB_SEARCH_BINS_SHIFT    0u
#define GA_JOB_SEARCH_BINS_MASK     0x0000003Fu
#define GA_JOB_SEARCH_LEN_SHIFT     8u
#define GA_JOB_SEARCH_LEN_MASK      0x00000F00u
#define GA_JOB_SEARCH_THRESH_SHIFT  16u
#define GA_JOB_SEARCH_THRESH_MASK   0x00FF0000u
#define GA_JOB_SEARCH_CAPTURE_SHIFT 24u
#define GA_JOB_SEARCH_CAPTURE_MASK  0x01000000u

#define GA_BIN_MAX                  41u
#define GA_CAP_MS_MAX               8u

/* -----------------------------------------------------------------------------
 * Result fields
 * ----------------------------------------------------------------------------- */
#define GA_RES_INFO_STATUS_SHIFT    0u
#define GA_RES_INFO_STATUS_MASK     0x00000003u
#define GA_RES_INFO_DETECT_SHIFT    2u
#define GA_RES_INFO_DETECT_MASK     0x00000004u
#define GA_RES_INFO_PRN_SHIFT       8u
#define GA_RES_INFO_PRN_MASK        0x0000FF00u
#define GA_RES_INFO_BIN_SHIFT       16u
#define GA_RES_INFO_BIN_MASK        0x003F0000u
#define GA_RES_INFO_EXP_SHIFT       24u
#define GA_RES_INFO_EXP_MASK        0x7F000000u

#define GA_RES_PHASE_MASK           0x000007FFu
#define GA_RES_PEAK1_MASK           0x0003FFFFu
#define GA_RES_PEAK2_MASK           0x0003FFFFu
#define GA_RES_TAG_LO_MASK          0xFFFFFFFFu
#define GA_RES_TAG_HI_MASK          0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Result status codes
 * ----------------------------------------------------------------------------- */
#define GA_ST_OK                    0u
#define GA_ST_NO_CAPTURE            1u
#define GA_ST_ABORTED               2u

/* -----------------------------------------------------------------------------
 * Queue sizes
 * ----------------------------------------------------------------------------- */
#define GA_QUEUE_DEPTH              8u
#define GA_RESULT_DEPTH             16u
#define GA_CREDIT                   16u
#define GA_ABORT_BOUND              256u

#endif /* GA_ACQ_REGS_H */
