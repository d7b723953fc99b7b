// =============================================================================
// ga_trk_regs.v : tracking bank registers, reports and measurements
// =============================================================================

module ga_trk_regs #(
    parameter integer CHANNELS   = 48,
    parameter integer FIFO_DEPTH = 64
) (
    input  wire        clk,
    input  wire        rst_n,
    // APB3
    input  wire [13:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,
    // bank configuration
    output wire        regs_enable,
    output wire [47:0] regs_tic,
    output wire [31:0] regs_tic_period,
    output wire        regs_tic_arm,
    output wire [31:0] regs_if_word,
    // bank status
    input  wire        buf_halted,
    input  wire        buf_ovr,
    input  wire        corr_busy,
    input  wire        loop_busy,
    // command
    output wire        regs_cmd_valid,
    input  wire        loop_cmd_ready,
    output wire [ 1:0] regs_cmd_op,
    output wire [ 5:0] regs_cmd_chan,
    output wire [47:0] regs_cmd_sample,
    output wire [31:0] regs_cmd_carr,
    output wire [31:0] regs_cmd_code,
    output wire [31:0] regs_cmd_frac,
    output wire [ 9:0] regs_cmd_g2,
    output wire [ 2:0] regs_cmd_len,
    output wire [ 4:0] regs_cmd_bp,
    output wire [ 1:0] regs_cmd_pull,
    output wire [ 1:0] regs_cmd_track,
    input  wire        loop_err_valid,
    input  wire [ 1:0] loop_err_code,
    input  wire [ 5:0] loop_err_chan,
    // coefficient port
    output wire        regs_cf_req,
    output wire        regs_cf_we,
    output wire [ 4:0] regs_cf_addr,
    output wire [31:0] regs_cf_wdata,
    input  wire        loop_cf_gnt,
    input  wire [31:0] loop_cf_rdata,
    // loop engine output
    input  wire        loop_out_valid,
    output wire        regs_out_ready,
    input  wire [ 1:0] loop_out_type,
    input  wire [ 5:0] loop_out_chan,
    input  wire [ 1:0] loop_out_row,
    input  wire [63:0] loop_out_data,
    // channel status
    output wire [ 5:0] regs_st_chan,
    input  wire [ 8:0] loop_st_data,
    // report and measurement RAM
    output wire        regs_ram_en,
    output wire        regs_ram_we,
    output wire [ 7:0] regs_ram_addr,
    output wire [63:0] regs_ram_wdata,
    input  wire [63:0] regs_ram_rdata
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Internal signals
  // ---------------------------------------------------------------------------
  // verilog_format: off
  wire                regs_access;
  wire                regs_write;
  wire                regs_sel_ctrl;
  wire                regs_sel_if_word;
  wire                regs_sel_tic_lo;
  wire                regs_sel_tic_hi;
  wire                regs_sel_period;
  wire                regs_sel_seq;
  wire                regs_sel_irq_status;
  wire                regs_sel_irq_enable;
  wire                regs_sel_cmd_err;
  wire                regs_sel_drop;
  wire                regs_sel_rpt_hi;
  wire                regs_sel_rpt_en_lo;
  wire                regs_sel_rpt_en_hi;
  wire                regs_sel_written_lo;
  wire                regs_sel_written_hi;
  wire                regs_sel_load;
  wire                regs_sel_smp_lo;
  wire                regs_sel_smp_hi;
  wire                regs_sel_carr;
  wire                regs_sel_code;
  wire                regs_sel_frac;
  wire                regs_sel_param;
  wire                regs_sel_cmd;
  wire                regs_sel_coef;
  wire                regs_sel_meas;
  wire [         4:0] regs_index;
  wire                regs_ram_read;
  wire                regs_ram_done;
  wire                regs_coef_ready;
  wire                regs_cmd_refuse;
  wire                regs_cmd_reject;
  wire                regs_period_bad;
  wire                regs_spacing_bad;
  wire [        31:0] regs_config_rdata;
  wire [        31:0] regs_cmd_rdata;
  wire [        31:0] regs_store_rdata;
  wire [        31:0] regs_coef_rdata;
  wire [         6:0] regs_fifo_count;
  wire                regs_rd_blank;
  wire [CHANNELS-1:0] regs_rpt_off;
  wire                regs_push;
  wire                regs_drop;
  wire                regs_out_set;
  wire                regs_state_change;
  wire [         2:0] regs_next_word  = paddr[4:2];
  wire [         8:0] regs_meas_addr  = paddr[10:2];
  wire [         5:0] loop_rpt_chan   = loop_out_data[GA_TRK_RPT_CHAN+:GA_TRK_CHAN_W];
  wire                loop_rpt_change = loop_out_data[GA_TRK_RPT_CHANGE];
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Local sizes and fields
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer DATA_W           = 32;
  localparam integer INDEX_W          = 5;
  localparam integer CMD_INDEX_W      = 3;
  localparam integer FIFO_CNT_W       = 7;
  localparam integer STATUS_COUNT_LSB = 8;
  localparam integer MEAS_STATE_LSB   = 16;

  localparam integer CHAN_LAST_N = CHANNELS - 1;

  localparam [GA_TRK_CHAN_W-1:0] CHAN_LAST = CHAN_LAST_N[GA_TRK_CHAN_W-1:0];
  localparam [GA_TRK_CHAN_W-1:0] CHAN_FULL = GA_TRK_CHANNELS[GA_TRK_CHAN_W-1:0];

  // Word index of each register in the low page and in the command page
  localparam [INDEX_W-1:0] I_ID         = GA_TRK_R_ID[6:2];
  localparam [INDEX_W-1:0] I_CTRL       = GA_TRK_R_CTRL[6:2];
  localparam [INDEX_W-1:0] I_STATUS     = GA_TRK_R_STATUS[6:2];
  localparam [INDEX_W-1:0] I_IF_WORD    = GA_TRK_R_IF_WORD[6:2];
  localparam [INDEX_W-1:0] I_TIC_LO     = GA_TRK_R_TIC_LO[6:2];
  localparam [INDEX_W-1:0] I_TIC_HI     = GA_TRK_R_TIC_HI[6:2];
  localparam [INDEX_W-1:0] I_TIC_PERIOD = GA_TRK_R_TIC_PERIOD[6:2];
  localparam [INDEX_W-1:0] I_SEQ        = GA_TRK_R_SEQ[6:2];
  localparam [INDEX_W-1:0] I_IRQ_STATUS = GA_TRK_R_IRQ_STATUS[6:2];
  localparam [INDEX_W-1:0] I_IRQ_ENABLE = GA_TRK_R_IRQ_ENABLE[6:2];
  localparam [INDEX_W-1:0] I_CMD_ERR    = GA_TRK_R_CMD_ERR[6:2];
  localparam [INDEX_W-1:0] I_DROP_COUNT = GA_TRK_R_DROP_COUNT[6:2];
  localparam [INDEX_W-1:0] I_RPT_LO     = GA_TRK_R_RPT_LO[6:2];
  localparam [INDEX_W-1:0] I_RPT_HI     = GA_TRK_R_RPT_HI[6:2];
  localparam [INDEX_W-1:0] I_RPT_EN_LO  = GA_TRK_R_RPT_EN_LO[6:2];
  localparam [INDEX_W-1:0] I_RPT_EN_HI  = GA_TRK_R_RPT_EN_HI[6:2];
  localparam [INDEX_W-1:0] I_WRITTEN_LO = GA_TRK_R_WRITTEN_LO[6:2];
  localparam [INDEX_W-1:0] I_WRITTEN_HI = GA_TRK_R_WRITTEN_HI[6:2];
  localparam [INDEX_W-1:0] I_LOAD       = GA_TRK_R_LOAD[6:2];

  localparam [CMD_INDEX_W-1:0] I_SMP_LO = GA_TRK_R_CMD_SMP_LO[4:2];
  localparam [CMD_INDEX_W-1:0] I_SMP_HI = GA_TRK_R_CMD_SMP_HI[4:2];
  localparam [CMD_INDEX_W-1:0] I_CARR   = GA_TRK_R_CMD_CARR[4:2];
  localparam [CMD_INDEX_W-1:0] I_CODE   = GA_TRK_R_CMD_CODE[4:2];
  localparam [CMD_INDEX_W-1:0] I_FRAC   = GA_TRK_R_CMD_FRAC[4:2];
  localparam [CMD_INDEX_W-1:0] I_PARAM  = GA_TRK_R_CMD_PARAM[4:2];
  localparam [CMD_INDEX_W-1:0] I_CMD    = GA_TRK_R_CMD[4:2];

  localparam integer PAD_W          = 64;
  localparam integer ERR_W          = 4;
  localparam integer ERR_REJECT     = 0;
  localparam integer ERR_CHAN_LSB   = 8;
  localparam integer DROP_W         = 16;
  localparam integer TIC_PERIOD_LSB = 11;
  localparam integer LOAD_UPD_LSB   = 16;

  localparam integer RPT_LO_W   = (CHANNELS < DATA_W) ? CHANNELS : DATA_W;
  localparam integer RPT_HI_LSB = (CHANNELS > DATA_W) ? DATA_W : 0;

  localparam [DROP_W-1:0]          DROP_MAX  = {DROP_W{1'b1}};
  localparam [GA_TRK_CYCLES_W-1:0] BLOCK_MAX = {GA_TRK_CYCLES_W{1'b1}};
  localparam [GA_TRK_UPD_W-1:0]    UPD_MAX   = {GA_TRK_UPD_W{1'b1}};

  localparam integer HI_W            = GA_TRK_COUNT_W - DATA_W;
  localparam integer CMD_CHAN_LSB    = 8;
  localparam integer PARAM_LEN_LSB   = 12;
  localparam integer PARAM_BP_LSB    = 16;
  localparam integer PARAM_PULL_LSB  = 24;
  localparam integer PARAM_TRACK_LSB = 28;

  localparam [GA_TRK_LEN_W-1:0] LEN_MAX = 3'd5;
  localparam [GA_TRK_BP_W-1:0]  BP_MAX  = 5'd19;

  localparam integer SPACING_LSB = 16;

  localparam [GA_TRK_SPACING_W-1:0] SPACING_MIN = 5'd2;
  localparam [GA_TRK_SPACING_W-1:0] SPACING_MAX = 5'd16;
  localparam [2:0]                  WORD_3      = 3'd3;

  // Bits of each coefficient word that hold a field, words 7 down to 0
  localparam [GA_TRK_COEF_W-1:0] COEF_MASK = {
    32'h0000_0000, 32'h0000_FFFF, 32'hFFFF_FF1F, 32'h3FFF_FFFF,
    32'h711F_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF
  };

  localparam integer PTR_W        = 7;
  localparam integer FIFO_INDEX_W = $clog2(FIFO_DEPTH);
  localparam integer SEQ_W        = 32;

  localparam [GA_TRK_ROW_W-1:0]  ROW_LAST  = 2'd3;
  localparam [2:0]               MEAS_W1   = 3'd1;
  localparam [GA_TRK_RAM_AW-1:0] MEAS_BASE = GA_TRK_MEAS_BASE[GA_TRK_RAM_AW-1:0];
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Ripple arithmetic
  // ---------------------------------------------------------------------------
  // The SEQ counter, the FIFO count and the fraction check use ripple carry,
  // which maps to fewer cells than the synthesized adders and comparators
  // and still fits the cycle.
  function [SEQ_W-2:0] increment;
    input [SEQ_W-2:0] value;
    reg carry;
    integer i;
    begin
      carry = 1'b1;
      for (i = 0; i < SEQ_W - 1; i = i + 1) begin
        increment[i] = value[i] ^ carry;
        carry = carry && value[i];
      end
    end
  endfunction

  function [PTR_W-1:0] difference;
    input [PTR_W-1:0] minuend;
    input [PTR_W-1:0] subtrahend;
    reg borrow;
    integer i;
    begin
      borrow = 1'b0;
      for (i = 0; i < PTR_W; i = i + 1) begin
        difference[i] = minuend[i] ^ subtrahend[i] ^ borrow;
        borrow = minuend[i] ? (subtrahend[i] && borrow) : (subtrahend[i] || borrow);
      end
    end
  endfunction

  reg                regs_rd_s1;
  reg                regs_rd_s2;
  reg                regs_rd_s3;
  reg                regs_rd_lo_q;
  reg                regs_rd_hi_q;
  reg                regs_rd_blank_q;
  reg [   PTR_W-1:0] regs_fifo_wr_q;
  reg [   PTR_W-1:0] regs_fifo_rd_q;
  reg [   SEQ_W-1:0] regs_seq_q;
  reg                regs_set_open_q;
  reg [CHANNELS-1:0] regs_written_q;

  function at_least;
    input [GA_TRK_WORD_W-1:0] value;
    input [GA_TRK_WORD_W-1:0] limit;
    integer i;
    begin
      at_least = 1'b1;
      for (i = 0; i < GA_TRK_WORD_W; i = i + 1) begin
        at_least = value[i] ? (!limit[i] || at_least) : (!limit[i] && at_least);
      end
    end
  endfunction

  reg regs_live_q;
  reg regs_page_low_q;
  reg regs_page_cmd_q;
  reg regs_sel_coef_q;
  reg regs_sel_sts_q;
  reg regs_sel_meas_q;
  reg [INDEX_W-1:0] regs_index_q;
  reg [GA_TRK_CHAN_W-1:0] regs_st_chan_q;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  // Five pages, each found from the top address bits alone. CHAN_STATUS and
  // MEAS keep their 48-channel size at every CHANNELS.
  //
  // The page and word index are registered in every cycle. APB holds paddr
  // from the setup phase to the end of the access, so in an access phase
  // the flops always hold the decode of its own address, and prdata is
  // timed from flops rather than from paddr.
  wire regs_aligned = (paddr[1:0] == 2'b00);
  wire [GA_TRK_CHAN_W-1:0] regs_sts_chan = paddr[7:2];
  wire [GA_TRK_CHAN_W-1:0] regs_meas_chan = paddr[10:5];
  wire [GA_TRK_CHAN_W-1:0] regs_st_chan_d = paddr[12] ? regs_meas_chan : regs_sts_chan;

  wire regs_page_low = regs_aligned && (paddr[13:7] == GA_TRK_R_ID[13:7]);
  wire regs_page_cmd = regs_aligned && (paddr[13:5] == GA_TRK_R_CMD_SMP_LO[13:5]);
  wire regs_hit_coef = regs_aligned && (paddr[13:7] == GA_TRK_R_COEF[13:7]);
  wire regs_hit_sts = regs_aligned && (paddr[13:8] == GA_TRK_R_CHAN_STS[13:8]) &&
                      (regs_sts_chan < CHAN_FULL);
  wire regs_hit_meas = regs_aligned && (paddr[13:11] == GA_TRK_R_MEAS[13:11]) &&
                       (regs_meas_chan < CHAN_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_live_q     <= 1'b0;
      regs_page_low_q <= 1'b0;
      regs_page_cmd_q <= 1'b0;
      regs_sel_coef_q <= 1'b0;
      regs_sel_sts_q  <= 1'b0;
      regs_sel_meas_q <= 1'b0;
      regs_index_q    <= {INDEX_W{1'b0}};
      regs_st_chan_q  <= {GA_TRK_CHAN_W{1'b0}};
    end else begin
      regs_live_q     <= 1'b1;
      regs_page_low_q <= regs_page_low;
      regs_page_cmd_q <= regs_page_cmd;
      regs_sel_coef_q <= regs_hit_coef;
      regs_sel_sts_q  <= regs_hit_sts;
      regs_sel_meas_q <= regs_hit_meas;
      regs_index_q    <= paddr[6:2];
      regs_st_chan_q  <= regs_st_chan_d;
    end
  end

  // Channels past CHANNELS read as zero in CHAN_STATUS and MEAS.
  wire regs_st_exists;

  generate
    if (CHANNELS < GA_TRK_CHANNELS) begin : g_part
      reg regs_st_exists_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_st_exists_q <= 1'b0;
        end else begin
          regs_st_exists_q <= (regs_st_chan_d <= CHAN_LAST);
        end
      end

      assign regs_st_exists = regs_st_exists_q;
    end else begin : g_full
      assign regs_st_exists = 1'b1;
    end
  endgenerate

  // Register selects
  wire [CMD_INDEX_W-1:0] regs_cmd_index = regs_index_q[CMD_INDEX_W-1:0];

  wire regs_sel_id = regs_page_low_q && (regs_index_q == I_ID);
  wire regs_sel_status = regs_page_low_q && (regs_index_q == I_STATUS);
  wire regs_sel_rpt_lo = regs_page_low_q && (regs_index_q == I_RPT_LO);

  assign regs_sel_ctrl       = regs_page_low_q && (regs_index_q == I_CTRL);
  assign regs_sel_if_word    = regs_page_low_q && (regs_index_q == I_IF_WORD);
  assign regs_sel_tic_lo     = regs_page_low_q && (regs_index_q == I_TIC_LO);
  assign regs_sel_tic_hi     = regs_page_low_q && (regs_index_q == I_TIC_HI);
  assign regs_sel_period     = regs_page_low_q && (regs_index_q == I_TIC_PERIOD);
  assign regs_sel_seq        = regs_page_low_q && (regs_index_q == I_SEQ);
  assign regs_sel_irq_status = regs_page_low_q && (regs_index_q == I_IRQ_STATUS);
  assign regs_sel_irq_enable = regs_page_low_q && (regs_index_q == I_IRQ_ENABLE);
  assign regs_sel_cmd_err    = regs_page_low_q && (regs_index_q == I_CMD_ERR);
  assign regs_sel_drop       = regs_page_low_q && (regs_index_q == I_DROP_COUNT);
  assign regs_sel_rpt_hi     = regs_page_low_q && (regs_index_q == I_RPT_HI);
  assign regs_sel_rpt_en_lo  = regs_page_low_q && (regs_index_q == I_RPT_EN_LO);
  assign regs_sel_rpt_en_hi  = regs_page_low_q && (regs_index_q == I_RPT_EN_HI);
  assign regs_sel_written_lo = regs_page_low_q && (regs_index_q == I_WRITTEN_LO);
  assign regs_sel_written_hi = regs_page_low_q && (regs_index_q == I_WRITTEN_HI);
  assign regs_sel_load       = regs_page_low_q && (regs_index_q == I_LOAD);
  assign regs_sel_smp_lo     = regs_page_cmd_q && (regs_cmd_index == I_SMP_LO);
  assign regs_sel_smp_hi     = regs_page_cmd_q && (regs_cmd_index == I_SMP_HI);
  assign regs_sel_carr       = regs_page_cmd_q && (regs_cmd_index == I_CARR);
  assign regs_sel_code       = regs_page_cmd_q && (regs_cmd_index == I_CODE);
  assign regs_sel_frac       = regs_page_cmd_q && (regs_cmd_index == I_FRAC);
  assign regs_sel_param      = regs_page_cmd_q && (regs_cmd_index == I_PARAM);
  assign regs_sel_cmd        = regs_page_cmd_q && (regs_cmd_index == I_CMD);
  assign regs_sel_coef       = regs_sel_coef_q;
  assign regs_sel_meas       = regs_sel_meas_q;
  assign regs_index          = regs_index_q;

  wire regs_mapped = (regs_page_low_q && (regs_index_q <= I_LOAD)) ||
                     (regs_page_cmd_q && (regs_cmd_index <= I_CMD)) || regs_sel_coef_q ||
                     regs_sel_sts_q || regs_sel_meas_q;

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  // A read of RPT_LO, RPT_HI or MEAS waits for the RAM word. A COEF access
  // waits while the coefficient buffer is busy. Every other access
  // completes in its first access cycle.
  wire regs_ready = regs_access && (!regs_ram_read || regs_ram_done) &&
                    (!regs_sel_coef_q || regs_coef_ready);
  wire regs_refused = (regs_sel_cmd && regs_cmd_refuse) ||
                      (regs_sel_period && regs_period_bad) ||
                      (regs_sel_coef_q && regs_spacing_bad);
  wire regs_error = !regs_mapped || (pwrite && regs_refused);

  assign regs_access = regs_live_q && psel && penable;
  assign regs_write = regs_ready && pwrite;
  assign regs_ram_read = regs_access && !pwrite &&
                         (regs_sel_rpt_lo || regs_sel_rpt_hi || regs_sel_meas_q);

  // ---------------------------------------------------------------------------
  // Read data merge
  // ---------------------------------------------------------------------------
  // Every group of registers gives zero unless one of its own is selected,
  // so the words are merged by OR.
  wire [GA_TRK_STATUS_W-1:0] regs_status = regs_st_exists ? loop_st_data : {GA_TRK_STATUS_W{1'b0}};
  wire [GA_TRK_STATE_W-1:0] regs_state = regs_status[GA_TRK_STS_STATE+:GA_TRK_STATE_W];

  wire [DATA_W-1:0] regs_status_word = {
    {(DATA_W - STATUS_COUNT_LSB - FIFO_CNT_W) {1'b0}},
    regs_fifo_count,
    5'd0,
    regs_cmd_valid,
    buf_halted,
    regs_enable
  };
  wire [DATA_W-1:0] regs_blank_word = {
    {(DATA_W - MEAS_STATE_LSB - GA_TRK_STATE_W) {1'b0}}, regs_state, {MEAS_STATE_LSB{1'b0}}
  };

  assign prdata = ({DATA_W{regs_sel_id}} & GA_TRK_ID) |
                  ({DATA_W{regs_sel_status}} & regs_status_word) |
                  ({DATA_W{regs_sel_sts_q}} &
                   {{(DATA_W - GA_TRK_STATUS_W) {1'b0}}, regs_status}) |
                  ({DATA_W{regs_rd_blank}} & regs_blank_word) |
                  regs_config_rdata | regs_cmd_rdata | regs_store_rdata | regs_coef_rdata;

  // ---------------------------------------------------------------------------
  // Bus outputs
  // ---------------------------------------------------------------------------
  assign pready = regs_ready;
  assign pslverr = regs_ready && regs_error;
  assign regs_st_chan = regs_st_chan_q;

  reg                       regs_period_bad_q;
  reg                       regs_enable_q;
  reg [  GA_TRK_WORD_W-1:0] regs_if_word_q;
  reg [         DATA_W-1:0] regs_tic_lo_q;
  reg [           HI_W-1:0] regs_tic_hi_q;
  reg [  GA_TRK_WORD_W-1:0] regs_tic_period_q;
  reg                       regs_tic_arm_q;
  reg [       CHANNELS-1:0] regs_rpt_off_q;
  reg [   GA_TRK_IRQ_W-1:0] regs_irq_enable_q;
  reg [   GA_TRK_IRQ_W-1:0] regs_irq_status_q;
  reg [          ERR_W-1:0] regs_err_q;
  reg [  GA_TRK_CHAN_W-1:0] regs_err_chan_q;
  reg [         DROP_W-1:0] regs_drop_q;
  reg [GA_TRK_CYCLES_W-1:0] regs_block_run_q;
  reg [GA_TRK_CYCLES_W-1:0] regs_block_max_q;
  reg [   GA_TRK_UPD_W-1:0] regs_upd_run_q;
  reg [   GA_TRK_UPD_W-1:0] regs_upd_max_q;
  reg                       regs_block_lag_q;
  reg                       regs_upd_lag_q;

  // ---------------------------------------------------------------------------
  // Bank configuration
  // ---------------------------------------------------------------------------
  // The TIC_PERIOD check is registered from the setup phase, in which APB
  // already drives pwdata.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_period_bad_q <= 1'b0;
    end else begin
      regs_period_bad_q <= (pwdata[DATA_W-1:TIC_PERIOD_LSB] == {(DATA_W - TIC_PERIOD_LSB) {1'b0}}) &&
                           (pwdata[TIC_PERIOD_LSB-1:0] != {TIC_PERIOD_LSB{1'b0}});
    end
  end

  assign regs_period_bad = regs_period_bad_q;

  // The report enables reset to ones, so they are kept inverted, which
  // saves an inverter per bit on flops that only reset to zero.
  wire [ PAD_W-1:0] regs_rpt_en_pad = {{(PAD_W - CHANNELS) {1'b0}}, ~regs_rpt_off_q};
  wire [DATA_W-1:0] regs_rpt_off_wr = ~pwdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_enable_q     <= 1'b0;
      regs_if_word_q    <= {GA_TRK_WORD_W{1'b0}};
      regs_tic_lo_q     <= {DATA_W{1'b0}};
      regs_tic_hi_q     <= {HI_W{1'b0}};
      regs_tic_period_q <= {GA_TRK_WORD_W{1'b0}};
      regs_tic_arm_q    <= 1'b0;
      regs_rpt_off_q    <= {CHANNELS{1'b0}};
      regs_irq_enable_q <= {GA_TRK_IRQ_W{1'b0}};
    end else begin
      regs_tic_arm_q <= regs_write && regs_sel_tic_hi && regs_enable_q;
      if (regs_write) begin
        if (regs_sel_ctrl) regs_enable_q <= pwdata[0];
        if (regs_sel_if_word) regs_if_word_q <= pwdata;
        if (regs_sel_tic_lo) regs_tic_lo_q <= pwdata;
        if (regs_sel_tic_hi) regs_tic_hi_q <= pwdata[HI_W-1:0];
        if (regs_sel_period && !regs_period_bad_q) regs_tic_period_q <= pwdata;
        if (regs_sel_rpt_en_lo) regs_rpt_off_q[RPT_LO_W-1:0] <= regs_rpt_off_wr[RPT_LO_W-1:0];
        if (regs_sel_rpt_en_hi && CHANNELS > DATA_W) begin
          regs_rpt_off_q[CHANNELS-1:RPT_HI_LSB] <= regs_rpt_off_wr[CHANNELS-RPT_HI_LSB-1:0];
        end
        if (regs_sel_irq_enable) regs_irq_enable_q <= pwdata[GA_TRK_IRQ_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt causes and command errors
  // ---------------------------------------------------------------------------
  wire regs_loop_err = loop_err_valid && (loop_err_code != GA_TRK_OP_NONE);

  wire [GA_TRK_IRQ_W-1:0] regs_irq_event;
  assign regs_irq_event[GA_TRK_IRQ_RPT]    = regs_push;
  assign regs_irq_event[GA_TRK_IRQ_SET]    = regs_out_set;
  assign regs_irq_event[GA_TRK_IRQ_STATE]  = regs_state_change;
  assign regs_irq_event[GA_TRK_IRQ_CMDERR] = regs_cmd_reject || regs_loop_err;
  assign regs_irq_event[GA_TRK_IRQ_OVF]    = regs_drop;
  assign regs_irq_event[GA_TRK_IRQ_OVR]    = buf_ovr;

  wire [GA_TRK_IRQ_W-1:0] regs_irq_clear = (regs_write && regs_sel_irq_status) ?
      pwdata[GA_TRK_IRQ_W-1:0] : {GA_TRK_IRQ_W{1'b0}};

  wire [ERR_W-1:0] regs_err_event = ({{(ERR_W - 1) {1'b0}}, regs_cmd_reject} << ERR_REJECT) |
                                    ({{(ERR_W - 1) {1'b0}}, regs_loop_err} << loop_err_code);
  wire [ERR_W-1:0] regs_err_clear = (regs_write && regs_sel_cmd_err) ? pwdata[ERR_W-1:0] :
                                                                       {ERR_W{1'b0}};

  // A loop error and a REJECT in one cycle leave the loop error's channel.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_status_q <= {GA_TRK_IRQ_W{1'b0}};
      regs_err_q        <= {ERR_W{1'b0}};
      regs_err_chan_q   <= {GA_TRK_CHAN_W{1'b0}};
    end else begin
      regs_irq_status_q <= (regs_irq_status_q & ~regs_irq_clear) | regs_irq_event;
      regs_err_q        <= (regs_err_q & ~regs_err_clear) | regs_err_event;
      if (regs_loop_err) regs_err_chan_q <= loop_err_chan;
      else if (regs_cmd_reject) regs_err_chan_q <= pwdata[CMD_CHAN_LSB+:GA_TRK_CHAN_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Drop count
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_drop_q <= {DROP_W{1'b0}};
    end else if (regs_write && regs_sel_drop) begin
      regs_drop_q <= {{(DROP_W - 1) {1'b0}}, regs_drop};
    end else if (regs_drop && (regs_drop_q != DROP_MAX)) begin
      regs_drop_q <= regs_drop_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Load
  // ---------------------------------------------------------------------------
  // A run is compared one cycle after it is counted, so a LOAD write clears
  // the worst case found in its own cycle. Each worst case keeps a flag for
  // run < worst. With the flag clear the worst case follows the run, and with
  // it set the run can only catch up by one per cycle, so an equality test
  // stands in for a magnitude compare. The flag clears one cycle after the
  // run reaches the worst case, where both hold the same value.
  wire regs_load_write = regs_write && regs_sel_load;
  wire [GA_TRK_CYCLES_W-1:0] regs_block_inc = regs_block_run_q + 1'b1;
  wire [GA_TRK_UPD_W-1:0] regs_upd_inc = regs_upd_run_q + 1'b1;
  wire regs_block_meet = corr_busy && (regs_block_run_q == regs_block_max_q);
  wire regs_upd_meet = loop_busy && (regs_upd_run_q == regs_upd_max_q);
  wire regs_block_zero = (regs_block_run_q == {GA_TRK_CYCLES_W{1'b0}});
  wire regs_upd_zero = (regs_upd_run_q == {GA_TRK_UPD_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_block_run_q <= {GA_TRK_CYCLES_W{1'b0}};
      regs_block_max_q <= {GA_TRK_CYCLES_W{1'b0}};
      regs_block_lag_q <= 1'b0;
      regs_upd_run_q   <= {GA_TRK_UPD_W{1'b0}};
      regs_upd_max_q   <= {GA_TRK_UPD_W{1'b0}};
      regs_upd_lag_q   <= 1'b0;
    end else begin
      if (!corr_busy) regs_block_run_q <= {GA_TRK_CYCLES_W{1'b0}};
      else if (regs_block_run_q != BLOCK_MAX) regs_block_run_q <= regs_block_inc;
      if (!loop_busy) regs_upd_run_q <= {GA_TRK_UPD_W{1'b0}};
      else if (regs_upd_run_q != UPD_MAX) regs_upd_run_q <= regs_upd_inc;

      regs_block_lag_q <= !regs_load_write &&
                          (regs_block_lag_q ? !regs_block_meet : (!corr_busy && !regs_block_zero));
      regs_upd_lag_q <= !regs_load_write &&
                        (regs_upd_lag_q ? !regs_upd_meet : (!loop_busy && !regs_upd_zero));

      if (regs_load_write) begin
        regs_block_max_q <= {GA_TRK_CYCLES_W{1'b0}};
        regs_upd_max_q   <= {GA_TRK_UPD_W{1'b0}};
      end else begin
        if (!regs_block_lag_q) regs_block_max_q <= regs_block_run_q;
        if (!regs_upd_lag_q) regs_upd_max_q <= regs_upd_run_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data, configuration
  // ---------------------------------------------------------------------------
  wire [DATA_W-1:0] regs_err_word = {
    {(DATA_W - ERR_CHAN_LSB - GA_TRK_CHAN_W) {1'b0}},
    regs_err_chan_q,
    {(ERR_CHAN_LSB - ERR_W) {1'b0}},
    regs_err_q
  };
  wire [DATA_W-1:0] regs_load_word = {
    {(DATA_W - LOAD_UPD_LSB - GA_TRK_UPD_W) {1'b0}}, regs_upd_max_q, regs_block_max_q
  };

  assign regs_config_rdata =
      ({DATA_W{regs_sel_ctrl}} & {{(DATA_W - 1) {1'b0}}, regs_enable_q}) |
      ({DATA_W{regs_sel_if_word}} & regs_if_word_q) |
      ({DATA_W{regs_sel_tic_lo}} & regs_tic_lo_q) |
      ({DATA_W{regs_sel_tic_hi}} & {{(DATA_W - HI_W) {1'b0}}, regs_tic_hi_q}) |
      ({DATA_W{regs_sel_period}} & regs_tic_period_q) |
      ({DATA_W{regs_sel_irq_status}} & {{(DATA_W - GA_TRK_IRQ_W) {1'b0}}, regs_irq_status_q}) |
      ({DATA_W{regs_sel_irq_enable}} & {{(DATA_W - GA_TRK_IRQ_W) {1'b0}}, regs_irq_enable_q}) |
      ({DATA_W{regs_sel_cmd_err}} & regs_err_word) |
      ({DATA_W{regs_sel_drop}} & {{(DATA_W - DROP_W) {1'b0}}, regs_drop_q}) |
      ({DATA_W{regs_sel_rpt_en_lo}} & regs_rpt_en_pad[DATA_W-1:0]) |
      ({DATA_W{regs_sel_rpt_en_hi}} & regs_rpt_en_pad[PAD_W-1:DATA_W]) |
      ({DATA_W{regs_sel_load}} & regs_load_word);

  // ---------------------------------------------------------------------------
  // Configuration outputs
  // ---------------------------------------------------------------------------
  assign irq = |(regs_irq_status_q & regs_irq_enable_q);
  assign regs_enable = regs_enable_q;
  assign regs_tic = {regs_tic_hi_q, regs_tic_lo_q};
  assign regs_tic_period = regs_tic_period_q;
  assign regs_tic_arm = regs_tic_arm_q;
  assign regs_if_word = regs_if_word_q;
  assign regs_rpt_off = regs_rpt_off_q;

  reg [GA_TRK_COUNT_W-1:0] regs_stage_sample_q;
  reg [ GA_TRK_WORD_W-1:0] regs_stage_carr_q;
  reg [ GA_TRK_WORD_W-1:0] regs_stage_code_q;
  reg [ GA_TRK_WORD_W-1:0] regs_stage_frac_q;
  reg [    GA_TRK_G_W-1:0] regs_stage_g2_q;
  reg [  GA_TRK_LEN_W-1:0] regs_stage_len_q;
  reg [   GA_TRK_BP_W-1:0] regs_stage_bp_q;
  reg [  GA_TRK_SET_W-1:0] regs_stage_pull_q;
  reg [  GA_TRK_SET_W-1:0] regs_stage_track_q;

  reg                      regs_op_bad_q;
  reg                      regs_op_start_q;
  reg                      regs_stage_bad_q;
  reg                      regs_start_bad_q;
  reg                      regs_cmd_valid_q;
  reg [   GA_TRK_OP_W-1:0] regs_cmd_op_q;
  reg [ GA_TRK_CHAN_W-1:0] regs_cmd_chan_q;
  reg [GA_TRK_COUNT_W-1:0] regs_cmd_sample_q;
  reg [ GA_TRK_WORD_W-1:0] regs_cmd_carr_q;
  reg [ GA_TRK_WORD_W-1:0] regs_cmd_code_q;
  reg [ GA_TRK_WORD_W-1:0] regs_cmd_frac_q;
  reg [    GA_TRK_G_W-1:0] regs_cmd_g2_q;
  reg [  GA_TRK_LEN_W-1:0] regs_cmd_len_q;
  reg [   GA_TRK_BP_W-1:0] regs_cmd_bp_q;
  reg [  GA_TRK_SET_W-1:0] regs_cmd_pull_q;
  reg [  GA_TRK_SET_W-1:0] regs_cmd_track_q;

  // ---------------------------------------------------------------------------
  // Staging registers
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_stage_sample_q <= {GA_TRK_COUNT_W{1'b0}};
      regs_stage_carr_q   <= {GA_TRK_WORD_W{1'b0}};
      regs_stage_code_q   <= GA_TRK_CODE_NOM;
      regs_stage_frac_q   <= {GA_TRK_WORD_W{1'b0}};
      regs_stage_g2_q     <= {GA_TRK_G_W{1'b0}};
      regs_stage_len_q    <= {GA_TRK_LEN_W{1'b0}};
      regs_stage_bp_q     <= {GA_TRK_BP_W{1'b0}};
      regs_stage_pull_q   <= {GA_TRK_SET_W{1'b0}};
      regs_stage_track_q  <= {GA_TRK_SET_W{1'b0}};
    end else if (regs_write) begin
      if (regs_sel_smp_lo) regs_stage_sample_q[DATA_W-1:0] <= pwdata;
      if (regs_sel_smp_hi) regs_stage_sample_q[GA_TRK_COUNT_W-1:DATA_W] <= pwdata[HI_W-1:0];
      if (regs_sel_carr) regs_stage_carr_q <= pwdata;
      if (regs_sel_code) regs_stage_code_q <= pwdata;
      if (regs_sel_frac) regs_stage_frac_q <= pwdata;
      if (regs_sel_param) begin
        regs_stage_g2_q    <= pwdata[GA_TRK_G_W-1:0];
        regs_stage_len_q   <= pwdata[PARAM_LEN_LSB+:GA_TRK_LEN_W];
        regs_stage_bp_q    <= pwdata[PARAM_BP_LSB+:GA_TRK_BP_W];
        regs_stage_pull_q  <= pwdata[PARAM_PULL_LSB+:GA_TRK_SET_W];
        regs_stage_track_q <= pwdata[PARAM_TRACK_LSB+:GA_TRK_SET_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks at the CMD write
  // ---------------------------------------------------------------------------
  // Every check is registered. The staged fields settle at least one cycle
  // before a CMD write, and APB drives pwdata from the setup phase on, so
  // each flag is current in the access cycle.
  wire [  GA_TRK_OP_W-1:0] regs_wr_op = pwdata[GA_TRK_OP_W-1:0];
  wire [GA_TRK_CHAN_W-1:0] regs_wr_chan = pwdata[CMD_CHAN_LSB+:GA_TRK_CHAN_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_op_bad_q    <= 1'b0;
      regs_op_start_q  <= 1'b0;
      regs_stage_bad_q <= 1'b0;
      regs_start_bad_q <= 1'b0;
    end else begin
      regs_op_bad_q <= (regs_wr_op == GA_TRK_OP_NONE) || (regs_wr_chan > CHAN_LAST);
      regs_op_start_q <= (regs_wr_op == GA_TRK_OP_START);
      regs_stage_bad_q <= (regs_stage_len_q > LEN_MAX) || (regs_stage_bp_q > BP_MAX);
      regs_start_bad_q <= (regs_stage_code_q < GA_TRK_CODE_MIN) ||
                          (regs_stage_code_q > GA_TRK_CODE_MAX) ||
                          at_least(
          regs_stage_frac_q, regs_stage_code_q
      );
    end
  end

  wire regs_cmd_write = regs_write && regs_sel_cmd;
  wire regs_cmd_issue = regs_cmd_write && !regs_cmd_refuse;

  assign regs_cmd_refuse = regs_cmd_valid_q || !regs_enable || buf_halted || regs_op_bad_q ||
                           regs_stage_bad_q || (regs_op_start_q && regs_start_bad_q);
  assign regs_cmd_reject = regs_cmd_write && regs_cmd_refuse;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // The issued command is copied out of the staging registers, so software
  // can stage the next one while the loop engine has not taken it yet. A
  // command is only valid while the bank is enabled, so clearing CTRL.ENABLE
  // alone drops it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cmd_valid_q <= 1'b0;
    end else if (regs_write && regs_sel_ctrl && !pwdata[0]) begin
      regs_cmd_valid_q <= 1'b0;
    end else if (regs_cmd_issue) begin
      regs_cmd_valid_q <= 1'b1;
    end else if (loop_cmd_ready) begin
      regs_cmd_valid_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cmd_op_q     <= {GA_TRK_OP_W{1'b0}};
      regs_cmd_chan_q   <= {GA_TRK_CHAN_W{1'b0}};
      regs_cmd_sample_q <= {GA_TRK_COUNT_W{1'b0}};
      regs_cmd_carr_q   <= {GA_TRK_WORD_W{1'b0}};
      regs_cmd_code_q   <= {GA_TRK_WORD_W{1'b0}};
      regs_cmd_frac_q   <= {GA_TRK_WORD_W{1'b0}};
      regs_cmd_g2_q     <= {GA_TRK_G_W{1'b0}};
      regs_cmd_len_q    <= {GA_TRK_LEN_W{1'b0}};
      regs_cmd_bp_q     <= {GA_TRK_BP_W{1'b0}};
      regs_cmd_pull_q   <= {GA_TRK_SET_W{1'b0}};
      regs_cmd_track_q  <= {GA_TRK_SET_W{1'b0}};
    end else if (regs_cmd_issue) begin
      regs_cmd_op_q     <= regs_wr_op;
      regs_cmd_chan_q   <= regs_wr_chan;
      regs_cmd_sample_q <= regs_stage_sample_q;
      regs_cmd_carr_q   <= regs_stage_carr_q;
      regs_cmd_code_q   <= regs_stage_code_q;
      regs_cmd_frac_q   <= regs_stage_frac_q;
      regs_cmd_g2_q     <= regs_stage_g2_q;
      regs_cmd_len_q    <= regs_stage_len_q;
      regs_cmd_bp_q     <= regs_stage_bp_q;
      regs_cmd_pull_q   <= regs_stage_pull_q;
      regs_cmd_track_q  <= regs_stage_track_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data, staging
  // ---------------------------------------------------------------------------
  wire [DATA_W-1:0] regs_param_word = {
    {(DATA_W - PARAM_TRACK_LSB - GA_TRK_SET_W) {1'b0}},
    regs_stage_track_q,
    {(PARAM_TRACK_LSB - PARAM_PULL_LSB - GA_TRK_SET_W) {1'b0}},
    regs_stage_pull_q,
    {(PARAM_PULL_LSB - PARAM_BP_LSB - GA_TRK_BP_W) {1'b0}},
    regs_stage_bp_q,
    {(PARAM_BP_LSB - PARAM_LEN_LSB - GA_TRK_LEN_W) {1'b0}},
    regs_stage_len_q,
    {(PARAM_LEN_LSB - GA_TRK_G_W) {1'b0}},
    regs_stage_g2_q
  };

  assign regs_cmd_rdata =
      ({DATA_W{regs_sel_smp_lo}} & regs_stage_sample_q[DATA_W-1:0]) |
      ({DATA_W{regs_sel_smp_hi}} &
       {{(DATA_W - HI_W) {1'b0}}, regs_stage_sample_q[GA_TRK_COUNT_W-1:DATA_W]}) |
      ({DATA_W{regs_sel_carr}} & regs_stage_carr_q) |
      ({DATA_W{regs_sel_code}} & regs_stage_code_q) |
      ({DATA_W{regs_sel_frac}} & regs_stage_frac_q) |
      ({DATA_W{regs_sel_param}} & regs_param_word);

  // ---------------------------------------------------------------------------
  // Command outputs
  // ---------------------------------------------------------------------------
  assign regs_cmd_valid = regs_cmd_valid_q;
  assign regs_cmd_op = regs_cmd_op_q;
  assign regs_cmd_chan = regs_cmd_chan_q;
  assign regs_cmd_sample = regs_cmd_sample_q;
  assign regs_cmd_carr = regs_cmd_carr_q;
  assign regs_cmd_code = regs_cmd_code_q;
  assign regs_cmd_frac = regs_cmd_frac_q;
  assign regs_cmd_g2 = regs_cmd_g2_q;
  assign regs_cmd_len = regs_cmd_len_q;
  assign regs_cmd_bp = regs_cmd_bp_q;
  assign regs_cmd_pull = regs_cmd_pull_q;
  assign regs_cmd_track = regs_cmd_track_q;

  reg                         regs_spacing_bad_q;
  reg                         regs_cf_valid_q;
  reg                         regs_cf_we_q;
  reg  [GA_TRK_CF_ADDR_W-1:0] regs_cf_addr_q;
  reg  [          DATA_W-1:0] regs_cf_data_q;
  reg                         regs_cf_ret_q;

  // ---------------------------------------------------------------------------
  // Coefficient write checks
  // ---------------------------------------------------------------------------
  wire [                 2:0] regs_coef_word = regs_index[2:0];
  wire [GA_TRK_SPACING_W-1:0] regs_spacing = pwdata[SPACING_LSB+:GA_TRK_SPACING_W];
  wire [          DATA_W-1:0] regs_coef_mask = COEF_MASK[regs_coef_word*DATA_W+:DATA_W];

  // The SPACING check is registered from the setup phase, in which APB
  // already drives paddr and pwdata.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_spacing_bad_q <= 1'b0;
    end else begin
      regs_spacing_bad_q <= (regs_next_word == WORD_3) &&
                            ((regs_spacing < SPACING_MIN) || (regs_spacing > SPACING_MAX));
    end
  end

  assign regs_spacing_bad = regs_spacing_bad_q;

  // ---------------------------------------------------------------------------
  // Coefficient buffer
  // ---------------------------------------------------------------------------
  // The sets are held by the loop engine. A COEF write is buffered and
  // completes at once unless the buffer is still full, and the loop engine
  // applies it between two of its entries. A read is sent once the buffer
  // is empty and completes in the cycle after its grant with the word.
  //
  // An access only completes into an empty buffer, so the request fields
  // follow the bus while the buffer is empty and hold once it is full.
  wire regs_coef_access = regs_access && regs_sel_coef;
  wire regs_coef_write = regs_write && regs_sel_coef && !regs_spacing_bad_q;
  wire regs_coef_read = regs_coef_access && !pwrite && !regs_cf_valid_q && !regs_cf_ret_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cf_valid_q <= 1'b0;
      regs_cf_we_q    <= 1'b0;
      regs_cf_addr_q  <= {GA_TRK_CF_ADDR_W{1'b0}};
      regs_cf_data_q  <= {DATA_W{1'b0}};
      regs_cf_ret_q   <= 1'b0;
    end else begin
      regs_cf_ret_q <= regs_cf_valid_q && loop_cf_gnt && !regs_cf_we_q;
      if (!regs_cf_valid_q) begin
        regs_cf_valid_q <= regs_coef_write || regs_coef_read;
        regs_cf_we_q    <= pwrite;
        regs_cf_addr_q  <= regs_index;
        regs_cf_data_q  <= pwdata & regs_coef_mask;
      end else if (loop_cf_gnt) begin
        regs_cf_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient outputs
  // ---------------------------------------------------------------------------
  assign regs_coef_ready = pwrite ? (!regs_cf_valid_q || regs_spacing_bad_q) : regs_cf_ret_q;
  assign regs_coef_rdata = {DATA_W{regs_sel_coef}} & loop_cf_rdata;
  assign regs_cf_req     = regs_cf_valid_q;
  assign regs_cf_we      = regs_cf_we_q;
  assign regs_cf_addr    = regs_cf_addr_q;
  assign regs_cf_wdata   = regs_cf_data_q;

  // ---------------------------------------------------------------------------
  // Loop engine output
  // ---------------------------------------------------------------------------
  // The port is held in the cycle that the APB read owns the RAM, so a read
  // sees the FIFO and the measurement rows as they are when it completes.
  wire regs_hold = regs_rd_s2;
  wire regs_out_take = loop_out_valid && !regs_hold;
  wire regs_out_rpt = regs_out_take && (loop_out_type == GA_TRK_O_REPORT);
  wire regs_out_meas = regs_out_take && (loop_out_type == GA_TRK_O_MEAS);

  assign regs_out_set = regs_out_take && (loop_out_type == GA_TRK_O_SET_DONE);

  // ---------------------------------------------------------------------------
  // Channel lookup
  // ---------------------------------------------------------------------------
  // The report enable of a report and the written bit of a MEAS read share
  // one channel lookup. The read owns it in its third cycle, in which the
  // port is held and no report can be taken.
  wire [GA_TRK_CHAN_W-1:0] regs_look_chan = regs_rd_s2 ? regs_meas_addr[8:3] : loop_rpt_chan;
  wire [2*PAD_W-1:0] regs_look_pairs;
  wire [1:0] regs_look_pair = regs_look_pairs[2*regs_look_chan+:2];
  wire regs_look_written = regs_look_pair[1];
  wire regs_look_off = regs_look_pair[0];

  genvar pair;
  generate
    for (pair = 0; pair < PAD_W; pair = pair + 1) begin : g_look
      if (pair < CHANNELS) begin : g_chan
        assign regs_look_pairs[2*pair+:2] = {regs_written_q[pair], regs_rpt_off[pair]};
      end else begin : g_none
        assign regs_look_pairs[2*pair+:2] = 2'b01;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Report FIFO
  // ---------------------------------------------------------------------------
  // Pointers count freely, and bit FIFO_INDEX_W tells a full FIFO from an empty
  // one. The count is their difference, which never exceeds FIFO_DEPTH.
  wire regs_fifo_same = (regs_fifo_wr_q[FIFO_INDEX_W-1:0] == regs_fifo_rd_q[FIFO_INDEX_W-1:0]);
  wire regs_fifo_wrap = (regs_fifo_wr_q[FIFO_INDEX_W] != regs_fifo_rd_q[FIFO_INDEX_W]);
  wire regs_fifo_full = regs_fifo_same && regs_fifo_wrap;
  wire regs_fifo_empty = regs_fifo_same && !regs_fifo_wrap;

  wire regs_rpt_keep = regs_out_rpt && (loop_rpt_change || !regs_look_off);

  assign regs_push = regs_rpt_keep && !regs_fifo_full;
  assign regs_drop = regs_rpt_keep && regs_fifo_full;
  wire regs_pop = regs_rd_s3 && regs_sel_rpt_hi && !regs_fifo_empty;
  assign regs_state_change = regs_out_rpt && loop_rpt_change;
  assign regs_fifo_count   = difference(regs_fifo_wr_q, regs_fifo_rd_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fifo_wr_q <= {PTR_W{1'b0}};
      regs_fifo_rd_q <= {PTR_W{1'b0}};
    end else begin
      if (regs_push) regs_fifo_wr_q <= regs_fifo_wr_q + 1'b1;
      if (regs_pop) regs_fifo_rd_q <= regs_fifo_rd_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence lock
  // ---------------------------------------------------------------------------
  // A set cut short by clearing CTRL.ENABLE leaves SEQ odd. The next set
  // then steps it by two at its first row and to the next even value at its
  // end, so no reader accepts words of the broken set.
  wire regs_set_first = regs_out_meas && !regs_set_open_q;
  wire regs_set_empty = regs_out_set && !regs_set_open_q;
  wire regs_seq_odd = regs_seq_q[0];

  // One incrementer serves both steps. A step by two keeps bit 0 and
  // carries into bit 1, and a step by one flips bit 0 and carries when it
  // was set.
  wire regs_seq_two = (regs_set_first && regs_seq_odd) || (regs_set_empty && !regs_seq_odd);
  wire regs_seq_one = (regs_set_first || regs_out_set) && !regs_seq_two;
  wire regs_seq_carry = regs_seq_two || (regs_seq_one && regs_seq_odd);
  wire [SEQ_W-2:0] regs_seq_inc = increment(regs_seq_q[SEQ_W-1:1]);

  // Written vector
  wire regs_row_last = regs_out_meas && (loop_out_row == ROW_LAST);
  wire regs_written_clear = regs_set_first || regs_set_empty;
  wire [CHANNELS-1:0] regs_written_set;

  genvar chan;
  generate
    for (chan = 0; chan < CHANNELS; chan = chan + 1) begin : g_written
      assign regs_written_set[chan] = regs_row_last && (loop_out_chan == chan);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_seq_q      <= {SEQ_W{1'b0}};
      regs_set_open_q <= 1'b0;
      regs_written_q  <= {CHANNELS{1'b0}};
    end else begin
      if (regs_seq_one) regs_seq_q[0] <= !regs_seq_odd;
      if (regs_seq_carry) regs_seq_q[SEQ_W-1:1] <= regs_seq_inc;
      regs_written_q <= (regs_written_clear ? {CHANNELS{1'b0}} : regs_written_q) | regs_written_set;
      if (!regs_enable || regs_out_set) regs_set_open_q <= 1'b0;
      else if (regs_out_meas) regs_set_open_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // APB read pipeline
  // ---------------------------------------------------------------------------
  // A read of RPT_LO, RPT_HI or MEAS takes the RAM port in its third access
  // cycle and completes in its fourth with the RAM output. The FIFO and the
  // written vector cannot change while the port is held, so the half of the
  // RAM word to return is chosen one cycle early and kept in flops.
  wire [2:0] regs_meas_word = regs_meas_addr[2:0];
  wire [PAD_W-1:0] regs_written_pad = {{(PAD_W - CHANNELS) {1'b0}}, regs_written_q};
  wire regs_meas_written = regs_look_written;

  wire regs_rd_start = regs_ram_read && !(regs_rd_s1 || regs_rd_s2 || regs_rd_s3);
  wire regs_rd_upper = regs_sel_meas ? regs_meas_word[0] : regs_sel_rpt_hi;
  wire regs_rd_valid = regs_sel_meas ? regs_meas_written : !regs_fifo_empty;
  wire regs_rd_state = regs_sel_meas && !regs_meas_written && (regs_meas_word == MEAS_W1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_rd_s1      <= 1'b0;
      regs_rd_s2      <= 1'b0;
      regs_rd_s3      <= 1'b0;
      regs_rd_lo_q    <= 1'b0;
      regs_rd_hi_q    <= 1'b0;
      regs_rd_blank_q <= 1'b0;
    end else begin
      regs_rd_s1      <= regs_rd_start;
      regs_rd_s2      <= regs_rd_s1;
      regs_rd_s3      <= regs_rd_s2;
      regs_rd_lo_q    <= regs_rd_s2 && regs_rd_valid && !regs_rd_upper;
      regs_rd_hi_q    <= regs_rd_s2 && regs_rd_valid && regs_rd_upper;
      regs_rd_blank_q <= regs_rd_s2 && regs_rd_state;
    end
  end

  assign regs_ram_done = regs_rd_s3;
  assign regs_rd_blank = regs_rd_blank_q;

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  // Measurement row r of channel c is at 64 + 4 c + r.
  wire [GA_TRK_RAM_AW-1:0] regs_meas_row = MEAS_BASE + {regs_meas_chan, regs_meas_word[2:1]};
  wire [GA_TRK_RAM_AW-1:0] regs_out_row = MEAS_BASE + {loop_out_chan, loop_out_row};
  wire [GA_TRK_RAM_AW-1:0] regs_rd_row = regs_sel_meas ? regs_meas_row :
                                         {2'b00, regs_fifo_rd_q[FIFO_INDEX_W-1:0]};
  wire regs_ram_write = regs_push || regs_out_meas;

  assign regs_ram_en = regs_rd_s2 || regs_ram_write;
  assign regs_ram_we = regs_ram_write;
  assign regs_ram_addr = regs_rd_s2 ? regs_rd_row :
                         regs_out_meas ? regs_out_row : {2'b00, regs_fifo_wr_q[FIFO_INDEX_W-1:0]};

  // ---------------------------------------------------------------------------
  // Read data, reports and measurements
  // ---------------------------------------------------------------------------
  assign regs_store_rdata = ({DATA_W{regs_sel_seq}} & regs_seq_q) |
                            ({DATA_W{regs_sel_written_lo}} & regs_written_pad[DATA_W-1:0]) |
                            ({DATA_W{regs_sel_written_hi}} & regs_written_pad[PAD_W-1:DATA_W]) |
                            ({DATA_W{regs_rd_lo_q}} & regs_ram_rdata[DATA_W-1:0]) |
                            ({DATA_W{regs_rd_hi_q}} & regs_ram_rdata[GA_TRK_RAM_DW-1:DATA_W]);

  assign regs_out_ready = !regs_hold;

  assign regs_ram_wdata = loop_out_data;

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  generate
    if ((CHANNELS < 1) || (CHANNELS > GA_TRK_CHANNELS)) begin : g_bad_size
      // Elaboration stops here for an unsupported size.
      ga_trk_regs_size_unsupported u_missing ();
    end
  endgenerate

endmodule
