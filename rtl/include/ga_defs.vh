// =============================================================================
// ga_defs.vh : block-wide sizes, formats and codes
// =============================================================================

// Every module includes this file and uses only some of its constants.
/* verilator lint_off UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Transform and capture sizes
// -----------------------------------------------------------------------------
localparam integer GA_LOG2N         = 11;
localparam integer GA_N             = 2048;
localparam integer GA_HALF_N        = 1024;
localparam integer GA_WORDS         = 1024;
localparam integer GA_WORD_AW       = 10;
localparam integer GA_BANK_AW       = 9;
localparam integer GA_IDX_W         = 11;
localparam integer GA_SMP_PER_MS    = 2048;
localparam integer GA_CAP_MS_MAX    = 8;
localparam integer GA_CAP_AW        = 12;
localparam integer GA_CAP_SMP_AW    = 14;
localparam integer GA_BIN_MAX       = 41;
localparam integer GA_EXCL          = 2;

// -----------------------------------------------------------------------------
// Field widths
// -----------------------------------------------------------------------------
localparam integer GA_PT_W          = 16;
localparam integer GA_TW_W          = 16;
localparam integer GA_TW_FRAC       = 14;
localparam integer GA_CS_W          = 12;
localparam integer GA_CS_FRAC       = 11;
localparam integer GA_CS_MAX        = 2047;
localparam integer GA_CODE_AMP      = 8191;
localparam integer GA_WIPE_W        = 12;
localparam integer GA_WIPE_AMP      = 2047;
localparam integer GA_WIPE_IDX_W    = 10;
localparam integer GA_MIX_AMP       = 7;
localparam integer GA_MIX_IDX_W     = 4;
localparam integer GA_FE_SUM_W      = 11;
localparam integer GA_QTHR_W        = 10;
localparam integer GA_MAG_W         = 15;
localparam integer GA_ACC_W         = 18;
localparam integer GA_ACC_ROW_W     = 72;
localparam integer GA_ACC_AW        = 9;
localparam integer GA_EXP_W         = 7;
localparam integer GA_SHIFT_W       = 3;
localparam integer GA_NCO_W         = 32;
localparam integer GA_TAG_W         = 48;
localparam integer GA_PRN_W         = 8;
localparam integer GA_G2_W          = 10;
localparam integer GA_BIN_W         = 6;
localparam integer GA_LEN_W         = 4;
localparam integer GA_MS_W          = 3;
localparam integer GA_THR_W         = 8;
localparam integer GA_SMP_W         = 4;
localparam integer GA_CODE_ROW_W    = 48;
localparam integer GA_FFT_ROW_W     = 64;
localparam integer GA_PASS_W        = 6;

// -----------------------------------------------------------------------------
// Frequency plan
// -----------------------------------------------------------------------------
localparam [31:0] GA_BIN_STEP       = 32'h0010_0000;
localparam [31:0] GA_DEC_STEP_RST   = 32'h2008_0201;
localparam [9:0]  GA_QTHR_RST       = 10'd37;

// -----------------------------------------------------------------------------
// Pass identifiers
// -----------------------------------------------------------------------------
localparam [5:0] GA_PASS_P0         = 6'd0;
localparam [5:0] GA_PASS_P10        = 6'd10;
localparam [5:0] GA_PASS_P20        = 6'd20;
localparam [5:0] GA_PASS_CODE_LOAD  = 6'd32;
localparam [5:0] GA_PASS_CODE_LAST  = 6'd43;

// -----------------------------------------------------------------------------
// Result status
// -----------------------------------------------------------------------------
localparam [1:0] GA_ST_OK           = 2'd0;
localparam [1:0] GA_ST_NO_CAPTURE   = 2'd1;
localparam [1:0] GA_ST_ABORTED      = 2'd2;

// -----------------------------------------------------------------------------
// Queues
// -----------------------------------------------------------------------------
localparam integer GA_QUEUE_DEPTH   = 8;
localparam integer GA_RESULT_DEPTH  = 16;
localparam integer GA_CREDIT        = 16;
localparam integer GA_RES_ROW_W     = 64;
localparam integer GA_ABORT_BOUND   = 256;

// -----------------------------------------------------------------------------
// Register offsets (byte addresses)
// -----------------------------------------------------------------------------
localparam [11:0] GA_REG_ID         = 12'h000;
localparam [11:0] GA_REG_CTRL       = 12'h004;
localparam [11:0] GA_REG_STATUS     = 12'h008;
localparam [11:0] GA_REG_IRQ_STATUS = 12'h00C;
localparam [11:0] GA_REG_IRQ_ENABLE = 12'h010;
localparam [11:0] GA_REG_FE_IF      = 12'h020;
localparam [11:0] GA_REG_FE_OFFSET  = 12'h024;
localparam [11:0] GA_REG_FE_DEC     = 12'h028;
localparam [11:0] GA_REG_FE_QUANT   = 12'h02C;
localparam [11:0] GA_REG_JOB_CODE   = 12'h040;
localparam [11:0] GA_REG_JOB_DOPP   = 12'h044;
localparam [11:0] GA_REG_JOB_SEARCH = 12'h048;
localparam [11:0] GA_REG_JOB_PUSH   = 12'h04C;
localparam [11:0] GA_REG_RES_INFO   = 12'h080;
localparam [11:0] GA_REG_RES_PHASE  = 12'h084;
localparam [11:0] GA_REG_RES_PEAK1  = 12'h088;
localparam [11:0] GA_REG_RES_PEAK2  = 12'h08C;
localparam [11:0] GA_REG_RES_TAG_LO = 12'h090;
localparam [11:0] GA_REG_RES_TAG_HI = 12'h094;
localparam [11:0] GA_REG_RES_POP    = 12'h098;

localparam [31:0] GA_ID_VALUE       = 32'h4741_0100;

// Interrupt cause bits
localparam integer GA_IRQ_RESULT    = 0;
localparam integer GA_IRQ_JOB_ERR   = 1;
localparam integer GA_IRQ_ABORT     = 2;

/* verilator lint_on UNUSEDPARAM */
