// =============================================================================
// ga_trk_loop.v : tracking loop engine, states, commands and reports
// =============================================================================

module ga_trk_loop #(
    parameter integer CHANNELS = 48
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                regs_enable,
    input  wire [        31:0] regs_if_word,
    input  wire                buf_ovr,
    input  wire                corr_q_valid,
    output wire                loop_q_ready,
    input  wire [         2:0] corr_q_type,
    input  wire [         5:0] corr_q_chan,
    input  wire                corr_q_cfg,
    input  wire [        31:0] corr_q_epoch,
    input  wire [       169:0] corr_q_data,
    output wire [CHANNELS-1:0] loop_live,
    input  wire                corr_ctl_req,
    input  wire [         7:0] corr_ctl_addr,
    output wire                loop_ctl_gnt,
    output wire [        63:0] loop_ctl_rdata,
    input  wire                regs_cmd_valid,
    output wire                loop_cmd_ready,
    input  wire [         1:0] regs_cmd_op,
    input  wire [         5:0] regs_cmd_chan,
    input  wire [        47:0] regs_cmd_sample,
    input  wire [        31:0] regs_cmd_carr,
    input  wire [        31:0] regs_cmd_code,
    input  wire [        31:0] regs_cmd_frac,
    input  wire [         9:0] regs_cmd_g2,
    input  wire [         2:0] regs_cmd_len,
    input  wire [         4:0] regs_cmd_bp,
    input  wire [         1:0] regs_cmd_pull,
    input  wire [         1:0] regs_cmd_track,
    output wire                loop_err_valid,
    output wire [         1:0] loop_err_code,
    output wire [         5:0] loop_err_chan,
    output wire [         1:0] loop_coef_sel,
    input  wire [       255:0] regs_coef_data,
    output wire                loop_out_valid,
    input  wire                regs_out_ready,
    output wire [         1:0] loop_out_type,
    output wire [         5:0] loop_out_chan,
    output wire [         1:0] loop_out_row,
    output wire [        63:0] loop_out_data,
    input  wire [         5:0] regs_st_chan,
    output wire [         8:0] loop_st_data,
    output wire                loop_busy,
    output wire                loop_ctl_ram_en,
    output wire                loop_ctl_ram_we,
    output wire [         7:0] loop_ctl_ram_addr,
    output wire [        63:0] loop_ctl_ram_wdata,
    input  wire [        63:0] loop_ctl_ram_rdata,
    output wire                loop_st_ram_en,
    output wire                loop_st_ram_we,
    output wire [         7:0] loop_st_ram_addr,
    output wire [        63:0] loop_st_ram_wdata,
    input  wire [        63:0] loop_st_ram_rdata
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes and codes
  // ---------------------------------------------------------------------------
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_PTR_W = 2;
  localparam integer TYPE_W = GA_TRK_QTYPE_W;
  localparam integer CHAN_W = GA_TRK_CHAN_W;
  localparam integer DATA_W = GA_TRK_QDATA_W;
  localparam integer EPOCH_W = GA_TRK_EPOCH_W;
  localparam integer WORD_W = GA_TRK_WORD_W;
  localparam integer ACC_W = GA_TRK_ACC_W;
  localparam integer INTEG_W = GA_TRK_INTEG_W;
  localparam integer SUM_W = INTEG_W + 2;
  localparam integer TERM_W = 33;
  localparam integer LOCK_W = GA_TRK_LOCK_W;
  localparam integer ANGLE_W = GA_TRK_ANGLE_W;
  localparam integer CNT_W = 8;
  localparam integer STATE_W = GA_TRK_STATE_W;
  localparam integer REASON_W = GA_TRK_REASON_W;
  localparam integer SET_W = GA_TRK_SET_W;
  localparam integer ROW_W = GA_TRK_ROW_W;
  localparam integer DW = GA_TRK_RAM_DW;
  localparam integer AW = GA_TRK_RAM_AW;
  localparam integer SQ_W = 32;
  localparam integer AID_SUM_W = 55;
  localparam integer CODE_SUM_W = 36;
  localparam integer WSH_W = SUM_W - 16;
  localparam integer DIFF_W = LOCK_W + 2;
  localparam integer PROD_W = 46;

  // Spare bits of control row 1 that park the sets of an outstanding CONFIG
  localparam integer CR_PEND_PULL = 57;
  localparam integer CR_PEND_TRACK = 59;

  // Loop state row 2 fields above the code integrator
  localparam integer LS_FP_HI = 48;
  localparam integer LS_FD_HI = 52;
  localparam integer LS_PULL = 56;
  localparam integer LS_TRACK = 58;
  localparam integer LS_FIRST = 60;

  localparam [4:0] ENG_IDLE = 5'd0;
  localparam [4:0] ENG_CMD_AID = 5'd1;
  localparam [4:0] ENG_RMW_RD = 5'd2;
  localparam [4:0] ENG_RMW_CAP = 5'd3;
  localparam [4:0] ENG_INT_LOAD = 5'd4;
  localparam [4:0] ENG_INT_CALC = 5'd5;
  localparam [4:0] ENG_INT_SEL = 5'd6;
  localparam [4:0] ENG_INT_SPACE = 5'd7;
  localparam [4:0] ENG_WRITE = 5'd8;
  localparam [4:0] ENG_REPORT = 5'd9;
  localparam [4:0] ENG_SNAP = 5'd10;
  localparam [4:0] ENG_SET_DONE = 5'd11;
  localparam [4:0] ENG_OVR = 5'd12;

  localparam [1:0] KIND_INT = 2'd0;
  localparam [1:0] KIND_START = 2'd1;
  localparam [1:0] KIND_CMD = 2'd2;
  localparam [1:0] KIND_DONE = 2'd3;

  // MAC passes, in issue order
  localparam [3:0] P_K3 = 4'd0;
  localparam [3:0] P_F2 = 4'd1;
  localparam [3:0] P_K2 = 4'd2;
  localparam [3:0] P_F1 = 4'd3;
  localparam [3:0] P_K1 = 4'd4;
  localparam [3:0] P_D2 = 4'd5;
  localparam [3:0] P_D1 = 4'd6;
  localparam [3:0] P_PS = 4'd7;
  localparam [3:0] P_QS = 4'd8;
  localparam [3:0] P_AID_LO = 4'd9;
  localparam [3:0] P_AID_HI = 4'd10;
  localparam [3:0] P_COS_LO = 4'd11;
  localparam [3:0] P_COS_HI = 4'd12;
  localparam integer TERMS = 7;
  localparam integer PASSES = 13;
  localparam integer LAST_CHAN_I = CHANNELS - 1;
  localparam [CHAN_W-1:0] LAST_CHAN = LAST_CHAN_I[CHAN_W-1:0];

  // Calculation steps
  localparam integer C_DISC = 0;
  localparam integer C_CR = 1;
  localparam integer C_HCR = 2;
  localparam integer C_CF = 3;
  localparam integer C_HCF = 4;
  localparam integer C_V = 5;
  localparam integer C_DC = 6;
  localparam integer C_CD = 7;
  localparam integer C_HCD = 8;
  localparam integer C_W = 9;
  localparam integer C_AID = 10;
  localparam integer C_CSUM = 11;
  localparam integer C_CODE = 12;
  localparam integer C_DIFF = 13;
  localparam integer C_FILT = 14;
  localparam integer C_PWR = 15;
  localparam integer C_CPROD = 16;
  localparam integer C_PHASE = 17;
  localparam integer C_LOCK = 18;
  localparam integer C_INIT = 19;
  localparam integer CALC_STEPS = 20;

  localparam [WORD_W-1:0] AID_MUL = GA_TRK_AID_MUL;
  localparam signed [CODE_SUM_W-1:0] CODE_NOM = 36'sh0_1000_0000;
  localparam signed [CODE_SUM_W-1:0] CODE_MIN = 36'sh0_0F00_0000;
  localparam signed [CODE_SUM_W-1:0] CODE_MAX = 36'sh0_1100_0000;

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  function [INTEG_W-1:0] sat48;
    input [SUM_W-1:0] value;
    begin
      if (value[SUM_W-1:INTEG_W-1] == 3'b000 || value[SUM_W-1:INTEG_W-1] == 3'b111) begin
        sat48 = value[INTEG_W-1:0];
      end else if (value[SUM_W-1]) begin
        sat48 = {1'b1, {(INTEG_W - 1) {1'b0}}};
      end else begin
        sat48 = {1'b0, {(INTEG_W - 1) {1'b1}}};
      end
    end
  endfunction

  function [SUM_W-1:0] ext48;
    input [INTEG_W-1:0] value;
    begin
      ext48 = {{(SUM_W - INTEG_W) {value[INTEG_W-1]}}, value};
    end
  endfunction

  function [SUM_W-1:0] ext_term;
    input [TERM_W-1:0] value;
    begin
      ext_term = {{(SUM_W - TERM_W) {value[TERM_W-1]}}, value};
    end
  endfunction

  // The half-cycle fold is a flip of the sign bit when bits 15 and 14 differ.
  function [ANGLE_W-1:0] fold;
    input [ANGLE_W-1:0] angle;
    begin
      fold = (angle[15] ^ angle[14]) ? {~angle[15], angle[14:0]} : angle;
    end
  endfunction

  function [ACC_W-1:0] abs24;
    input [ACC_W-1:0] value;
    begin
      abs24 = value[ACC_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  function running;
    input [STATE_W-1:0] state;
    begin
      running = (state == GA_TRK_ST_PULL_IN) || (state == GA_TRK_ST_TRACK);
    end
  endfunction

  function stopped;
    input [STATE_W-1:0] state;
    begin
      stopped = (state == GA_TRK_ST_IDLE) || (state == GA_TRK_ST_LOST);
    end
  endfunction

  // Rounded gain term from a product that fits 32 bits, summed in 34 bits so
  // that the rounding constant of a large shift cannot wrap.
  function [TERM_W:0] gain_term;
    input [TERM_W:0] product;
    input [4:0] shift;
    reg signed [TERM_W:0] biased;
    reg signed [TERM_W:0] round;
    reg signed [TERM_W:0] shifted;
    begin
      round = (shift == 5'd0) ? {(TERM_W + 1) {1'b0}} : ({{TERM_W{1'b0}}, 1'b1} <<< (shift - 1'b1));
      biased = $signed(product) + round;
      shifted = biased >>> shift;
      gain_term = shifted;
    end
  endfunction

  wire                         bank_clear = ~regs_enable;

  // ---------------------------------------------------------------------------
  // Channel status
  // ---------------------------------------------------------------------------
  reg  [ STATE_W*CHANNELS-1:0] ch_state_q;
  reg  [REASON_W*CHANNELS-1:0] ch_reason_q;
  reg  [         CHANNELS-1:0] ch_outst_q;

  reg                          st_we;
  reg  [           CHAN_W-1:0] st_chan;
  reg  [          STATE_W-1:0] st_state;
  reg  [         REASON_W-1:0] st_reason;
  reg                          st_outst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_state_q  <= {(STATE_W * CHANNELS) {1'b0}};
      ch_reason_q <= {(REASON_W * CHANNELS) {1'b0}};
      ch_outst_q  <= {CHANNELS{1'b0}};
    end else if (bank_clear) begin
      ch_state_q  <= {(STATE_W * CHANNELS) {1'b0}};
      ch_reason_q <= {(REASON_W * CHANNELS) {1'b0}};
      ch_outst_q  <= {CHANNELS{1'b0}};
    end else if (st_we) begin
      ch_state_q[st_chan*STATE_W+:STATE_W]    <= st_state;
      ch_reason_q[st_chan*REASON_W+:REASON_W] <= st_reason;
      ch_outst_q[st_chan]                     <= st_outst;
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < CHANNELS; gc = gc + 1) begin : g_live
      assign loop_live[gc] = ~stopped(ch_state_q[gc*STATE_W+:STATE_W]);
    end
  endgenerate

  // Status read port for CHAN_STATUS
  wire                st_read_ok = (regs_st_chan <= LAST_CHAN);
  wire [ STATE_W-1:0] st_read_state = ch_state_q[regs_st_chan*STATE_W+:STATE_W];
  wire [REASON_W-1:0] st_read_reason = ch_reason_q[regs_st_chan*REASON_W+:REASON_W];

  assign loop_st_data = st_read_ok ?
      {ch_outst_q[regs_st_chan], 2'b00, st_read_reason, 1'b0, st_read_state} : 9'd0;

  // ---------------------------------------------------------------------------
  // Integration queue
  // ---------------------------------------------------------------------------
  reg  [        QUEUE_DEPTH-1:0] q_valid_q;
  reg  [        QUEUE_PTR_W-1:0] q_rd_ptr_q;
  reg  [        QUEUE_PTR_W-1:0] q_wr_ptr_q;
  reg  [ TYPE_W*QUEUE_DEPTH-1:0] q_type_q;
  reg  [ CHAN_W*QUEUE_DEPTH-1:0] q_chan_q;
  reg  [        QUEUE_DEPTH-1:0] q_cfg_q;
  reg  [EPOCH_W*QUEUE_DEPTH-1:0] q_epoch_q;
  reg  [ DATA_W*QUEUE_DEPTH-1:0] q_data_q;

  reg                            ovr_req_q;
  reg                            ovr_halt_q;
  reg                            q_pop;
  reg                            q_flush;

  // Entries offered after an overrun are taken and dropped until the bank is
  // cleared, so the correlator never stalls on a halted bank.
  wire                           q_full = &q_valid_q;
  wire                           q_discard = ovr_halt_q | bank_clear;
  wire                           q_push = corr_q_valid & ~q_full & ~q_discard;

  assign loop_q_ready = ~q_full | q_discard;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid_q  <= {QUEUE_DEPTH{1'b0}};
      q_rd_ptr_q <= {QUEUE_PTR_W{1'b0}};
      q_wr_ptr_q <= {QUEUE_PTR_W{1'b0}};
      q_type_q   <= {(TYPE_W * QUEUE_DEPTH) {1'b0}};
      q_chan_q   <= {(CHAN_W * QUEUE_DEPTH) {1'b0}};
    end else if (bank_clear || q_flush) begin
      q_valid_q  <= {QUEUE_DEPTH{1'b0}};
      q_rd_ptr_q <= {QUEUE_PTR_W{1'b0}};
      q_wr_ptr_q <= {QUEUE_PTR_W{1'b0}};
    end else begin
      if (q_push) begin
        q_valid_q[q_wr_ptr_q]               <= 1'b1;
        q_type_q[q_wr_ptr_q*TYPE_W+:TYPE_W] <= corr_q_type;
        q_chan_q[q_wr_ptr_q*CHAN_W+:CHAN_W] <= corr_q_chan;
        q_wr_ptr_q                          <= q_wr_ptr_q + 1'b1;
      end
      if (q_pop) begin
        q_valid_q[q_rd_ptr_q] <= 1'b0;
        q_rd_ptr_q            <= q_rd_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (q_push) begin
      q_cfg_q[q_wr_ptr_q]                    <= corr_q_cfg;
      q_epoch_q[q_wr_ptr_q*EPOCH_W+:EPOCH_W] <= corr_q_epoch;
      q_data_q[q_wr_ptr_q*DATA_W+:DATA_W]    <= corr_q_data;
    end
  end

  wire                head_valid = q_valid_q[q_rd_ptr_q];
  wire [  TYPE_W-1:0] head_type = q_type_q[q_rd_ptr_q*TYPE_W+:TYPE_W];
  wire [  CHAN_W-1:0] head_chan = q_chan_q[q_rd_ptr_q*CHAN_W+:CHAN_W];
  wire                head_cfg = q_cfg_q[q_rd_ptr_q];
  wire [ EPOCH_W-1:0] head_epoch = q_epoch_q[q_rd_ptr_q*EPOCH_W+:EPOCH_W];
  wire [  DATA_W-1:0] head_data = q_data_q[q_rd_ptr_q*DATA_W+:DATA_W];

  wire [   ACC_W-1:0] head_ie = head_data[GA_TRK_QD_IE+:ACC_W];
  wire [   ACC_W-1:0] head_qe = head_data[GA_TRK_QD_QE+:ACC_W];
  wire [   ACC_W-1:0] head_ip = head_data[GA_TRK_QD_IP+:ACC_W];
  wire [   ACC_W-1:0] head_qp = head_data[GA_TRK_QD_QP+:ACC_W];
  wire [   ACC_W-1:0] head_il = head_data[GA_TRK_QD_IL+:ACC_W];
  wire [   ACC_W-1:0] head_ql = head_data[GA_TRK_QD_QL+:ACC_W];

  // IP >>> 8 of a 24-bit sum always fits 16 bits, so sat16 never acts.
  wire [ ANGLE_W-1:0] head_ps = head_ip[ACC_W-1:8];
  wire [ ANGLE_W-1:0] head_qs = head_qp[ACC_W-1:8];

  // ---------------------------------------------------------------------------
  // Engine registers
  // ---------------------------------------------------------------------------
  reg  [         4:0] eng_state_q;
  reg  [         1:0] eng_kind_q;
  reg                 eng_entry_q;
  reg                 eng_cmd_q;
  reg  [  CHAN_W-1:0] eng_chan_q;
  reg                 eng_cfg_q;
  reg  [         4:0] eng_step_q;
  reg  [  CHAN_W-1:0] ovr_chan_q;
  reg  [   SET_W-1:0] eng_coef_sel_q;
  reg                 loop_busy_q;
  reg                 cordic_seen_q;
  reg                 div_seen_q;

  // Command fields
  reg  [         1:0] cmd_op_q;
  reg  [        47:0] cmd_sample_q;
  reg  [  WORD_W-1:0] cmd_carr_q;
  reg  [  WORD_W-1:0] cmd_code_q;
  reg  [  WORD_W-1:0] cmd_frac_q;
  reg  [         9:0] cmd_g2_q;
  reg  [         2:0] cmd_len_q;
  reg  [         4:0] cmd_bp_q;
  reg  [   SET_W-1:0] cmd_pull_q;
  reg  [   SET_W-1:0] cmd_track_q;

  // Next status of the channel under processing
  reg  [ STATE_W-1:0] nx_state_q;
  reg  [REASON_W-1:0] nx_reason_q;
  reg                 nx_outst_q;
  reg                 nx_prompt_q;

  // Loop state as read, and as written back
  reg  [ INTEG_W-1:0] cr_q;
  reg  [ INTEG_W-1:0] cf_q;
  reg  [ INTEG_W-1:0] cd_q;
  reg  [ ANGLE_W-1:0] theta_prev_q;
  reg  [   CNT_W-1:0] lock_q;
  reg  [   CNT_W-1:0] weak_q;
  reg  [  LOCK_W-1:0] fd_q;
  reg  [  LOCK_W-1:0] fp_q;
  reg  [   SET_W-1:0] pull_q;
  reg  [   SET_W-1:0] track_q;
  reg                 first_q;
  reg  [      DW-1:0] ctl1_q;

  reg  [ INTEG_W-1:0] cr_new_q;
  reg  [ INTEG_W-1:0] cf_new_q;
  reg  [ INTEG_W-1:0] cd_new_q;
  reg  [ ANGLE_W-1:0] theta_new_q;
  reg  [   CNT_W-1:0] lock_new_q;
  reg  [   CNT_W-1:0] weak_new_q;
  reg  [  LOCK_W-1:0] fd_new_q;
  reg  [  LOCK_W-1:0] fp_new_q;
  reg  [   SET_W-1:0] pull_new_q;
  reg  [   SET_W-1:0] track_new_q;
  reg                 first_new_q;
  reg  [  WORD_W-1:0] carr_new_q;
  reg  [  WORD_W-1:0] code_new_q;
  reg  [         4:0] spacing_q;

  // ---------------------------------------------------------------------------
  // Coefficient set fields
  // ---------------------------------------------------------------------------
  assign loop_coef_sel = eng_coef_sel_q;

  wire    [      15:0] coef_k1 = regs_coef_data[GA_TRK_CF_K1+:16];
  wire    [      15:0] coef_k2 = regs_coef_data[GA_TRK_CF_K2+:16];
  wire    [      15:0] coef_k3 = regs_coef_data[GA_TRK_CF_K3+:16];
  wire    [      15:0] coef_f1 = regs_coef_data[GA_TRK_CF_F1+:16];
  wire    [      15:0] coef_f2 = regs_coef_data[GA_TRK_CF_F2+:16];
  wire    [      15:0] coef_d1 = regs_coef_data[GA_TRK_CF_D1+:16];
  wire    [      15:0] coef_d2 = regs_coef_data[GA_TRK_CF_D2+:16];
  wire    [       4:0] coef_spacing = regs_coef_data[GA_TRK_CF_SPACING+:5];
  wire                 coef_fll_2q = regs_coef_data[GA_TRK_CF_FLL_2Q];
  wire    [       2:0] coef_lshift = regs_coef_data[GA_TRK_CF_LSHIFT+:3];
  wire    [       4:0] coef_s1 = regs_coef_data[GA_TRK_CF_S1+:5];
  wire    [       4:0] coef_s2 = regs_coef_data[GA_TRK_CF_S2+:5];
  wire    [       4:0] coef_s3 = regs_coef_data[GA_TRK_CF_S3+:5];
  wire    [       4:0] coef_sf1 = regs_coef_data[GA_TRK_CF_SF1+:5];
  wire    [       4:0] coef_sf2 = regs_coef_data[GA_TRK_CF_SF2+:5];
  wire    [       4:0] coef_sd1 = regs_coef_data[GA_TRK_CF_SD1+:5];
  wire    [       4:0] coef_sd2 = regs_coef_data[GA_TRK_CF_SD2+:5];
  wire    [       7:0] coef_cos_thr = regs_coef_data[GA_TRK_CF_COS_THR+:8];
  wire    [       7:0] coef_lock_n = regs_coef_data[GA_TRK_CF_LOCK_N+:8];
  wire    [       7:0] coef_lost_n = regs_coef_data[GA_TRK_CF_LOST_N+:8];
  wire    [      15:0] coef_pwr_thr = regs_coef_data[GA_TRK_CF_PWR_THR+:16];

  // ---------------------------------------------------------------------------
  // Control RAM port and interlock
  // ---------------------------------------------------------------------------
  // A channel is pending while the queue holds one of its INT, START_DONE,
  // STOP_DONE or LATE entries, which includes the entry under processing,
  // or while one of its commands is with the engine.
  wire    [CHAN_W-1:0] corr_chan = corr_ctl_addr[AW-1:2];
  reg                  corr_chan_pending;
  integer              qi;

  always @(*) begin
    corr_chan_pending = eng_cmd_q && (eng_chan_q == corr_chan);
    for (qi = 0; qi < QUEUE_DEPTH; qi = qi + 1) begin
      if (q_valid_q[qi] && (q_type_q[qi*TYPE_W+:TYPE_W] <= GA_TRK_Q_LATE) &&
          (q_chan_q[qi*CHAN_W+:CHAN_W] == corr_chan)) begin
        corr_chan_pending = 1'b1;
      end
    end
  end

  wire             corr_win = corr_ctl_req & ~corr_chan_pending;

  reg              eng_ctl_req;
  reg              eng_ctl_we;
  reg  [ROW_W-1:0] eng_ctl_row;
  reg  [   DW-1:0] eng_ctl_wdata;
  wire             eng_ctl_ack = eng_ctl_req & ~corr_win;

  assign loop_ctl_gnt       = corr_win;
  assign loop_ctl_rdata     = loop_ctl_ram_rdata;
  assign loop_ctl_ram_en    = corr_win | eng_ctl_req;
  assign loop_ctl_ram_we    = ~corr_win & eng_ctl_we;
  assign loop_ctl_ram_addr  = corr_win ? corr_ctl_addr : {eng_chan_q, eng_ctl_row};
  assign loop_ctl_ram_wdata = eng_ctl_wdata;

  // ---------------------------------------------------------------------------
  // Magnitudes, CORDIC and divider
  // ---------------------------------------------------------------------------
  reg  [ACC_W-1:0] mag_abs_ie_q;
  reg  [ACC_W-1:0] mag_abs_qe_q;
  reg  [ACC_W-1:0] mag_abs_il_q;
  reg  [ACC_W-1:0] mag_abs_ql_q;
  reg  [ACC_W+1:0] mag_sum_e_q;
  reg  [ACC_W+1:0] mag_sum_l_q;
  reg  [ACC_W-2:0] mag_e_q;
  reg  [ACC_W-2:0] mag_l_q;

  wire [ACC_W-1:0] mag_hi_e = (mag_abs_ie_q >= mag_abs_qe_q) ? mag_abs_ie_q : mag_abs_qe_q;
  wire [ACC_W-1:0] mag_lo_e = (mag_abs_ie_q >= mag_abs_qe_q) ? mag_abs_qe_q : mag_abs_ie_q;
  wire [ACC_W-1:0] mag_hi_l = (mag_abs_il_q >= mag_abs_ql_q) ? mag_abs_il_q : mag_abs_ql_q;
  wire [ACC_W-1:0] mag_lo_l = (mag_abs_il_q >= mag_abs_ql_q) ? mag_abs_ql_q : mag_abs_il_q;
  wire [ACC_W+1:0] mag_sum_e = {mag_hi_e, 1'b0} + {1'b0, mag_lo_e};
  wire [ACC_W+1:0] mag_sum_l = {mag_hi_l, 1'b0} + {1'b0, mag_lo_l};
  wire [ACC_W+5:0] mag_prod_e = {mag_sum_e_q, 4'b0000} - {4'b0000, mag_sum_e_q};
  wire [ACC_W+5:0] mag_prod_l = {mag_sum_l_q, 4'b0000} - {4'b0000, mag_sum_l_q};

  always @(posedge clk) begin
    mag_abs_ie_q <= abs24(head_ie);
    mag_abs_qe_q <= abs24(head_qe);
    mag_abs_il_q <= abs24(head_il);
    mag_abs_ql_q <= abs24(head_ql);
    mag_sum_e_q  <= mag_sum_e;
    mag_sum_l_q  <= mag_sum_l;
    mag_e_q      <= mag_prod_e[6+:ACC_W-1];
    mag_l_q      <= mag_prod_l[6+:ACC_W-1];
  end

  wire [  ACC_W-1:0] dll_num = {1'b0, mag_e_q} - {1'b0, mag_l_q};
  wire [  ACC_W-1:0] dll_den = {1'b0, mag_e_q} + {1'b0, mag_l_q};

  wire               load_run = (eng_state_q == ENG_INT_LOAD);
  wire               cordic_start = load_run && (eng_step_q == 5'd0);
  wire               div_start = load_run && (eng_step_q == 5'd4);
  wire [ANGLE_W-1:0] cordic_theta;
  wire               cordic_done;
  wire [ANGLE_W-1:0] div_quot;
  wire               div_done;

  ga_trk_loop_cordic u_cordic (
      .clk         (clk),
      .rst_n       (rst_n),
      .cordic_clear(bank_clear),
      .cordic_start(cordic_start),
      .cordic_ip   (head_ip),
      .cordic_qp   (head_qp),
      .cordic_theta(cordic_theta),
      .cordic_done (cordic_done)
  );

  ga_trk_loop_div u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .div_clear(bank_clear),
      .div_start(div_start),
      .div_num  (dll_num),
      .div_den  (dll_den),
      .div_quot (div_quot),
      .div_done (div_done)
  );

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  reg  [CALC_STEPS-1:0] calc_done_q;
  reg  [    PASSES-1:0] term_valid_q;
  reg  [           3:0] mac_pass_q;
  reg  [           3:0] mac_last_q;
  reg  [   ANGLE_W-1:0] phi_q;
  reg  [   ANGLE_W-1:0] freq_q;
  reg  [   ANGLE_W-1:0] dll_q;
  reg  [    WORD_W-1:0] dc_q;

  reg                   mac_ready;
  reg  [          17:0] mac_a;
  reg  [          24:0] mac_b;

  wire                  calc_run = (eng_state_q == ENG_INT_CALC) || (eng_state_q == ENG_CMD_AID);

  always @(*) begin
    if (mac_pass_q <= P_QS) begin
      mac_ready = calc_done_q[C_DISC];
    end else if (mac_pass_q <= P_AID_HI) begin
      mac_ready = calc_done_q[C_DC];
    end else begin
      mac_ready = calc_done_q[C_FILT];
    end
  end

  always @(*) begin
    case (mac_pass_q)
      P_K3: begin
        mac_a = {2'b00, coef_k3};
        mac_b = {{9{phi_q[15]}}, phi_q};
      end
      P_F2: begin
        mac_a = {2'b00, coef_f2};
        mac_b = {{9{freq_q[15]}}, freq_q};
      end
      P_K2: begin
        mac_a = {2'b00, coef_k2};
        mac_b = {{9{phi_q[15]}}, phi_q};
      end
      P_F1: begin
        mac_a = {2'b00, coef_f1};
        mac_b = {{9{freq_q[15]}}, freq_q};
      end
      P_K1: begin
        mac_a = {2'b00, coef_k1};
        mac_b = {{9{phi_q[15]}}, phi_q};
      end
      P_D2: begin
        mac_a = {2'b00, coef_d2};
        mac_b = {{9{dll_q[15]}}, dll_q};
      end
      P_D1: begin
        mac_a = {2'b00, coef_d1};
        mac_b = {{9{dll_q[15]}}, dll_q};
      end
      P_PS: begin
        mac_a = {{2{head_ps[15]}}, head_ps};
        mac_b = {{9{head_ps[15]}}, head_ps};
      end
      P_QS: begin
        mac_a = {{2{head_qs[15]}}, head_qs};
        mac_b = {{9{head_qs[15]}}, head_qs};
      end
      P_AID_LO: begin
        mac_a = {1'b0, dc_q[16:0]};
        mac_b = AID_MUL[24:0];
      end
      P_AID_HI: begin
        mac_a = {{3{dc_q[31]}}, dc_q[31:17]};
        mac_b = AID_MUL[24:0];
      end
      P_COS_LO: begin
        mac_a = {10'd0, coef_cos_thr};
        mac_b = {1'b0, fp_new_q[23:0]};
      end
      default: begin
        mac_a = {10'd0, coef_cos_thr};
        mac_b = {{13{fp_new_q[35]}}, fp_new_q[35:24]};
      end
    endcase
  end

  wire        mac_go = calc_run && (mac_pass_q <= mac_last_q) && mac_ready;
  wire        mac_valid;
  wire [ 3:0] mac_tag;
  wire [42:0] mac_p;

  ga_trk_loop_mac u_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .mac_clear   (bank_clear),
      .mac_go_s0   (mac_go),
      .mac_tag_s0  (mac_pass_q),
      .mac_a_s0    (mac_a),
      .mac_b_s0    (mac_b),
      .mac_valid_s3(mac_valid),
      .mac_tag_s3  (mac_tag),
      .mac_p_s3    (mac_p)
  );

  // Products by pass
  reg [TERM_W*TERMS-1:0] term_q;
  reg [        SQ_W-1:0] sq_ps_q;
  reg [        SQ_W-1:0] sq_qs_q;
  reg [            39:0] aid_lo_q;
  reg [            36:0] aid_hi_q;
  reg [            32:0] cos_lo_q;
  reg [            20:0] cos_hi_q;
  reg [             4:0] term_shift;

  always @(*) begin
    case (mac_tag)
      P_K3:    term_shift = coef_s3;
      P_F2:    term_shift = coef_sf2;
      P_K2:    term_shift = coef_s2;
      P_F1:    term_shift = coef_sf1;
      P_K1:    term_shift = coef_s1;
      P_D2:    term_shift = coef_sd2;
      default: term_shift = coef_sd1;
    endcase
  end

  wire [TERM_W:0] term_round = gain_term(mac_p[TERM_W:0], term_shift);

  always @(posedge clk) begin
    if (mac_valid) begin
      if (mac_tag <= P_D1) begin
        term_q[mac_tag*TERM_W+:TERM_W] <= term_round[TERM_W-1:0];
      end
      if (mac_tag == P_PS) sq_ps_q <= mac_p[SQ_W-1:0];
      if (mac_tag == P_QS) sq_qs_q <= mac_p[SQ_W-1:0];
      if (mac_tag == P_AID_LO) aid_lo_q <= mac_p[39:0];
      if (mac_tag == P_AID_HI) aid_hi_q <= mac_p[36:0];
      if (mac_tag == P_COS_LO) cos_lo_q <= mac_p[32:0];
      if (mac_tag == P_COS_HI) cos_hi_q <= mac_p[20:0];
    end
  end

  wire [    TERM_W-1:0] term_k3 = term_q[P_K3*TERM_W+:TERM_W];
  wire [    TERM_W-1:0] term_f2 = term_q[P_F2*TERM_W+:TERM_W];
  wire [    TERM_W-1:0] term_k2 = term_q[P_K2*TERM_W+:TERM_W];
  wire [    TERM_W-1:0] term_f1 = term_q[P_F1*TERM_W+:TERM_W];
  wire [    TERM_W-1:0] term_k1 = term_q[P_K1*TERM_W+:TERM_W];
  wire [    TERM_W-1:0] term_d2 = term_q[P_D2*TERM_W+:TERM_W];
  wire [    TERM_W-1:0] term_d1 = term_q[P_D1*TERM_W+:TERM_W];

  // ---------------------------------------------------------------------------
  // Filter steps
  // ---------------------------------------------------------------------------
  // Each step fires once its inputs are ready and records itself in
  // calc_done_q, so the order follows the multiplier results.
  wire                  int_calc = (eng_state_q == ENG_INT_CALC);
  wire                  start_calc = (eng_state_q == ENG_CMD_AID);

  wire [CALC_STEPS-1:0] fire;
  wire [    PASSES-1:0] tv = term_valid_q;
  wire [CALC_STEPS-1:0] done = calc_done_q;

  assign fire[C_DISC] = int_calc & ~done[C_DISC];
  assign fire[C_CR] = int_calc & ~done[C_CR] & tv[P_K3] & tv[P_F2];
  assign fire[C_HCR] = int_calc & ~done[C_HCR] & done[C_CR];
  assign fire[C_CF] = int_calc & ~done[C_CF] & done[C_HCR] & tv[P_K2] & tv[P_F1];
  assign fire[C_HCF] = int_calc & ~done[C_HCF] & done[C_CF];
  assign fire[C_V] = int_calc & ~done[C_V] & done[C_HCF] & tv[P_K1];
  assign fire[C_DC] = ~done[C_DC] & ((int_calc & done[C_V]) | start_calc);
  assign fire[C_CD] = int_calc & ~done[C_CD] & tv[P_D2];
  assign fire[C_HCD] = int_calc & ~done[C_HCD] & done[C_CD];
  assign fire[C_W] = int_calc & ~done[C_W] & done[C_HCD] & tv[P_D1];
  assign fire[C_AID] = calc_run & ~done[C_AID] & tv[P_AID_LO] & tv[P_AID_HI];
  assign fire[C_CSUM] = int_calc & ~done[C_CSUM] & done[C_W] & done[C_AID];
  assign fire[C_CODE] = int_calc & ~done[C_CODE] & done[C_CSUM];
  assign fire[C_DIFF] = int_calc & ~done[C_DIFF] & tv[P_PS] & tv[P_QS];
  assign fire[C_FILT] = int_calc & ~done[C_FILT] & done[C_DIFF];
  assign fire[C_PWR] = int_calc & ~done[C_PWR] & done[C_FILT];
  assign fire[C_CPROD] = int_calc & ~done[C_CPROD] & tv[P_COS_LO] & tv[P_COS_HI];
  assign fire[C_PHASE] = int_calc & ~done[C_PHASE] & done[C_CPROD];
  assign fire[C_LOCK] = int_calc & ~done[C_LOCK] & done[C_PWR] & done[C_PHASE];
  assign fire[C_INIT] = start_calc & ~done[C_INIT] & done[C_AID];

  wire calc_int_done = done[C_CODE] & done[C_LOCK];
  wire calc_start_done = done[C_INIT];

  reg [INTEG_W-1:0] half_q;
  reg [INTEG_W-1:0] code_half_q;
  reg [WSH_W-1:0] wsh_q;
  reg [22:0] aid_q;
  reg [CODE_SUM_W-1:0] code_sum_q;
  reg [DIFF_W-1:0] fd_diff_q;
  reg [DIFF_W-1:0] fp_diff_q;
  reg [PROD_W-1:0] cos_prod_q;
  reg pwr_fail_q;
  reg phase_pass_q;

  // Discriminators
  wire [ANGLE_W-1:0] freq_raw = cordic_theta - theta_prev_q;
  wire [ANGLE_W-1:0] freq_disc = first_q ? {ANGLE_W{1'b0}} : (coef_fll_2q ? fold(
      freq_raw
  ) : freq_raw);

  // Carrier filter
  wire [SUM_W-1:0] cr_sum = ext48(cr_q) + ext_term(term_k3) + ext_term(term_f2);
  wire [SUM_W-1:0] cr_half_sum = ext48(cr_q) + ext48(cr_new_q);
  wire [SUM_W-1:0] cf_sum = ext48(cf_q) + ext48(half_q) + ext_term(term_k2) + ext_term(term_f1);
  wire [SUM_W-1:0] cf_half_sum = ext48(cf_q) + ext48(cf_new_q);
  wire [SUM_W-1:0] v_sum = ext48(half_q) + ext_term(term_k1);

  // Code filter
  wire [SUM_W-1:0] cd_sum = ext48(cd_q) + ext_term(term_d2);
  wire [SUM_W-1:0] cd_half_sum = ext48(cd_q) + ext48(cd_new_q);
  wire [SUM_W-1:0] w_sum = ext48(code_half_q) + ext_term(term_d1);
  wire [AID_SUM_W-1:0] aid_sum = {aid_hi_q[36], aid_hi_q, 17'd0} + {{(AID_SUM_W - 40) {1'b0}}, aid_lo_q};
  wire signed [CODE_SUM_W-1:0] code_sum = CODE_NOM +
      {{(CODE_SUM_W - 23) {aid_q[22]}}, aid_q} + {{(CODE_SUM_W - WSH_W) {wsh_q[WSH_W-1]}}, wsh_q};

  // Start values of the code integrator, (code word - 2^28 - a) << 16
  wire [INTEG_W-1:0] cd_start = ({16'd0, cmd_code_q} - {16'd0, GA_TRK_CODE_NOM} -
      {{(INTEG_W - 23) {aid_sum[AID_SUM_W-1]}}, aid_sum[AID_SUM_W-1:32]}) << 16;

  // Lock filters
  wire [DIFF_W-1:0] nbd_diff = {6'd0, sq_ps_q} - {6'd0, sq_qs_q} - {{2{fd_q[LOCK_W-1]}}, fd_q};
  wire [DIFF_W-1:0] nbp_diff = {6'd0, sq_ps_q} + {6'd0, sq_qs_q} - {{2{fp_q[LOCK_W-1]}}, fp_q};
  wire [DIFF_W-1:0] fd_step = $signed(fd_diff_q) >>> coef_lshift;
  wire [DIFF_W-1:0] fp_step = $signed(fp_diff_q) >>> coef_lshift;
  wire [PROD_W-1:0] cos_prod = {cos_hi_q[20], cos_hi_q, 24'd0} + {13'd0, cos_lo_q};
  wire [PROD_W-1:0] fd_scaled = {{2{fd_new_q[LOCK_W-1]}}, fd_new_q, 8'd0};

  // Lock counters and state, with the set in use before the update
  wire [STATE_W-1:0] cur_state = ch_state_q[eng_chan_q*STATE_W+:STATE_W];
  wire cur_track = (cur_state == GA_TRK_ST_TRACK);
  wire [CNT_W-1:0] weak_inc = (weak_q == 8'hFF) ? weak_q : weak_q + 1'b1;
  wire [CNT_W-1:0] lock_inc = (lock_q == 8'hFF) ? lock_q : lock_q + 1'b1;
  wire [CNT_W-1:0] weak_next = pwr_fail_q ? weak_inc : {CNT_W{1'b0}};
  wire lock_count = cur_track ? ~phase_pass_q : phase_pass_q;
  wire [CNT_W-1:0] lock_next = lock_count ? lock_inc : {CNT_W{1'b0}};
  wire go_lost = (coef_lost_n != 8'd0) && (weak_next >= coef_lost_n);
  wire go_flip = (lock_next >= coef_lock_n);

  always @(posedge clk) begin
    if (fire[C_DISC]) begin
      phi_q       <= fold(cordic_theta);
      freq_q      <= freq_disc;
      dll_q       <= div_quot;
      theta_new_q <= cordic_theta;
      first_new_q <= 1'b0;
    end
    if (fire[C_CR]) cr_new_q <= sat48(cr_sum);
    if (fire[C_HCR]) half_q <= cr_half_sum[INTEG_W:1];
    if (fire[C_CF]) cf_new_q <= sat48(cf_sum);
    if (fire[C_HCF]) half_q <= cf_half_sum[INTEG_W:1];
    if (fire[C_V]) carr_new_q <= v_sum[INTEG_W-1:16];
    if (fire[C_DC]) dc_q <= (int_calc ? carr_new_q : cmd_carr_q) - regs_if_word;
    if (fire[C_CD]) cd_new_q <= sat48(cd_sum);
    if (fire[C_HCD]) code_half_q <= cd_half_sum[INTEG_W:1];
    if (fire[C_W]) wsh_q <= w_sum[SUM_W-1:16];
    if (fire[C_AID]) aid_q <= aid_sum[AID_SUM_W-1:32];
    if (fire[C_CSUM]) code_sum_q <= code_sum;
    if (fire[C_CODE]) begin
      if ($signed(code_sum_q) < CODE_MIN) begin
        code_new_q <= GA_TRK_CODE_MIN;
      end else if ($signed(code_sum_q) > CODE_MAX) begin
        code_new_q <= GA_TRK_CODE_MAX;
      end else begin
        code_new_q <= code_sum_q[WORD_W-1:0];
      end
    end
    if (fire[C_DIFF]) begin
      fd_diff_q <= nbd_diff;
      fp_diff_q <= nbp_diff;
    end
    if (fire[C_FILT]) begin
      fd_new_q <= fd_q + fd_step[LOCK_W-1:0];
      fp_new_q <= fp_q + fp_step[LOCK_W-1:0];
    end
    if (fire[C_PWR]) pwr_fail_q <= ($signed(fp_new_q) < $signed({16'd0, coef_pwr_thr, 4'd0}));
    if (fire[C_CPROD]) cos_prod_q <= cos_prod;
    if (fire[C_PHASE]) phase_pass_q <= ($signed(fd_scaled) >= $signed(cos_prod_q));
    if (fire[C_LOCK]) begin
      weak_new_q <= weak_next;
      if (go_lost) begin
        lock_new_q <= lock_q;
      end else if (go_flip) begin
        lock_new_q <= {CNT_W{1'b0}};
      end else begin
        lock_new_q <= lock_next;
      end
    end
    if (fire[C_INIT]) begin
      cr_new_q    <= {INTEG_W{1'b0}};
      cf_new_q    <= {cmd_carr_q, 16'd0};
      cd_new_q    <= cd_start;
      theta_new_q <= {ANGLE_W{1'b0}};
      first_new_q <= 1'b1;
      lock_new_q  <= {CNT_W{1'b0}};
      weak_new_q  <= {CNT_W{1'b0}};
      fd_new_q    <= {LOCK_W{1'b0}};
      fp_new_q    <= {LOCK_W{1'b0}};
      pull_new_q  <= cmd_pull_q;
      track_new_q <= cmd_track_q;
    end
    if (fire[C_LOCK]) begin
      pull_new_q  <= eng_cfg_q ? ctl1_q[CR_PEND_PULL+:SET_W] : pull_q;
      track_new_q <= eng_cfg_q ? ctl1_q[CR_PEND_TRACK+:SET_W] : track_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop state RAM
  // ---------------------------------------------------------------------------
  reg  [ROW_W-1:0] ls_row_q;
  reg              ls_done_q;
  reg              ls_cap_q;
  reg  [ROW_W-1:0] ls_cap_row_q;
  reg              ctl_done_q;
  reg  [ROW_W-1:0] ctl_row_q;
  reg  [ROW_W-1:0] ctl_last_q;
  reg              ctl_cap_q;
  reg              ctl1_got_q;

  wire             ls_read = load_run && (eng_step_q < 5'd4);
  wire             ls_write = (eng_state_q == ENG_WRITE) && !ls_done_q;
  reg  [   DW-1:0] ls_wdata;

  always @(*) begin
    case (ls_row_q)
      2'd0: ls_wdata = {theta_new_q, cr_new_q};
      2'd1: ls_wdata = {weak_new_q, lock_new_q, cf_new_q};
      2'd2:
      ls_wdata = {
        3'd0,
        first_new_q,
        track_new_q,
        pull_new_q,
        fd_new_q[LOCK_W-1:32],
        fp_new_q[LOCK_W-1:32],
        cd_new_q
      };
      default: ls_wdata = {fd_new_q[31:0], fp_new_q[31:0]};
    endcase
  end

  assign loop_st_ram_en    = ls_read | ls_write;
  assign loop_st_ram_we    = ls_write;
  assign loop_st_ram_addr  = {eng_chan_q, ls_read ? eng_step_q[ROW_W-1:0] : ls_row_q};
  assign loop_st_ram_wdata = ls_wdata;

  always @(posedge clk) begin
    if (ls_cap_q) begin
      case (ls_cap_row_q)
        2'd0: begin
          cr_q         <= loop_st_ram_rdata[INTEG_W-1:0];
          theta_prev_q <= loop_st_ram_rdata[DW-1:INTEG_W];
        end
        2'd1: begin
          cf_q   <= loop_st_ram_rdata[INTEG_W-1:0];
          lock_q <= loop_st_ram_rdata[INTEG_W+:CNT_W];
          weak_q <= loop_st_ram_rdata[INTEG_W+CNT_W+:CNT_W];
        end
        2'd2: begin
          cd_q        <= loop_st_ram_rdata[INTEG_W-1:0];
          fp_q[35:32] <= loop_st_ram_rdata[LS_FP_HI+:4];
          fd_q[35:32] <= loop_st_ram_rdata[LS_FD_HI+:4];
          pull_q      <= loop_st_ram_rdata[LS_PULL+:SET_W];
          track_q     <= loop_st_ram_rdata[LS_TRACK+:SET_W];
          first_q     <= loop_st_ram_rdata[LS_FIRST];
        end
        default: begin
          fp_q[31:0] <= loop_st_ram_rdata[31:0];
          fd_q[31:0] <= loop_st_ram_rdata[63:32];
        end
      endcase
    end
    if (ctl_cap_q) begin
      ctl1_q <= loop_ctl_ram_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Control row writes
  // ---------------------------------------------------------------------------
  wire          cmd_config = (cmd_op_q == GA_TRK_OP_CONFIG);
  reg  [DW-1:0] ctl1_new;

  always @(*) begin
    ctl1_new = ctl1_q;
    case (eng_kind_q)
      KIND_START: begin
        ctl1_new = {DW{1'b0}};
        ctl1_new[GA_TRK_CR_FRAC+:WORD_W] = cmd_frac_q;
        ctl1_new[GA_TRK_CR_G2+:10] = cmd_g2_q;
        ctl1_new[GA_TRK_CR_LEN+:3] = cmd_len_q;
        ctl1_new[GA_TRK_CR_BP+:5] = cmd_bp_q;
        ctl1_new[GA_TRK_CR_SPACING+:5] = spacing_q;
        ctl1_new[GA_TRK_CR_OP+:2] = GA_TRK_OP_START;
      end
      KIND_CMD: begin
        ctl1_new[GA_TRK_CR_OP+:2] = cmd_op_q;
        if (cmd_config) begin
          ctl1_new[GA_TRK_CR_LEN+:3] = cmd_len_q;
          ctl1_new[GA_TRK_CR_BP+:5] = cmd_bp_q;
          ctl1_new[CR_PEND_PULL+:SET_W] = cmd_pull_q;
          ctl1_new[CR_PEND_TRACK+:SET_W] = cmd_track_q;
        end
      end
      KIND_DONE: begin
        ctl1_new[GA_TRK_CR_OP+:2] = GA_TRK_OP_NONE;
      end
      default: begin
        ctl1_new[GA_TRK_CR_SPACING+:5] = spacing_q;
        if (eng_cfg_q) begin
          ctl1_new[GA_TRK_CR_OP+:2] = GA_TRK_OP_NONE;
        end
      end
    endcase
  end

  always @(*) begin
    eng_ctl_req   = 1'b0;
    eng_ctl_we    = 1'b0;
    eng_ctl_row   = ctl_row_q;
    eng_ctl_wdata = {DW{1'b0}};
    if ((load_run && !ctl1_got_q && !ctl_cap_q) || (eng_state_q == ENG_RMW_RD)) begin
      eng_ctl_req = 1'b1;
      eng_ctl_row = 2'd1;
    end else if ((eng_state_q == ENG_WRITE) && !ctl_done_q) begin
      eng_ctl_req = 1'b1;
      eng_ctl_we  = 1'b1;
      case (ctl_row_q)
        2'd0: begin
          eng_ctl_wdata = (eng_kind_q == KIND_START) ? {cmd_code_q, cmd_carr_q} :
              {code_new_q, carr_new_q};
        end
        2'd1: eng_ctl_wdata = ctl1_new;
        default: begin
          eng_ctl_wdata = (eng_kind_q == KIND_DONE || eng_kind_q == KIND_INT) ? {DW{1'b0}} :
              {16'd0, cmd_sample_q};
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  reg               out_valid_q;
  reg  [       1:0] out_type_q;
  reg  [CHAN_W-1:0] out_chan_q;
  reg  [ ROW_W-1:0] out_row_q;
  reg  [    DW-1:0] out_data_q;
  reg               out_load;
  reg  [       1:0] out_type;
  reg  [CHAN_W-1:0] out_chan;
  reg  [ ROW_W-1:0] out_row;
  reg  [    DW-1:0] out_data;

  wire              out_free = ~out_valid_q | regs_out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_type_q  <= 2'd0;
      out_chan_q  <= {CHAN_W{1'b0}};
      out_row_q   <= {ROW_W{1'b0}};
      out_data_q  <= {DW{1'b0}};
    end else if (bank_clear) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
      out_type_q  <= out_type;
      out_chan_q  <= out_chan;
      out_row_q   <= out_row;
      out_data_q  <= out_data;
    end else if (regs_out_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign loop_out_valid = out_valid_q;
  assign loop_out_type  = out_type_q;
  assign loop_out_chan  = out_chan_q;
  assign loop_out_row   = out_row_q;
  assign loop_out_data  = out_data_q;

  // Report words
  wire [DW-1:0] report_word = {
    eng_chan_q,
    nx_reason_q,
    nx_state_q,
    nx_prompt_q,
    nx_state_q != cur_state,
    nx_prompt_q ? head_epoch[GA_TRK_RPT_EPOCH_W-1:0] : {GA_TRK_RPT_EPOCH_W{1'b0}},
    nx_prompt_q ? head_qs : 16'd0,
    nx_prompt_q ? head_ps : 16'd0
  };

  wire [DW-1:0] overrun_word = {
    ovr_chan_q, GA_TRK_RS_OVERRUN, GA_TRK_ST_LOST, 1'b0, 1'b1, {GA_TRK_RPT_EPOCH_W{1'b0}}, 32'd0
  };

  // Snapshot rows, words 0 to 7 of the measurement window in pairs
  reg [DW-1:0] snap_row;

  always @(*) begin
    case (eng_step_q[ROW_W-1:0])
      2'd0: begin
        snap_row = {13'd0, cur_state, 6'd0, head_data[GA_TRK_QD_CHIP+:10], head_epoch};
      end
      2'd1: snap_row = {head_data[GA_TRK_QD_CODE+:WORD_W], head_data[GA_TRK_QD_FRAC+:WORD_W]};
      2'd2: snap_row = {head_data[GA_TRK_QD_CYCLES+:WORD_W], head_data[GA_TRK_QD_PHASE+:WORD_W]};
      default: snap_row = {32'd0, head_data[GA_TRK_QD_CARR+:WORD_W]};
    endcase
  end

  // ---------------------------------------------------------------------------
  // Command check
  // ---------------------------------------------------------------------------
  wire [ STATE_W-1:0] cmd_ch_state = ch_state_q[regs_cmd_chan*STATE_W+:STATE_W];
  wire [REASON_W-1:0] cmd_ch_reason = ch_reason_q[regs_cmd_chan*REASON_W+:REASON_W];
  wire                cmd_ch_stopped = stopped(cmd_ch_state);
  wire                cmd_ch_running = running(cmd_ch_state);
  wire                cmd_ch_lost = (cmd_ch_state == GA_TRK_ST_LOST);
  wire                cmd_ch_outst = ch_outst_q[regs_cmd_chan];

  wire                eng_idle = (eng_state_q == ENG_IDLE);
  wire                cmd_take = regs_cmd_valid & eng_idle & ~ovr_req_q & ~bank_clear;

  assign loop_cmd_ready = (eng_idle & ~ovr_req_q) | bank_clear;

  reg              err_valid_q;
  reg [       1:0] err_code_q;
  reg [CHAN_W-1:0] err_chan_q;
  reg              err_set;
  reg [       1:0] err_code;
  reg [CHAN_W-1:0] err_chan;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_code_q  <= 2'd0;
      err_chan_q  <= {CHAN_W{1'b0}};
    end else begin
      err_valid_q <= err_set & ~bank_clear;
      if (err_set) begin
        err_code_q <= err_code;
        err_chan_q <= err_chan;
      end
    end
  end

  assign loop_err_valid = err_valid_q;
  assign loop_err_code  = err_code_q;
  assign loop_err_chan  = err_chan_q;

  // ---------------------------------------------------------------------------
  // Entry dispatch
  // ---------------------------------------------------------------------------
  wire [STATE_W-1:0] head_ch_state = ch_state_q[head_chan*STATE_W+:STATE_W];
  wire [REASON_W-1:0] head_ch_reason = ch_reason_q[head_chan*REASON_W+:REASON_W];
  wire head_ch_running = running(head_ch_state);
  wire head_ch_wait = (head_ch_state == GA_TRK_ST_WAIT);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  reg [4:0] eng_next;
  reg [1:0] kind_next;
  reg entry_next;
  reg cmd_next;
  reg [CHAN_W-1:0] chan_next;
  reg [STATE_W-1:0] nx_state;
  reg [REASON_W-1:0] nx_reason;
  reg nx_outst;
  reg nx_prompt;
  reg nx_load;
  reg [ROW_W-1:0] ctl_first;
  reg [ROW_W-1:0] ctl_last;
  reg ctl_skip;
  reg ls_skip;
  reg write_go;

  wire ctl_last_ack = eng_ctl_ack && eng_ctl_we && (ctl_row_q == ctl_last_q);
  wire write_end = (ls_done_q || (ls_write && ls_row_q == 2'd3)) && (ctl_done_q || ctl_last_ack);
  wire load_end = (eng_step_q >= 5'd5) && ctl1_got_q && cordic_seen_q && div_seen_q;
  wire [STATE_W-1:0] lock_state = go_lost ? GA_TRK_ST_LOST :
      (go_flip ? (cur_track ? GA_TRK_ST_PULL_IN : GA_TRK_ST_TRACK) : cur_state);

  always @(*) begin
    eng_next   = eng_state_q;
    kind_next  = eng_kind_q;
    entry_next = eng_entry_q;
    cmd_next   = eng_cmd_q;
    chan_next  = eng_chan_q;
    nx_state   = nx_state_q;
    nx_reason  = nx_reason_q;
    nx_outst   = nx_outst_q;
    nx_prompt  = nx_prompt_q;
    nx_load    = 1'b0;
    ctl_first  = 2'd0;
    ctl_last   = 2'd0;
    ctl_skip   = 1'b0;
    ls_skip    = 1'b1;
    write_go   = 1'b0;
    q_pop      = 1'b0;
    q_flush    = 1'b0;
    st_we      = 1'b0;
    st_chan    = eng_chan_q;
    st_state   = nx_state_q;
    st_reason  = nx_reason_q;
    st_outst   = nx_outst_q;
    out_load   = 1'b0;
    out_type   = GA_TRK_O_REPORT;
    out_chan   = eng_chan_q;
    out_row    = {ROW_W{1'b0}};
    out_data   = {DW{1'b0}};
    err_set    = 1'b0;
    err_code   = GA_TRK_ERR_STATE;
    err_chan   = regs_cmd_chan;

    case (eng_state_q)
      ENG_IDLE: begin
        if (ovr_req_q) begin
          q_flush  = 1'b1;
          eng_next = ENG_OVR;
        end else if (cmd_take) begin
          chan_next = regs_cmd_chan;
          st_chan   = regs_cmd_chan;
          if (cmd_ch_outst) begin
            err_set  = 1'b1;
            err_code = GA_TRK_ERR_OUTSTANDING;
          end else if (regs_cmd_op == GA_TRK_OP_START && !cmd_ch_stopped) begin
            err_set = 1'b1;
          end else if (regs_cmd_op == GA_TRK_OP_STOP && cmd_ch_stopped) begin
            st_we     = 1'b1;
            st_state  = GA_TRK_ST_IDLE;
            st_reason = GA_TRK_RS_NONE;
            st_outst  = 1'b0;
            if (cmd_ch_lost) begin
              st_we      = 1'b0;
              nx_load    = 1'b1;
              nx_state   = GA_TRK_ST_IDLE;
              nx_reason  = GA_TRK_RS_NONE;
              nx_outst   = 1'b0;
              nx_prompt  = 1'b0;
              entry_next = 1'b0;
              cmd_next   = 1'b1;
              eng_next   = ENG_REPORT;
            end
          end else if (regs_cmd_op == GA_TRK_OP_CONFIG && !cmd_ch_running) begin
            err_set = 1'b1;
          end else if (regs_cmd_op == GA_TRK_OP_START) begin
            st_we      = 1'b1;
            st_state   = GA_TRK_ST_WAIT;
            st_reason  = GA_TRK_RS_NONE;
            st_outst   = 1'b1;
            kind_next  = KIND_START;
            entry_next = 1'b0;
            cmd_next   = 1'b1;
            eng_next   = ENG_CMD_AID;
          end else if (regs_cmd_op != GA_TRK_OP_NONE) begin
            st_we      = 1'b1;
            st_state   = cmd_ch_state;
            st_reason  = cmd_ch_reason;
            st_outst   = 1'b1;
            kind_next  = KIND_CMD;
            entry_next = 1'b0;
            cmd_next   = 1'b1;
            eng_next   = ENG_RMW_RD;
          end
        end else if (head_valid) begin
          chan_next  = head_chan;
          entry_next = 1'b1;
          cmd_next   = 1'b0;
          nx_load    = 1'b1;
          nx_state   = head_ch_state;
          nx_reason  = head_ch_reason;
          nx_outst   = 1'b0;
          nx_prompt  = 1'b0;
          case (head_type)
            GA_TRK_Q_INT: begin
              if (head_ch_running) begin
                kind_next = KIND_INT;
                nx_prompt = 1'b1;
                eng_next  = ENG_INT_LOAD;
              end else begin
                q_pop = 1'b1;
              end
            end
            GA_TRK_Q_START_DONE: begin
              kind_next = KIND_DONE;
              nx_state  = GA_TRK_ST_PULL_IN;
              nx_reason = GA_TRK_RS_NONE;
              eng_next  = ENG_RMW_RD;
            end
            GA_TRK_Q_STOP_DONE: begin
              kind_next = KIND_DONE;
              nx_state  = GA_TRK_ST_IDLE;
              nx_reason = GA_TRK_RS_NONE;
              eng_next  = ENG_RMW_RD;
            end
            GA_TRK_Q_LATE: begin
              kind_next = KIND_DONE;
              err_set   = 1'b1;
              err_code  = GA_TRK_ERR_LATE;
              err_chan  = head_chan;
              if (head_ch_running) begin
                nx_state  = GA_TRK_ST_LOST;
                nx_reason = GA_TRK_RS_LATE;
              end else if (head_ch_wait) begin
                nx_state  = GA_TRK_ST_IDLE;
                nx_reason = GA_TRK_RS_LATE;
              end
              eng_next = ENG_RMW_RD;
            end
            GA_TRK_Q_SNAP: begin
              eng_next = ENG_SNAP;
            end
            GA_TRK_Q_SET_DONE: begin
              eng_next = ENG_SET_DONE;
            end
            default: begin
              q_pop = 1'b1;
            end
          endcase
        end
      end

      ENG_CMD_AID: begin
        if (calc_start_done) begin
          write_go  = 1'b1;
          ctl_first = 2'd0;
          ctl_last  = 2'd2;
          ls_skip   = 1'b0;
          eng_next  = ENG_WRITE;
        end
      end

      ENG_RMW_RD: begin
        if (eng_ctl_ack) begin
          eng_next = ENG_RMW_CAP;
        end
      end

      ENG_RMW_CAP: begin
        if (ctl_cap_q) begin
          write_go  = 1'b1;
          ctl_first = 2'd1;
          ctl_last  = 2'd2;
          eng_next  = ENG_WRITE;
        end
      end

      ENG_INT_LOAD: begin
        if (load_end) begin
          eng_next = ENG_INT_CALC;
        end
      end

      ENG_INT_CALC: begin
        if (calc_int_done) begin
          nx_load  = 1'b1;
          nx_state = lock_state;
          if (go_lost) begin
            nx_reason = GA_TRK_RS_WEAK;
            nx_outst  = 1'b0;
          end else begin
            nx_outst = eng_cfg_q ? 1'b0 : ch_outst_q[eng_chan_q];
          end
          eng_next = ENG_INT_SEL;
        end
      end

      ENG_INT_SEL: begin
        eng_next = ENG_INT_SPACE;
      end

      ENG_INT_SPACE: begin
        write_go  = 1'b1;
        ctl_first = 2'd0;
        ctl_last  = eng_cfg_q ? 2'd2 : 2'd1;
        ctl_skip  = (nx_state_q == GA_TRK_ST_LOST);
        ls_skip   = 1'b0;
        eng_next  = ENG_WRITE;
      end

      ENG_WRITE: begin
        if (write_end) begin
          if (eng_kind_q == KIND_START || eng_kind_q == KIND_CMD) begin
            cmd_next = 1'b0;
            eng_next = ENG_IDLE;
          end else begin
            eng_next = ENG_REPORT;
          end
        end
      end

      ENG_REPORT: begin
        if (out_free) begin
          out_load = 1'b1;
          out_data = report_word;
          st_we    = 1'b1;
          q_pop    = eng_entry_q;
          cmd_next = 1'b0;
          eng_next = ENG_IDLE;
        end
      end

      ENG_SNAP: begin
        if (out_free) begin
          out_load = 1'b1;
          out_type = GA_TRK_O_MEAS;
          out_row  = eng_step_q[ROW_W-1:0];
          out_data = snap_row;
          if (eng_step_q[ROW_W-1:0] == 2'd3) begin
            q_pop    = 1'b1;
            eng_next = ENG_IDLE;
          end
        end
      end

      ENG_SET_DONE: begin
        if (out_free) begin
          out_load = 1'b1;
          out_type = GA_TRK_O_SET_DONE;
          out_chan = {CHAN_W{1'b0}};
          q_pop    = 1'b1;
          eng_next = ENG_IDLE;
        end
      end

      ENG_OVR: begin
        st_chan   = ovr_chan_q;
        st_state  = GA_TRK_ST_LOST;
        st_reason = GA_TRK_RS_OVERRUN;
        st_outst  = 1'b0;
        if (!loop_live[ovr_chan_q] || out_free) begin
          if (loop_live[ovr_chan_q]) begin
            st_we    = 1'b1;
            out_load = 1'b1;
            out_chan = ovr_chan_q;
            out_data = overrun_word;
          end
          if (ovr_chan_q == LAST_CHAN) begin
            eng_next = ENG_IDLE;
          end
        end
      end

      default: begin
        eng_next = ENG_IDLE;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequencer registers
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q    <= ENG_IDLE;
      eng_kind_q     <= KIND_INT;
      eng_entry_q    <= 1'b0;
      eng_cmd_q      <= 1'b0;
      eng_chan_q     <= {CHAN_W{1'b0}};
      eng_cfg_q      <= 1'b0;
      eng_step_q     <= 5'd0;
      eng_coef_sel_q <= {SET_W{1'b0}};
      ovr_chan_q     <= {CHAN_W{1'b0}};
      ovr_req_q      <= 1'b0;
      ovr_halt_q     <= 1'b0;
      loop_busy_q    <= 1'b0;
      nx_state_q     <= GA_TRK_ST_IDLE;
      nx_reason_q    <= GA_TRK_RS_NONE;
      nx_outst_q     <= 1'b0;
      nx_prompt_q    <= 1'b0;
      calc_done_q    <= {CALC_STEPS{1'b0}};
      term_valid_q   <= {PASSES{1'b0}};
      mac_pass_q     <= 4'd0;
      mac_last_q     <= 4'd0;
      ls_row_q       <= {ROW_W{1'b0}};
      ls_done_q      <= 1'b1;
      ls_cap_q       <= 1'b0;
      ls_cap_row_q   <= {ROW_W{1'b0}};
      ctl_row_q      <= {ROW_W{1'b0}};
      ctl_last_q     <= {ROW_W{1'b0}};
      ctl_done_q     <= 1'b1;
      ctl_cap_q      <= 1'b0;
      ctl1_got_q     <= 1'b0;
      cordic_seen_q  <= 1'b0;
      div_seen_q     <= 1'b0;
    end else if (bank_clear) begin
      eng_state_q   <= ENG_IDLE;
      eng_entry_q   <= 1'b0;
      eng_cmd_q     <= 1'b0;
      eng_step_q    <= 5'd0;
      ovr_req_q     <= 1'b0;
      ovr_halt_q    <= 1'b0;
      loop_busy_q   <= 1'b0;
      calc_done_q   <= {CALC_STEPS{1'b0}};
      term_valid_q  <= {PASSES{1'b0}};
      mac_pass_q    <= 4'd0;
      mac_last_q    <= 4'd0;
      ls_done_q     <= 1'b1;
      ls_cap_q      <= 1'b0;
      ctl_done_q    <= 1'b1;
      ctl_cap_q     <= 1'b0;
      ctl1_got_q    <= 1'b0;
      cordic_seen_q <= 1'b0;
      div_seen_q    <= 1'b0;
    end else begin
      eng_state_q <= eng_next;
      eng_kind_q  <= kind_next;
      eng_entry_q <= entry_next;
      eng_cmd_q   <= cmd_next;
      eng_chan_q  <= chan_next;

      if (nx_load) begin
        nx_state_q  <= nx_state;
        nx_reason_q <= nx_reason;
        nx_outst_q  <= nx_outst;
        nx_prompt_q <= nx_prompt;
      end

      // Overrun request and halt
      if (buf_ovr) begin
        ovr_req_q  <= 1'b1;
        ovr_halt_q <= 1'b1;
      end else if (eng_idle && ovr_req_q) begin
        ovr_req_q <= 1'b0;
      end

      // Step counter, cleared on every state change
      if (eng_next != eng_state_q) begin
        eng_step_q <= 5'd0;
      end else if (eng_step_q != 5'd31 && !(eng_state_q == ENG_SNAP && !out_free)) begin
        eng_step_q <= eng_step_q + 1'b1;
      end

      if (eng_idle && ovr_req_q) begin
        ovr_chan_q <= {CHAN_W{1'b0}};
      end else if (eng_state_q == ENG_OVR && (!loop_live[ovr_chan_q] || out_free)) begin
        ovr_chan_q <= ovr_chan_q + 1'b1;
      end

      // Start of an update or a START
      if (eng_idle && eng_next == ENG_INT_LOAD) begin
        loop_busy_q   <= 1'b1;
        eng_cfg_q     <= head_cfg;
        calc_done_q   <= {CALC_STEPS{1'b0}};
        term_valid_q  <= {PASSES{1'b0}};
        mac_pass_q    <= P_K3;
        mac_last_q    <= P_COS_HI;
        ctl1_got_q    <= 1'b0;
        cordic_seen_q <= 1'b0;
        div_seen_q    <= 1'b0;
      end else if (eng_idle && eng_next == ENG_CMD_AID) begin
        eng_cfg_q      <= 1'b0;
        eng_coef_sel_q <= regs_cmd_pull;
        calc_done_q    <= {CALC_STEPS{1'b0}};
        term_valid_q   <= {PASSES{1'b0}};
        mac_pass_q     <= P_AID_LO;
        mac_last_q     <= P_AID_HI;
      end else begin
        calc_done_q <= calc_done_q | fire;
        if (mac_go) begin
          mac_pass_q <= mac_pass_q + 1'b1;
        end
        if (mac_valid) begin
          term_valid_q[mac_tag] <= 1'b1;
        end
      end

      // Loads of an update
      if (cordic_done) cordic_seen_q <= 1'b1;
      if (div_done) div_seen_q <= 1'b1;
      ls_cap_q     <= ls_read;
      ls_cap_row_q <= eng_step_q[ROW_W-1:0];
      ctl_cap_q    <= eng_ctl_ack && !eng_ctl_we;
      if (ctl_cap_q) ctl1_got_q <= 1'b1;
      if (ls_cap_q && ls_cap_row_q == 2'd2) begin
        eng_coef_sel_q <= (cur_state == GA_TRK_ST_TRACK) ?
            loop_st_ram_rdata[LS_TRACK+:SET_W] : loop_st_ram_rdata[LS_PULL+:SET_W];
      end

      // Set of the new state for the spacing
      if (eng_state_q == ENG_INT_SEL) begin
        eng_coef_sel_q <= (nx_state_q == GA_TRK_ST_TRACK) ? track_new_q : pull_new_q;
      end

      // Row writes
      if (write_go) begin
        ls_row_q   <= {ROW_W{1'b0}};
        ls_done_q  <= ls_skip;
        ctl_row_q  <= ctl_first;
        ctl_last_q <= ctl_last;
        ctl_done_q <= ctl_skip;
      end else begin
        if (ls_write) begin
          ls_row_q <= ls_row_q + 1'b1;
          if (ls_row_q == 2'd3) ls_done_q <= 1'b1;
        end
        if (eng_ctl_ack && eng_ctl_we) begin
          ctl_row_q <= ctl_row_q + 1'b1;
          if (ctl_row_q == ctl_last_q) ctl_done_q <= 1'b1;
        end
      end

      if (eng_state_q == ENG_WRITE && write_end && eng_kind_q == KIND_INT) begin
        loop_busy_q <= 1'b0;
      end
    end
  end

  // Spacing of the selected set, one cycle after the selection
  always @(posedge clk) begin
    if (eng_state_q == ENG_INT_SPACE || eng_state_q == ENG_CMD_AID) begin
      spacing_q <= coef_spacing;
    end
  end

  // Command fields
  always @(posedge clk) begin
    if (cmd_take) begin
      cmd_op_q     <= regs_cmd_op;
      cmd_sample_q <= regs_cmd_sample;
      cmd_carr_q   <= regs_cmd_carr;
      cmd_code_q   <= regs_cmd_code;
      cmd_frac_q   <= regs_cmd_frac;
      cmd_g2_q     <= regs_cmd_g2;
      cmd_len_q    <= regs_cmd_len;
      cmd_bp_q     <= regs_cmd_bp;
      cmd_pull_q   <= regs_cmd_pull;
      cmd_track_q  <= regs_cmd_track;
    end
  end

  assign loop_busy = loop_busy_q;

  // ---------------------------------------------------------------------------
  // Dropped bits
  // ---------------------------------------------------------------------------
  // Sign bits, shifted-out fractions and headroom that the formats drop.
  wire loop_unused = ^{
    mag_prod_e[ACC_W+5],
    mag_prod_e[5:0],
    mag_prod_l[ACC_W+5],
    mag_prod_l[5:0],
    cr_half_sum[SUM_W-1],
    cr_half_sum[0],
    cf_half_sum[SUM_W-1],
    cf_half_sum[0],
    cd_half_sum[SUM_W-1],
    cd_half_sum[0],
    v_sum[SUM_W-1:INTEG_W],
    v_sum[15:0],
    w_sum[15:0],
    fd_step[DIFF_W-1:LOCK_W],
    fp_step[DIFF_W-1:LOCK_W],
    mac_p[42:TERM_W+1],
    term_round[TERM_W]
  };

endmodule
