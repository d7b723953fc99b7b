/* =============================================================================
 * test_regs_header.c : prints the software register header's constants
 * ============================================================================= */

#include <stdio.h>

#include "ga_acq_regs.h"

/* -----------------------------------------------------------------------------
 * Constants
 * ----------------------------------------------------------------------------- */
/* A name missing from the header stops the build, so no constant is skipped. */
#define ENTRY(name) { #name, (unsigned long)(name) }

struct entry {
    const char   *name;
    unsigned long value;
};

static const struct entry entries[] = {
    ENTRY(GA_REG_ID),
    ENTRY(GA_REG_CTRL),
    ENTRY(GA_REG_STATUS),
    ENTRY(GA_REG_IRQ_STATUS),
    ENTRY(GA_REG_IRQ_ENABLE),
    ENTRY(GA_REG_FE_IF),
    ENTRY(GA_REG_FE_OFFSET),
    ENTRY(GA_REG_FE_DEC),
    ENTRY(GA_REG_FE_QUANT),
    ENTRY(GA_REG_JOB_CODE),
    ENTRY(GA_REG_JOB_DOPP),
    ENTRY(GA_REG_JOB_SEARCH),
    ENTRY(GA_REG_JOB_PUSH),
    ENTRY(GA_REG_RES_INFO),
    ENTRY(GA_REG_RES_PHASE),
    ENTRY(GA_REG_RES_PEAK1),
    ENTRY(GA_REG_RES_PEAK2),
    ENTRY(GA_REG_RES_TAG_LO),
    ENTRY(GA_REG_RES_TAG_HI),
    ENTRY(GA_REG_RES_POP),

    ENTRY(GA_ID_VALUE),
    ENTRY(GA_DEC_STEP_RST),
    ENTRY(GA_QTHR_RST),
    ENTRY(GA_CTRL_RESET),
    ENTRY(GA_STATUS_RESET),
    ENTRY(GA_IRQ_STATUS_RESET),
    ENTRY(GA_IRQ_ENABLE_RESET),
    ENTRY(GA_FE_IF_RESET),
    ENTRY(GA_FE_OFFSET_RESET),
    ENTRY(GA_FE_DEC_RESET),
    ENTRY(GA_FE_QUANT_RESET),
    ENTRY(GA_JOB_CODE_RESET),
    ENTRY(GA_JOB_DOPP_RESET),
    ENTRY(GA_JOB_SEARCH_RESET),

    ENTRY(GA_ID_BLOCK_SHIFT),
    ENTRY(GA_ID_BLOCK_MASK),
    ENTRY(GA_ID_MAJOR_SHIFT),
    ENTRY(GA_ID_MAJOR_MASK),
    ENTRY(GA_ID_MINOR_SHIFT),
    ENTRY(GA_ID_MINOR_MASK),
    ENTRY(GA_ID_BLOCK),
    ENTRY(GA_ID_MAJOR),
    ENTRY(GA_ID_MINOR),

    ENTRY(GA_CTRL_ABORT_SHIFT),
    ENTRY(GA_CTRL_ABORT_MASK),
    ENTRY(GA_STATUS_BUSY_SHIFT),
    ENTRY(GA_STATUS_BUSY_MASK),
    ENTRY(GA_STATUS_ABORT_BUSY_SHIFT),
    ENTRY(GA_STATUS_ABORT_BUSY_MASK),
    ENTRY(GA_STATUS_CAP_VALID_SHIFT),
    ENTRY(GA_STATUS_CAP_VALID_MASK),
    ENTRY(GA_STATUS_CAP_LEN_SHIFT),
    ENTRY(GA_STATUS_CAP_LEN_MASK),
    ENTRY(GA_STATUS_QUEUED_SHIFT),
    ENTRY(GA_STATUS_QUEUED_MASK),
    ENTRY(GA_STATUS_RESULTS_SHIFT),
    ENTRY(GA_STATUS_RESULTS_MASK),

    ENTRY(GA_IRQ_RESULT),
    ENTRY(GA_IRQ_JOB_ERR),
    ENTRY(GA_IRQ_ABORT),
    ENTRY(GA_IRQ_RESULT_MASK),
    ENTRY(GA_IRQ_JOB_ERR_MASK),
    ENTRY(GA_IRQ_ABORT_MASK),
    ENTRY(GA_IRQ_ALL_MASK),

    ENTRY(GA_FE_STEP_MASK),
    ENTRY(GA_FE_QUANT_THRESH_SHIFT),
    ENTRY(GA_FE_QUANT_THRESH_MASK),

    ENTRY(GA_JOB_CODE_PRN_SHIFT),
    ENTRY(GA_JOB_CODE_PRN_MASK),
    ENTRY(GA_JOB_CODE_G2_INIT_SHIFT),
    ENTRY(GA_JOB_CODE_G2_INIT_MASK),
    ENTRY(GA_JOB_DOPP_CENTRE_MASK),
    ENTRY(GA_BIN_STEP),
    ENTRY(GA_JOB_SEARCH_BINS_SHIFT),
    ENTRY(GA_JOB_SEARCH_BINS_MASK),
    ENTRY(GA_JOB_SEARCH_LEN_SHIFT),
    ENTRY(GA_JOB_SEARCH_LEN_MASK),
    ENTRY(GA_JOB_SEARCH_THRESH_SHIFT),
    ENTRY(GA_JOB_SEARCH_THRESH_MASK),
    ENTRY(GA_JOB_SEARCH_CAPTURE_SHIFT),
    ENTRY(GA_JOB_SEARCH_CAPTURE_MASK),
    ENTRY(GA_BIN_MAX),
    ENTRY(GA_CAP_MS_MAX),

    ENTRY(GA_RES_INFO_STATUS_SHIFT),
    ENTRY(GA_RES_INFO_STATUS_MASK),
    ENTRY(GA_RES_INFO_DETECT_SHIFT),
    ENTRY(GA_RES_INFO_DETECT_MASK),
    ENTRY(GA_RES_INFO_PRN_SHIFT),
    ENTRY(GA_RES_INFO_PRN_MASK),
    ENTRY(GA_RES_INFO_BIN_SHIFT),
    ENTRY(GA_RES_INFO_BIN_MASK),
    ENTRY(GA_RES_INFO_EXP_SHIFT),
    ENTRY(GA_RES_INFO_EXP_MASK),
    ENTRY(GA_RES_PHASE_MASK),
    ENTRY(GA_RES_PEAK1_MASK),
    ENTRY(GA_RES_PEAK2_MASK),
    ENTRY(GA_RES_TAG_LO_MASK),
    ENTRY(GA_RES_TAG_HI_MASK),

    ENTRY(GA_ST_OK),
    ENTRY(GA_ST_NO_CAPTURE),
    ENTRY(GA_ST_ABORTED),

    ENTRY(GA_QUEUE_DEPTH),
    ENTRY(GA_RESULT_DEPTH),
    ENTRY(GA_CREDIT),
    ENTRY(GA_ABORT_BOUND),
};

/* -----------------------------------------------------------------------------
 * Output, one "name value" pair per line
 * ----------------------------------------------------------------------------- */
int main(void)
{
    size_t i;

    for (i = 0; i < sizeof entries / sizeof entries[0]; i++)
        printf("%s %08lx\n", entries[i].name, entries[i].value);
    printf("END %08lx\n", (unsigned long)(sizeof entries / sizeof entries[0]));
    return 0;
}
