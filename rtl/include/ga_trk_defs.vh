// =============================================================================
// ga_trk_defs.vh : tracking bank sizes, formats and codes
// =============================================================================

// Every module includes this file and uses only some of its constants.
/* verilator lint_off UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Bank and block sizes
// -----------------------------------------------------------------------------
localparam integer GA_TRK_CHANNELS    = 48;
localparam integer GA_TRK_CHAN_W      = 6;
localparam integer GA_TRK_BLOCK_WORDS = 128;
localparam integer GA_TRK_BLOCK_SMP   = 2048;
localparam integer GA_TRK_LANES       = 16;
localparam integer GA_TRK_LANE_W      = 4;
localparam integer GA_TRK_SMP_W       = 4;
localparam integer GA_TRK_RAM_AW      = 8;
localparam integer GA_TRK_RAM_DW      = 64;
localparam integer GA_TRK_STATE_ROWS  = 5;
localparam integer GA_TRK_CTL_ROWS    = 4;
localparam integer GA_TRK_CODE_LEN    = 1023;

// -----------------------------------------------------------------------------
// Field widths
// -----------------------------------------------------------------------------
localparam integer GA_TRK_COUNT_W     = 48;
localparam integer GA_TRK_WORD_W      = 32;
localparam integer GA_TRK_ACC_W       = 24;
localparam integer GA_TRK_EPOCH_W     = 32;
localparam integer GA_TRK_CHIP_W      = 11;
localparam integer GA_TRK_G_W         = 10;
localparam integer GA_TRK_LEN_W       = 3;
localparam integer GA_TRK_BP_W        = 5;
localparam integer GA_TRK_SET_W       = 2;
localparam integer GA_TRK_SPACING_W   = 5;
localparam integer GA_TRK_OP_W        = 2;
localparam integer GA_TRK_STATE_W     = 3;
localparam integer GA_TRK_REASON_W    = 2;
localparam integer GA_TRK_STATUS_W    = 9;
localparam integer GA_TRK_ANGLE_W     = 16;
localparam integer GA_TRK_INTEG_W     = 48;
localparam integer GA_TRK_LOCK_W      = 36;
localparam integer GA_TRK_DITHER_W    = 12;
localparam integer GA_TRK_COEF_W      = 256;
localparam integer GA_TRK_CF_ADDR_W   = 5;
localparam integer GA_TRK_CF_DATA_W   = 32;
localparam integer GA_TRK_QTYPE_W     = 3;
localparam integer GA_TRK_QDATA_W     = 170;
localparam integer GA_TRK_OTYPE_W     = 2;
localparam integer GA_TRK_ROW_W       = 2;
localparam integer GA_TRK_CYCLES_W    = 16;
localparam integer GA_TRK_UPD_W       = 8;

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
localparam [31:0] GA_TRK_ID           = 32'h4754_0104;
localparam [31:0] GA_TRK_CODE_NOM     = 32'h1000_0000;
localparam [31:0] GA_TRK_CODE_MIN     = 32'h0F00_0000;
localparam [31:0] GA_TRK_CODE_MAX     = 32'h1100_0000;
localparam [31:0] GA_TRK_AID_MUL      = 32'd2788937;
localparam [31:0] GA_TRK_LFSR_SEED    = 32'hACE1_2468;
localparam [31:0] GA_TRK_LFSR_MASK    = 32'h8020_0003;
localparam integer GA_TRK_LFSR_STEPS  = 12;
localparam integer GA_TRK_CORDIC_ITER = 15;
localparam integer GA_TRK_CORDIC_GUARD = 4;
localparam integer GA_TRK_CORDIC_W    = 26;
localparam integer GA_TRK_DIV_STEPS   = 16;
localparam integer GA_TRK_PWR_SHIFT   = 8;
localparam integer GA_TRK_FIFO_DEPTH  = 64;
localparam integer GA_TRK_CF_WAIT_MAX = 210;
localparam integer GA_TRK_MEAS_BASE   = 64;

// -----------------------------------------------------------------------------
// Channel states and reasons
// -----------------------------------------------------------------------------
localparam [2:0] GA_TRK_ST_IDLE       = 3'd0;
localparam [2:0] GA_TRK_ST_WAIT       = 3'd1;
localparam [2:0] GA_TRK_ST_PULL_IN    = 3'd2;
localparam [2:0] GA_TRK_ST_TRACK      = 3'd3;
localparam [2:0] GA_TRK_ST_LOST       = 3'd4;

localparam [1:0] GA_TRK_RS_NONE       = 2'd0;
localparam [1:0] GA_TRK_RS_WEAK       = 2'd1;
localparam [1:0] GA_TRK_RS_LATE       = 2'd2;
localparam [1:0] GA_TRK_RS_OVERRUN    = 2'd3;

// -----------------------------------------------------------------------------
// Commands and command errors
// -----------------------------------------------------------------------------
localparam [1:0] GA_TRK_OP_NONE       = 2'd0;
localparam [1:0] GA_TRK_OP_START      = 2'd1;
localparam [1:0] GA_TRK_OP_STOP       = 2'd2;
localparam [1:0] GA_TRK_OP_CONFIG     = 2'd3;

localparam [1:0] GA_TRK_ERR_OUTSTANDING = 2'd1;
localparam [1:0] GA_TRK_ERR_STATE       = 2'd2;
localparam [1:0] GA_TRK_ERR_LATE        = 2'd3;

// -----------------------------------------------------------------------------
// Integration queue entries
// -----------------------------------------------------------------------------
localparam [2:0] GA_TRK_Q_INT         = 3'd0;
localparam [2:0] GA_TRK_Q_START_DONE  = 3'd1;
localparam [2:0] GA_TRK_Q_STOP_DONE   = 3'd2;
localparam [2:0] GA_TRK_Q_LATE        = 3'd3;
localparam [2:0] GA_TRK_Q_SNAP        = 3'd4;
localparam [2:0] GA_TRK_Q_SET_DONE    = 3'd5;

// INT payload: six 24-bit sums
localparam integer GA_TRK_QD_IE       = 0;
localparam integer GA_TRK_QD_QE       = 24;
localparam integer GA_TRK_QD_IP       = 48;
localparam integer GA_TRK_QD_QP       = 72;
localparam integer GA_TRK_QD_IL       = 96;
localparam integer GA_TRK_QD_QL       = 120;
// START_DONE, STOP_DONE and LATE payload: the command's OP
localparam integer GA_TRK_QD_OP       = 0;
// SNAP payload
localparam integer GA_TRK_QD_FRAC     = 0;
localparam integer GA_TRK_QD_PHASE    = 32;
localparam integer GA_TRK_QD_CYCLES   = 64;
localparam integer GA_TRK_QD_CARR     = 96;
localparam integer GA_TRK_QD_CODE     = 128;
localparam integer GA_TRK_QD_CHIP     = 160;

// -----------------------------------------------------------------------------
// Loop engine to registers
// -----------------------------------------------------------------------------
localparam [1:0] GA_TRK_O_REPORT      = 2'd0;
localparam [1:0] GA_TRK_O_MEAS        = 2'd1;
localparam [1:0] GA_TRK_O_SET_DONE    = 2'd2;

// Report fields
localparam integer GA_TRK_RPT_IP      = 0;
localparam integer GA_TRK_RPT_QP      = 16;
localparam integer GA_TRK_RPT_EPOCH   = 32;
localparam integer GA_TRK_RPT_EPOCH_W = 19;
localparam integer GA_TRK_RPT_CHANGE  = 51;
localparam integer GA_TRK_RPT_PROMPT  = 52;
localparam integer GA_TRK_RPT_STATE   = 53;
localparam integer GA_TRK_RPT_REASON  = 56;
localparam integer GA_TRK_RPT_CHAN    = 58;

// Channel status word
localparam integer GA_TRK_STS_STATE   = 0;
localparam integer GA_TRK_STS_REASON  = 4;
localparam integer GA_TRK_STS_OUTST   = 8;

// -----------------------------------------------------------------------------
// Control rows
// -----------------------------------------------------------------------------
localparam integer GA_TRK_CR_CARR     = 0;
localparam integer GA_TRK_CR_CODE     = 32;
localparam integer GA_TRK_CR_FRAC     = 0;
localparam integer GA_TRK_CR_G2       = 32;
localparam integer GA_TRK_CR_LEN      = 42;
localparam integer GA_TRK_CR_BP       = 45;
localparam integer GA_TRK_CR_SPACING  = 50;
localparam integer GA_TRK_CR_OP       = 55;
localparam integer GA_TRK_CR_SAMPLE   = 0;

// -----------------------------------------------------------------------------
// Coefficient set fields, bit offsets in the 256-bit set
// -----------------------------------------------------------------------------
localparam integer GA_TRK_CF_K1       = 0;
localparam integer GA_TRK_CF_K2       = 16;
localparam integer GA_TRK_CF_K3       = 32;
localparam integer GA_TRK_CF_F1       = 48;
localparam integer GA_TRK_CF_F2       = 64;
localparam integer GA_TRK_CF_D1       = 80;
localparam integer GA_TRK_CF_D2       = 96;
localparam integer GA_TRK_CF_SPACING  = 112;
localparam integer GA_TRK_CF_FLL_2Q   = 120;
localparam integer GA_TRK_CF_LSHIFT   = 124;
localparam integer GA_TRK_CF_S1       = 128;
localparam integer GA_TRK_CF_S2       = 133;
localparam integer GA_TRK_CF_S3       = 138;
localparam integer GA_TRK_CF_SF1      = 143;
localparam integer GA_TRK_CF_SF2      = 148;
localparam integer GA_TRK_CF_SD1      = 153;
localparam integer GA_TRK_CF_SD2      = 160;
localparam integer GA_TRK_CF_COS_THR  = 168;
localparam integer GA_TRK_CF_LOCK_N   = 176;
localparam integer GA_TRK_CF_LOST_N   = 184;
localparam integer GA_TRK_CF_PWR_THR  = 192;

// -----------------------------------------------------------------------------
// Register offsets
// -----------------------------------------------------------------------------
localparam [13:0] GA_TRK_R_ID         = 14'h000;
localparam [13:0] GA_TRK_R_CTRL       = 14'h004;
localparam [13:0] GA_TRK_R_STATUS     = 14'h008;
localparam [13:0] GA_TRK_R_IF_WORD    = 14'h00C;
localparam [13:0] GA_TRK_R_TIC_LO     = 14'h010;
localparam [13:0] GA_TRK_R_TIC_HI     = 14'h014;
localparam [13:0] GA_TRK_R_TIC_PERIOD = 14'h018;
localparam [13:0] GA_TRK_R_SEQ        = 14'h01C;
localparam [13:0] GA_TRK_R_IRQ_STATUS = 14'h020;
localparam [13:0] GA_TRK_R_IRQ_ENABLE = 14'h024;
localparam [13:0] GA_TRK_R_CMD_ERR    = 14'h028;
localparam [13:0] GA_TRK_R_DROP_COUNT = 14'h02C;
localparam [13:0] GA_TRK_R_RPT_LO     = 14'h030;
localparam [13:0] GA_TRK_R_RPT_HI     = 14'h034;
localparam [13:0] GA_TRK_R_RPT_EN_LO  = 14'h038;
localparam [13:0] GA_TRK_R_RPT_EN_HI  = 14'h03C;
localparam [13:0] GA_TRK_R_WRITTEN_LO = 14'h040;
localparam [13:0] GA_TRK_R_WRITTEN_HI = 14'h044;
localparam [13:0] GA_TRK_R_LOAD       = 14'h048;
localparam [13:0] GA_TRK_R_CMD_SMP_LO = 14'h080;
localparam [13:0] GA_TRK_R_CMD_SMP_HI = 14'h084;
localparam [13:0] GA_TRK_R_CMD_CARR   = 14'h088;
localparam [13:0] GA_TRK_R_CMD_CODE   = 14'h08C;
localparam [13:0] GA_TRK_R_CMD_FRAC   = 14'h090;
localparam [13:0] GA_TRK_R_CMD_PARAM  = 14'h094;
localparam [13:0] GA_TRK_R_CMD        = 14'h098;
localparam [13:0] GA_TRK_R_COEF       = 14'h100;
localparam [13:0] GA_TRK_R_CHAN_STS   = 14'h200;
localparam [13:0] GA_TRK_R_MEAS       = 14'h1000;

// IRQ causes
localparam integer GA_TRK_IRQ_RPT     = 0;
localparam integer GA_TRK_IRQ_SET     = 1;
localparam integer GA_TRK_IRQ_STATE   = 2;
localparam integer GA_TRK_IRQ_CMDERR  = 3;
localparam integer GA_TRK_IRQ_OVF     = 4;
localparam integer GA_TRK_IRQ_OVR     = 5;
localparam integer GA_TRK_IRQ_W       = 6;

/* verilator lint_on UNUSEDPARAM */
