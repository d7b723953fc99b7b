// =============================================================================
// ga_trk_regs_config.v : bank configuration, sticky registers and load
// =============================================================================

module ga_trk_regs_config #(
    parameter integer CHANNELS = 48
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [        31:0] pwdata,
    input  wire                regs_write,
    // register selects
    input  wire                regs_sel_ctrl,
    input  wire                regs_sel_if_word,
    input  wire                regs_sel_tic_lo,
    input  wire                regs_sel_tic_hi,
    input  wire                regs_sel_period,
    input  wire                regs_sel_irq_status,
    input  wire                regs_sel_irq_enable,
    input  wire                regs_sel_cmd_err,
    input  wire                regs_sel_drop,
    input  wire                regs_sel_rpt_en_lo,
    input  wire                regs_sel_rpt_en_hi,
    input  wire                regs_sel_load,
    output wire                regs_period_bad,
    output wire [        31:0] regs_config_rdata,
    // events
    input  wire                regs_push,
    input  wire                regs_drop,
    input  wire                regs_out_set,
    input  wire                regs_state_change,
    input  wire                regs_cmd_reject,
    input  wire                loop_err_valid,
    input  wire [         1:0] loop_err_code,
    input  wire [         5:0] loop_err_chan,
    input  wire                buf_ovr,
    input  wire                corr_busy,
    input  wire                loop_busy,
    // configuration
    output wire                regs_enable,
    output wire [        47:0] regs_tic,
    output wire [        31:0] regs_tic_period,
    output wire                regs_tic_arm,
    output wire [        31:0] regs_if_word,
    output wire [CHANNELS-1:0] regs_rpt_off,
    output wire                irq
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes and fields
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer DATA_W         = 32;
  localparam integer PAD_W          = 64;
  localparam integer FULL_W         = GA_TRK_CHANNELS;
  localparam integer HI_W           = GA_TRK_COUNT_W - DATA_W;
  localparam integer ERR_W          = 4;
  localparam integer ERR_REJECT     = 0;
  localparam integer ERR_CHAN_LSB   = 8;
  localparam integer DROP_W         = 16;
  localparam integer CMD_CHAN_LSB   = 8;
  localparam integer TIC_PERIOD_LSB = 11;
  localparam integer LOAD_UPD_LSB   = 16;

  localparam [DROP_W-1:0]          DROP_MAX  = {DROP_W{1'b1}};
  localparam [GA_TRK_CYCLES_W-1:0] BLOCK_MAX = {GA_TRK_CYCLES_W{1'b1}};
  localparam [GA_TRK_UPD_W-1:0]    UPD_MAX   = {GA_TRK_UPD_W{1'b1}};
  // verilog_format: on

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
  wire [FULL_W-1:0] regs_rpt_en_lo_wr = {regs_rpt_en_pad[FULL_W-1:DATA_W], pwdata};
  wire [FULL_W-1:0] regs_rpt_en_hi_wr = {pwdata[FULL_W-DATA_W-1:0], regs_rpt_en_pad[DATA_W-1:0]};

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
        if (regs_sel_rpt_en_lo) regs_rpt_off_q <= ~regs_rpt_en_lo_wr[CHANNELS-1:0];
        if (regs_sel_rpt_en_hi) regs_rpt_off_q <= ~regs_rpt_en_hi_wr[CHANNELS-1:0];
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
  // Read data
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
  // Outputs
  // ---------------------------------------------------------------------------
  assign irq = |(regs_irq_status_q & regs_irq_enable_q);
  assign regs_enable = regs_enable_q;
  assign regs_tic = {regs_tic_hi_q, regs_tic_lo_q};
  assign regs_tic_period = regs_tic_period_q;
  assign regs_tic_arm = regs_tic_arm_q;
  assign regs_if_word = regs_if_word_q;
  assign regs_rpt_off = regs_rpt_off_q;

endmodule
