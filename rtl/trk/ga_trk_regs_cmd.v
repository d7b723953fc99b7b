// =============================================================================
// ga_trk_regs_cmd.v : command staging, checks and issue
// =============================================================================

module ga_trk_regs_cmd #(
    parameter integer CHANNELS = 48
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] pwdata,
    input  wire        regs_write,
    // register selects
    input  wire        regs_sel_ctrl,
    input  wire        regs_sel_smp_lo,
    input  wire        regs_sel_smp_hi,
    input  wire        regs_sel_carr,
    input  wire        regs_sel_code,
    input  wire        regs_sel_frac,
    input  wire        regs_sel_param,
    input  wire        regs_sel_cmd,
    output wire        regs_cmd_refuse,
    output wire        regs_cmd_reject,
    output wire [31:0] regs_cmd_rdata,
    // bank state
    input  wire        regs_enable,
    input  wire        buf_halted,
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
    output wire [ 1:0] regs_cmd_track
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes and fields
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer DATA_W          = 32;
  localparam integer HI_W            = GA_TRK_COUNT_W - DATA_W;
  localparam integer CMD_CHAN_LSB    = 8;
  localparam integer PARAM_LEN_LSB   = 12;
  localparam integer PARAM_BP_LSB    = 16;
  localparam integer PARAM_PULL_LSB  = 24;
  localparam integer PARAM_TRACK_LSB = 28;
  localparam integer CHAN_LAST_N     = CHANNELS - 1;

  localparam [GA_TRK_CHAN_W-1:0] CHAN_LAST = CHAN_LAST_N[GA_TRK_CHAN_W-1:0];
  localparam [GA_TRK_LEN_W-1:0]  LEN_MAX   = 3'd5;
  localparam [GA_TRK_BP_W-1:0]   BP_MAX    = 5'd19;
  // verilog_format: on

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
                          (regs_stage_frac_q >= regs_stage_code_q);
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
  // Read data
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
  // Outputs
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

endmodule
