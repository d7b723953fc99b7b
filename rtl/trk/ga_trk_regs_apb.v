// =============================================================================
// ga_trk_regs_apb.v : tracking register decode, access phase and read data
// =============================================================================

module ga_trk_regs_apb #(
    parameter integer CHANNELS = 48
) (
    input  wire        clk,
    input  wire        rst_n,
    // APB3
    input  wire [13:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    // access
    output wire        regs_access,
    output wire        regs_write,
    // register selects
    output wire        regs_sel_ctrl,
    output wire        regs_sel_if_word,
    output wire        regs_sel_tic_lo,
    output wire        regs_sel_tic_hi,
    output wire        regs_sel_period,
    output wire        regs_sel_seq,
    output wire        regs_sel_irq_status,
    output wire        regs_sel_irq_enable,
    output wire        regs_sel_cmd_err,
    output wire        regs_sel_drop,
    output wire        regs_sel_rpt_hi,
    output wire        regs_sel_rpt_en_lo,
    output wire        regs_sel_rpt_en_hi,
    output wire        regs_sel_written_lo,
    output wire        regs_sel_written_hi,
    output wire        regs_sel_load,
    output wire        regs_sel_smp_lo,
    output wire        regs_sel_smp_hi,
    output wire        regs_sel_carr,
    output wire        regs_sel_code,
    output wire        regs_sel_frac,
    output wire        regs_sel_param,
    output wire        regs_sel_cmd,
    output wire        regs_sel_coef,
    output wire        regs_sel_meas,
    output wire [ 4:0] regs_index,
    // slow accesses and refusals
    output wire        regs_ram_read,
    input  wire        regs_ram_done,
    input  wire        regs_coef_ready,
    input  wire        regs_cmd_refuse,
    input  wire        regs_period_bad,
    input  wire        regs_spacing_bad,
    // read words
    input  wire [31:0] regs_config_rdata,
    input  wire [31:0] regs_cmd_rdata,
    input  wire [31:0] regs_store_rdata,
    input  wire [31:0] regs_coef_rdata,
    input  wire        regs_enable,
    input  wire        buf_halted,
    input  wire        regs_cmd_valid,
    input  wire [ 6:0] regs_fifo_count,
    input  wire        regs_rd_blank,
    // channel status
    output wire [ 5:0] regs_st_chan,
    input  wire [ 8:0] loop_st_data
);

  `include "ga_trk_defs.vh"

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

  localparam integer CHAN_LAST_N      = CHANNELS - 1;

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
  // verilog_format: on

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
  // Read data
  // ---------------------------------------------------------------------------
  // Every unit gives zero unless one of its own registers is selected, so
  // the words are merged by OR.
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
  // Outputs
  // ---------------------------------------------------------------------------
  assign pready = regs_ready;
  assign pslverr = regs_ready && regs_error;
  assign regs_st_chan = regs_st_chan_q;

endmodule
