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
    input  wire                regs_cf_req,
    input  wire                regs_cf_we,
    input  wire [         4:0] regs_cf_addr,
    input  wire [        31:0] regs_cf_wdata,
    output wire                loop_cf_gnt,
    output wire [        31:0] loop_cf_rdata,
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
  localparam integer TYPE_W = GA_TRK_QTYPE_W;
  localparam integer CHAN_W = GA_TRK_CHAN_W;
  localparam integer DATA_W = GA_TRK_QDATA_W;
  localparam integer EPOCH_W = GA_TRK_EPOCH_W;
  localparam integer WORD_W = GA_TRK_WORD_W;
  localparam integer ACC_W = GA_TRK_ACC_W;
  localparam integer INTEG_W = GA_TRK_INTEG_W;
  localparam integer ALU_W = INTEG_W + 2;
  localparam integer LOCK_W = GA_TRK_LOCK_W;
  localparam integer ANGLE_W = GA_TRK_ANGLE_W;
  localparam integer CNT_W = 8;
  localparam integer STATE_W = GA_TRK_STATE_W;
  localparam integer REASON_W = GA_TRK_REASON_W;
  localparam integer SET_W = GA_TRK_SET_W;
  localparam integer ROW_W = GA_TRK_ROW_W;
  localparam integer DW = GA_TRK_RAM_DW;
  localparam integer AW = GA_TRK_RAM_AW;
  localparam integer MUL_W = 17;
  localparam integer PROD_W = 2 * MUL_W;
  localparam integer STEP_W = 7;
  localparam integer HI_W = LOCK_W - 32;

  // Spare bits of control row 1 that park the sets of an outstanding CONFIG
  localparam integer CR_PEND_PULL = 57;
  localparam integer CR_PEND_TRACK = 59;

  // Loop state rows: 0 {theta_prev, cr}, 1 {weak, lock, cf},
  // 2 {first, track, pull, fd[35:32], fp[35:32], cd}, 3 {fd[31:0], fp[31:0]}
  localparam integer LS_LOCK = 48;
  localparam integer LS_WEAK = 56;
  localparam integer LS_FP_HI = 48;
  localparam integer LS_FD_HI = 52;
  localparam integer LS_PULL = 56;
  localparam integer LS_TRACK = 58;
  localparam integer LS_FIRST = 60;

  localparam [3:0] ENG_IDLE = 4'd0;
  localparam [3:0] ENG_MICRO = 4'd1;
  localparam [3:0] ENG_INT_SEL = 4'd2;
  localparam [3:0] ENG_INT_SPACE = 4'd3;
  localparam [3:0] ENG_WRITE = 4'd4;
  localparam [3:0] ENG_REPORT = 4'd5;
  localparam [3:0] ENG_SNAP = 4'd6;
  localparam [3:0] ENG_SET_DONE = 4'd7;
  localparam [3:0] ENG_OVR = 4'd8;

  localparam [1:0] KIND_INT = 2'd0;
  localparam [1:0] KIND_START = 2'd1;
  localparam [1:0] KIND_CMD = 2'd2;
  localparam [1:0] KIND_DONE = 2'd3;

  localparam integer LAST_CHAN_I = CHANNELS - 1;
  localparam [CHAN_W-1:0] LAST_CHAN = LAST_CHAN_I[CHAN_W-1:0];

  // Multiplier passes
  localparam [3:0] PASS_K1 = 4'd0;
  localparam [3:0] PASS_K2 = 4'd1;
  localparam [3:0] PASS_K3 = 4'd2;
  localparam [3:0] PASS_F1 = 4'd3;
  localparam [3:0] PASS_F2 = 4'd4;
  localparam [3:0] PASS_D1 = 4'd5;
  localparam [3:0] PASS_D2 = 4'd6;
  localparam [3:0] PASS_PS = 4'd7;
  localparam [3:0] PASS_QS = 4'd8;
  localparam [3:0] PASS_COS_LO = 4'd9;
  localparam [3:0] PASS_COS_MID = 4'd10;
  localparam [3:0] PASS_COS_HI = 4'd11;
  localparam [3:0] PASS_AID_LL = 4'd12;
  localparam [3:0] PASS_AID_HL = 4'd13;
  localparam [3:0] PASS_AID_LH = 4'd14;
  localparam [3:0] PASS_AID_HH = 4'd15;

  // Aiding constant in 16-bit halves
  localparam [15:0] AID_LO = GA_TRK_AID_MUL[15:0];
  localparam [15:0] AID_HI = GA_TRK_AID_MUL[31:16];

  // ALU instruction fields
  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] OP_ADD = 2'd1;
  localparam [1:0] OP_SAT = 2'd2;

  localparam [1:0] L_ZERO = 2'd0;
  localparam [1:0] L_ACC = 2'd1;
  localparam [1:0] L_TMP = 2'd2;

  localparam [3:0] X_P = 4'd0;
  localparam [3:0] X_ACC = 4'd1;
  localparam [3:0] X_LS = 4'd2;
  localparam [3:0] X_FD = 4'd3;
  localparam [3:0] X_FP = 4'd4;
  localparam [3:0] X_FD8 = 4'd5;
  localparam [3:0] X_IFW = 4'd6;
  localparam [3:0] X_CARR = 4'd7;
  localparam [3:0] X_CODE = 4'd8;
  localparam [3:0] X_NOM = 4'd9;

  localparam [2:0] SH_0 = 3'd0;
  localparam [2:0] SH_1 = 3'd1;
  localparam [2:0] SH_16 = 3'd2;
  localparam [2:0] SH_LOCK = 3'd3;
  localparam [2:0] SH_GAIN = 3'd4;

  localparam D_ACC = 1'b0;
  localparam D_TMP = 1'b1;

  localparam integer UOP_W = 14;

  // Side effects of a step
  localparam [3:0] CAP_NONE = 4'd0;
  localparam [3:0] CAP_ROW2 = 4'd1;
  localparam [3:0] CAP_FILT = 4'd2;
  localparam [3:0] CAP_PHASE = 4'd3;
  localparam [3:0] CAP_CARR = 4'd5;
  localparam [3:0] CAP_CODE = 4'd6;
  localparam [3:0] CAP_SPACE = 4'd7;
  localparam [3:0] CAP_CORDIC = 4'd8;
  localparam [3:0] CAP_DIV = 4'd9;

  localparam signed [ALU_W-1:0] CODE_NOM = {{(ALU_W - WORD_W) {1'b0}}, GA_TRK_CODE_NOM};
  localparam signed [ALU_W-1:0] CODE_MIN = {{(ALU_W - WORD_W) {1'b0}}, GA_TRK_CODE_MIN};
  localparam signed [ALU_W-1:0] CODE_MAX = {{(ALU_W - WORD_W) {1'b0}}, GA_TRK_CODE_MAX};

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function [ALU_W-1:0] sat48;
    input [ALU_W-1:0] value;
    begin
      if (value[ALU_W-1:INTEG_W-1] == 3'b000 || value[ALU_W-1:INTEG_W-1] == 3'b111) begin
        sat48 = value;
      end else if (value[ALU_W-1]) begin
        sat48 = {{3{1'b1}}, {(INTEG_W - 1) {1'b0}}};
      end else begin
        sat48 = {{3{1'b0}}, {(INTEG_W - 1) {1'b1}}};
      end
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

  function [UOP_W-1:0] uop;
    input [1:0] op;
    input [1:0] lhs;
    input [3:0] src;
    input [2:0] shift;
    input negate;
    input round;
    input dst;
    begin
      uop = {op, lhs, src, shift, negate, round, dst};
    end
  endfunction

  wire bank_clear = ~regs_enable;

  // ---------------------------------------------------------------------------
  // Channel status
  // ---------------------------------------------------------------------------
  // Each channel's status sits in an 8-bit slot of ch_status, so a read by
  // channel index is a plain mux tree.
  localparam integer SLOT_W = 8;

  reg                        st_we;
  reg  [         CHAN_W-1:0] st_chan;
  reg  [        STATE_W-1:0] st_state;
  reg  [       REASON_W-1:0] st_reason;
  reg                        st_outst;
  wire [SLOT_W*CHANNELS-1:0] ch_status;

  genvar gc;
  generate
    for (gc = 0; gc < CHANNELS; gc = gc + 1) begin : g_chan
      reg [ STATE_W-1:0] state_q;
      reg [REASON_W-1:0] reason_q;
      reg                outst_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q  <= GA_TRK_ST_IDLE;
          reason_q <= GA_TRK_RS_NONE;
          outst_q  <= 1'b0;
        end else if (bank_clear) begin
          state_q  <= GA_TRK_ST_IDLE;
          reason_q <= GA_TRK_RS_NONE;
          outst_q  <= 1'b0;
        end else if (st_we && st_chan == gc) begin
          state_q  <= st_state;
          reason_q <= st_reason;
          outst_q  <= st_outst;
        end
      end

      assign ch_status[gc*SLOT_W+:SLOT_W] = {2'b00, outst_q, reason_q, state_q};
      assign loop_live[gc] = ~stopped(state_q);
    end
  endgenerate

  // Status read port for CHAN_STATUS
  wire              st_read_ok = (regs_st_chan <= LAST_CHAN);
  wire [SLOT_W-1:0] st_read = ch_status[regs_st_chan*SLOT_W+:SLOT_W];

  assign loop_st_data = st_read_ok ? {st_read[5], 2'b00, st_read[4:3], 1'b0, st_read[2:0]} : 9'd0;

  // ---------------------------------------------------------------------------
  // Integration queue
  // ---------------------------------------------------------------------------
  // One full entry. An INT leaves it at step 2 of its update, once the
  // CORDIC and the magnitudes have their inputs, and its prompts, epoch and
  // CONFIG flag move to the engine. The engine's copy is the second entry.
  reg  q_valid_q;
  reg  ovr_req_q;
  reg  ovr_halt_q;
  reg  q_pop;
  reg  q_flush;

  // Entries offered after an overrun are taken and dropped until the bank is
  // cleared, so the correlator never stalls on a halted bank.
  wire q_discard = ovr_halt_q | bank_clear;
  wire q_push = corr_q_valid & ~q_valid_q & ~q_discard;

  assign loop_q_ready = ~q_valid_q | q_discard;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid_q <= 1'b0;
    end else if (bank_clear || q_flush) begin
      q_valid_q <= 1'b0;
    end else if (q_push) begin
      q_valid_q <= 1'b1;
    end else if (q_pop) begin
      q_valid_q <= 1'b0;
    end
  end

  reg [ TYPE_W-1:0] head_type;
  reg [ CHAN_W-1:0] head_chan;
  reg               head_cfg;
  reg [EPOCH_W-1:0] head_epoch;
  reg [ DATA_W-1:0] head_data;

  always @(posedge clk) begin
    if (q_push) begin
      head_type  <= corr_q_type;
      head_chan  <= corr_q_chan;
      head_cfg   <= corr_q_cfg;
      head_epoch <= corr_q_epoch;
      head_data  <= corr_q_data;
    end
  end

  wire head_valid = q_valid_q;

  wire [ACC_W-1:0] head_ie = head_data[GA_TRK_QD_IE+:ACC_W];
  wire [ACC_W-1:0] head_qe = head_data[GA_TRK_QD_QE+:ACC_W];
  wire [ACC_W-1:0] head_ip = head_data[GA_TRK_QD_IP+:ACC_W];
  wire [ACC_W-1:0] head_qp = head_data[GA_TRK_QD_QP+:ACC_W];
  wire [ACC_W-1:0] head_il = head_data[GA_TRK_QD_IL+:ACC_W];
  wire [ACC_W-1:0] head_ql = head_data[GA_TRK_QD_QL+:ACC_W];

  // IP >>> 8 of a 24-bit sum always fits 16 bits, so sat16 never acts.
  wire [ANGLE_W-1:0] head_ps = head_ip[ACC_W-1:8];
  wire [ANGLE_W-1:0] head_qs = head_qp[ACC_W-1:8];

  // ---------------------------------------------------------------------------
  // Engine registers
  // ---------------------------------------------------------------------------
  reg [3:0] eng_state_q;
  reg [1:0] eng_kind_q;
  reg eng_entry_q;
  reg eng_cmd_q;
  reg [CHAN_W-1:0] eng_chan_q;
  reg eng_cfg_q;
  reg [STEP_W-1:0] eng_step_q;
  reg [CHAN_W-1:0] ovr_chan_q;
  reg [SET_W-1:0] eng_coef_sel_q;
  reg loop_busy_q;
  reg cordic_seen_q;
  reg div_seen_q;

  // Command fields, the START words go straight to the word registers
  reg [1:0] cmd_op_q;
  reg [47:0] cmd_sample_q;
  reg [WORD_W-1:0] cmd_frac_q;
  reg [9:0] cmd_g2_q;
  reg [2:0] cmd_len_q;
  reg [4:0] cmd_bp_q;
  reg [SET_W-1:0] cmd_pull_q;
  reg [SET_W-1:0] cmd_track_q;

  // Next status of the channel under processing
  reg [STATE_W-1:0] nx_state_q;
  reg [REASON_W-1:0] nx_reason_q;
  reg nx_outst_q;
  reg nx_prompt_q;

  // Update results and small loop state fields
  reg [WORD_W-1:0] carr_q;
  reg [WORD_W-1:0] code_q;
  reg [SET_W-1:0] pull_q;
  reg [SET_W-1:0] track_q;
  reg first_q;
  reg [HI_W-1:0] fd_hi_q;
  reg [HI_W-1:0] fp_hi_q;
  reg pwr_fail_q;
  reg phase_pass_q;
  reg lost_q;
  reg flip_q;
  reg [2*SET_W-1:0] pend_sets_q;
  reg [4:0] spacing_q;
  reg [ANGLE_W-1:0] int_ps_q;
  reg [ANGLE_W-1:0] int_qs_q;
  reg [GA_TRK_RPT_EPOCH_W-1:0] int_epoch_q;
  reg [ALU_W-1:0] acc_q;
  reg [LOCK_W-1:0] tmp_q;
  reg [DW-1:0] ls_q;
  reg ls_cap_q;
  reg ctl1_got_q;
  reg ctl_cap_q;

  // ---------------------------------------------------------------------------
  // Engine channel selection
  // ---------------------------------------------------------------------------
  wire eng_idle = (eng_state_q == ENG_IDLE);

  // An INT under update holds its channel from the correlator until the
  // report, long after it has left the queue.
  wire int_hold = (eng_kind_q == KIND_INT) && eng_entry_q &&
      ((eng_state_q == ENG_MICRO) || (eng_state_q == ENG_INT_SEL) ||
       (eng_state_q == ENG_INT_SPACE) || (eng_state_q == ENG_WRITE) ||
       (eng_state_q == ENG_REPORT));
  wire cmd_take = regs_cmd_valid & eng_idle & ~ovr_req_q & ~bank_clear;
  reg [CHAN_W-1:0] sel_chan;

  always @(*) begin
    if (eng_idle) begin
      sel_chan = cmd_take ? regs_cmd_chan : head_chan;
    end else if (eng_state_q == ENG_OVR) begin
      sel_chan = ovr_chan_q;
    end else begin
      sel_chan = eng_chan_q;
    end
  end

  wire [       SLOT_W-1:0] sel_status = ch_status[sel_chan*SLOT_W+:SLOT_W];
  wire [      STATE_W-1:0] sel_state = sel_status[2:0];
  wire [     REASON_W-1:0] sel_reason = sel_status[4:3];
  wire                     sel_outst = sel_status[5];
  wire                     sel_live = ~stopped(sel_state);
  wire                     sel_track = (sel_state == GA_TRK_ST_TRACK);

  // ---------------------------------------------------------------------------
  // Coefficient set fields
  // ---------------------------------------------------------------------------
  wire [GA_TRK_COEF_W-1:0] regs_coef_data;

  ga_trk_loop_coef u_coef (
      .clk          (clk),
      .rst_n        (rst_n),
      .coef_free    (eng_idle),
      .regs_cf_req  (regs_cf_req),
      .regs_cf_we   (regs_cf_we),
      .regs_cf_addr (regs_cf_addr),
      .regs_cf_wdata(regs_cf_wdata),
      .loop_cf_gnt  (loop_cf_gnt),
      .loop_cf_rdata(loop_cf_rdata),
      .coef_sel     (eng_coef_sel_q),
      .coef_data    (regs_coef_data)
  );

  wire [ 4:0] coef_spacing = regs_coef_data[GA_TRK_CF_SPACING+:5];
  wire        coef_fll_2q = regs_coef_data[GA_TRK_CF_FLL_2Q];
  wire [ 2:0] coef_lshift = regs_coef_data[GA_TRK_CF_LSHIFT+:3];
  wire [ 7:0] coef_cos_thr = regs_coef_data[GA_TRK_CF_COS_THR+:8];
  wire [ 7:0] coef_lock_n = regs_coef_data[GA_TRK_CF_LOCK_N+:8];
  wire [ 7:0] coef_lost_n = regs_coef_data[GA_TRK_CF_LOST_N+:8];
  wire [15:0] coef_pwr_thr = regs_coef_data[GA_TRK_CF_PWR_THR+:16];

  // Gain of the pass being issued and shift of the term being summed
  reg  [ 3:0] gain_pass;
  reg  [ 3:0] shift_pass;
  reg  [15:0] coef_gain;
  reg  [ 4:0] coef_shift;

  always @(*) begin
    case (gain_pass)
      PASS_K1: coef_gain = regs_coef_data[GA_TRK_CF_K1+:16];
      PASS_K2: coef_gain = regs_coef_data[GA_TRK_CF_K2+:16];
      PASS_K3: coef_gain = regs_coef_data[GA_TRK_CF_K3+:16];
      PASS_F1: coef_gain = regs_coef_data[GA_TRK_CF_F1+:16];
      PASS_F2: coef_gain = regs_coef_data[GA_TRK_CF_F2+:16];
      PASS_D1: coef_gain = regs_coef_data[GA_TRK_CF_D1+:16];
      default: coef_gain = regs_coef_data[GA_TRK_CF_D2+:16];
    endcase
  end

  always @(*) begin
    case (shift_pass)
      PASS_K1: coef_shift = regs_coef_data[GA_TRK_CF_S1+:5];
      PASS_K2: coef_shift = regs_coef_data[GA_TRK_CF_S2+:5];
      PASS_K3: coef_shift = regs_coef_data[GA_TRK_CF_S3+:5];
      PASS_F1: coef_shift = regs_coef_data[GA_TRK_CF_SF1+:5];
      PASS_F2: coef_shift = regs_coef_data[GA_TRK_CF_SF2+:5];
      PASS_D1: coef_shift = regs_coef_data[GA_TRK_CF_SD1+:5];
      default: coef_shift = regs_coef_data[GA_TRK_CF_SD2+:5];
    endcase
  end

  // ---------------------------------------------------------------------------
  // Control RAM port and interlock
  // ---------------------------------------------------------------------------
  // A channel is pending while the queue holds one of its INT, START_DONE,
  // STOP_DONE or LATE entries, while one of its INTs is under update, or
  // while one of its commands is with the engine.
  wire [CHAN_W-1:0] corr_chan = corr_ctl_addr[AW-1:2];
  reg               corr_chan_pending;

  always @(*) begin
    corr_chan_pending = (eng_cmd_q && (eng_chan_q == corr_chan)) ||
        (q_valid_q && (head_type <= GA_TRK_Q_LATE) && (head_chan == corr_chan)) ||
        (int_hold && (eng_chan_q == corr_chan));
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
  // Microcode
  // ---------------------------------------------------------------------------
  // A multiplier pass issued at step n is summed at step n + 3 exactly, when
  // its product is on the multiplier output. Every loop state row read at step n
  // is in ls_q from step n + 2.
  wire             micro_run = (eng_state_q == ENG_MICRO);
  wire             micro_start = micro_run && (eng_kind_q == KIND_START);
  wire             micro_int = micro_run && (eng_kind_q != KIND_START);
  wire             int_ready = cordic_seen_q & div_seen_q & ctl1_got_q;

  reg  [      3:0] mc_pass;
  reg  [UOP_W-1:0] mc_alu;
  reg  [      3:0] mc_term;
  reg              mc_rd;
  reg              mc_wr;
  reg  [ROW_W-1:0] mc_row;
  reg  [      3:0] mc_cap;
  reg              mc_wait;
  reg              mc_last;

  always @(*) begin
    mc_pass = PASS_PS;
    mc_alu  = uop(OP_NONE, L_ZERO, X_P, SH_0, 1'b0, 1'b0, D_ACC);
    mc_term = PASS_K1;
    mc_rd   = 1'b0;
    mc_wr   = 1'b0;
    mc_row  = 2'd0;
    mc_cap  = CAP_NONE;
    mc_wait = 1'b0;
    mc_last = 1'b0;
    if (micro_start) begin
      case (eng_step_q)
        // Carrier aiding of the START words
        7'd0: begin
          mc_alu = uop(OP_ADD, L_ZERO, X_CARR, SH_0, 1'b0, 1'b0, D_ACC);
          mc_cap = CAP_SPACE;
        end
        7'd1: mc_alu = uop(OP_ADD, L_ACC, X_IFW, SH_0, 1'b1, 1'b0, D_TMP);
        7'd2: mc_pass = PASS_AID_LL;
        7'd3: mc_pass = PASS_AID_HL;
        7'd4: mc_pass = PASS_AID_LH;
        7'd5: mc_alu = uop(OP_ADD, L_ZERO, X_P, SH_16, 1'b0, 1'b0, D_ACC);
        7'd6: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
          mc_pass = PASS_AID_HH;
        end
        7'd7: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
        7'd8: mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_16, 1'b0, 1'b0, D_ACC);
        7'd9: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_TMP);

        // Code integrator start value
        7'd10: mc_alu = uop(OP_ADD, L_TMP, X_CODE, SH_0, 1'b1, 1'b0, D_ACC);
        7'd11: mc_alu = uop(OP_ADD, L_ACC, X_NOM, SH_0, 1'b0, 1'b0, D_ACC);
        7'd12: mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_0, 1'b1, 1'b0, D_ACC);

        // Loop state rows
        7'd13:   mc_wr = 1'b1;
        7'd14: begin
          mc_wr  = 1'b1;
          mc_row = 2'd1;
        end
        7'd15: begin
          mc_wr  = 1'b1;
          mc_row = 2'd2;
        end
        7'd16: begin
          mc_wr   = 1'b1;
          mc_row  = 2'd3;
          mc_last = 1'b1;
        end
        default: ;
      endcase
    end else if (micro_int) begin
      case (eng_step_q)
        // Loop state, set in use, angle and magnitudes
        7'd0: begin
          mc_rd  = 1'b1;
          mc_row = 2'd2;
          mc_cap = CAP_CORDIC;
        end
        7'd1: begin
          mc_rd  = 1'b1;
          mc_row = 2'd3;
        end
        7'd2: mc_cap = CAP_ROW2;
        7'd3: mc_pass = PASS_PS;
        7'd4: begin
          mc_pass = PASS_QS;
          mc_cap  = CAP_DIV;
        end

        // Lock filters
        7'd6:  mc_alu = uop(OP_ADD, L_ZERO, X_P, SH_0, 1'b0, 1'b0, D_ACC);
        7'd7:  mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b1, 1'b0, D_ACC);
        7'd8: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_FD, SH_0, 1'b1, 1'b0, D_ACC);
          mc_pass = PASS_PS;
        end
        7'd9: begin
          mc_alu  = uop(OP_ADD, L_ZERO, X_ACC, SH_LOCK, 1'b0, 1'b0, D_ACC);
          mc_pass = PASS_QS;
        end
        7'd10: mc_alu = uop(OP_ADD, L_ACC, X_FD, SH_0, 1'b0, 1'b0, D_TMP);
        7'd11: mc_alu = uop(OP_ADD, L_ZERO, X_P, SH_0, 1'b0, 1'b0, D_ACC);
        7'd12: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
        7'd13: mc_alu = uop(OP_ADD, L_ACC, X_FP, SH_0, 1'b1, 1'b0, D_ACC);
        7'd14: mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_LOCK, 1'b0, 1'b0, D_ACC);
        7'd15: mc_alu = uop(OP_ADD, L_ACC, X_FP, SH_0, 1'b0, 1'b0, D_ACC);
        7'd16: begin
          mc_wr  = 1'b1;
          mc_row = 2'd3;
          mc_cap = CAP_FILT;
        end
        7'd17: begin
          mc_rd  = 1'b1;
          mc_row = 2'd3;
        end

        // Phase test, 256 fd' - COS_THR fp' in three passes
        7'd19: mc_pass = PASS_COS_LO;
        7'd22: begin
          mc_alu  = uop(OP_ADD, L_ZERO, X_P, SH_0, 1'b1, 1'b0, D_ACC);
          mc_pass = PASS_COS_MID;
        end
        7'd23: mc_alu = uop(OP_ADD, L_ACC, X_FD8, SH_0, 1'b0, 1'b0, D_ACC);
        7'd24: begin
          mc_alu  = uop(OP_ADD, L_ZERO, X_ACC, SH_16, 1'b0, 1'b0, D_ACC);
          mc_pass = PASS_COS_HI;
        end
        7'd25: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b1, 1'b0, D_ACC);
        7'd26: mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_16, 1'b0, 1'b0, D_ACC);
        7'd27: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b1, 1'b0, D_ACC);
        7'd28: begin
          mc_cap = CAP_PHASE;
          mc_rd  = 1'b1;
        end
        7'd29: mc_wait = ~int_ready;

        // Carrier filter
        7'd31: mc_pass = PASS_K3;
        7'd32: mc_pass = PASS_F2;
        7'd34: begin
          mc_alu  = uop(OP_ADD, L_ZERO, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_K3;
        end
        7'd35: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_F2;
        end
        7'd36: mc_alu = uop(OP_ADD, L_ACC, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
        7'd37: begin
          mc_alu  = uop(OP_SAT, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
          mc_pass = PASS_K2;
        end
        7'd38: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
          mc_wr   = 1'b1;
          mc_pass = PASS_F1;
        end
        7'd39: begin
          mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_1, 1'b0, 1'b0, D_ACC);
          mc_rd  = 1'b1;
          mc_row = 2'd1;
        end
        7'd40: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_K2;
        end
        7'd41: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_F1;
        end
        7'd42: mc_alu = uop(OP_ADD, L_ACC, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
        7'd43: begin
          mc_alu  = uop(OP_SAT, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
          mc_pass = PASS_K1;
        end
        7'd44: begin
          mc_alu = uop(OP_ADD, L_ACC, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
          mc_wr  = 1'b1;
          mc_row = 2'd1;
        end
        7'd45: mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_1, 1'b0, 1'b0, D_ACC);
        7'd46: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_K1;
        end
        7'd47: begin
          mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_16, 1'b0, 1'b0, D_ACC);
          mc_cap = CAP_CARR;
        end

        // Carrier aiding
        7'd48: mc_alu = uop(OP_ADD, L_ACC, X_IFW, SH_0, 1'b1, 1'b0, D_TMP);
        7'd49: mc_pass = PASS_AID_LL;
        7'd50: mc_pass = PASS_AID_HL;
        7'd51: mc_pass = PASS_AID_LH;
        7'd52: mc_alu = uop(OP_ADD, L_ZERO, X_P, SH_16, 1'b0, 1'b0, D_ACC);
        7'd53: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
          mc_pass = PASS_AID_HH;
        end
        7'd54: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
          mc_pass = PASS_D2;
        end
        7'd55: begin
          mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_16, 1'b0, 1'b0, D_ACC);
          mc_rd  = 1'b1;
          mc_row = 2'd2;
        end
        7'd56: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_TMP);

        // Code filter
        7'd57: begin
          mc_alu  = uop(OP_ADD, L_ZERO, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_D2;
        end
        7'd58:   mc_alu = uop(OP_ADD, L_ACC, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
        7'd59: begin
          mc_alu  = uop(OP_SAT, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
          mc_pass = PASS_D1;
        end
        7'd60: begin
          mc_alu = uop(OP_ADD, L_ACC, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
          mc_wr  = 1'b1;
          mc_row = 2'd2;
        end
        7'd61:   mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_1, 1'b0, 1'b0, D_ACC);
        7'd62: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_D1;
        end
        7'd63:   mc_alu = uop(OP_ADD, L_TMP, X_ACC, SH_16, 1'b0, 1'b0, D_ACC);
        7'd64:   mc_alu = uop(OP_ADD, L_ACC, X_NOM, SH_0, 1'b0, 1'b0, D_ACC);
        7'd65: begin
          mc_cap  = CAP_CODE;
          mc_last = 1'b1;
        end
        default: ;
      endcase
    end
  end

  wire [      1:0] alu_op = mc_alu[13:12];
  wire [      1:0] alu_lhs = mc_alu[11:10];
  wire [      3:0] alu_src = mc_alu[9:6];
  wire [      2:0] alu_shift = mc_alu[5:3];
  wire             alu_neg = mc_alu[2];
  wire             alu_round = mc_alu[1];
  wire             alu_dst = mc_alu[0];

  // ---------------------------------------------------------------------------
  // Magnitudes, CORDIC and divider
  // ---------------------------------------------------------------------------
  // The early pair goes through at step 0 and the late pair at step 1.
  wire             mag_late = (eng_step_q == 7'd1);
  wire [ACC_W-1:0] mag_i = mag_late ? head_il : head_ie;
  wire [ACC_W-1:0] mag_q = mag_late ? head_ql : head_qe;

  reg  [ACC_W-1:0] mag_abs_i_q;
  reg  [ACC_W-1:0] mag_abs_q_q;
  reg  [ACC_W+1:0] mag_sum_q;
  reg  [ACC_W-2:0] mag_e_q;
  reg  [ACC_W-2:0] mag_l_q;

  wire             mag_i_hi = (mag_abs_i_q >= mag_abs_q_q);
  wire [ACC_W-1:0] mag_hi = mag_i_hi ? mag_abs_i_q : mag_abs_q_q;
  wire [ACC_W-1:0] mag_lo = mag_i_hi ? mag_abs_q_q : mag_abs_i_q;
  wire [ACC_W+5:0] mag_prod = {mag_sum_q, 4'b0000} - {4'b0000, mag_sum_q};

  always @(posedge clk) begin
    mag_abs_i_q <= abs24(mag_i);
    mag_abs_q_q <= abs24(mag_q);
    mag_sum_q   <= {mag_hi, 1'b0} + {1'b0, mag_lo};
    if (micro_int && eng_step_q == 7'd2) mag_e_q <= mag_prod[6+:ACC_W-1];
    if (micro_int && eng_step_q == 7'd3) mag_l_q <= mag_prod[6+:ACC_W-1];
  end

  wire [  ACC_W-1:0] dll_num = {1'b0, mag_e_q} - {1'b0, mag_l_q};
  wire [  ACC_W-1:0] dll_den = {1'b0, mag_e_q} + {1'b0, mag_l_q};

  wire               cordic_start = (mc_cap == CAP_CORDIC);
  wire               div_start = (mc_cap == CAP_DIV);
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

  // Discriminators, read straight from the held CORDIC angle while row 0 is
  // in ls_q, which lasts until step 40
  wire [ANGLE_W-1:0] phi_disc = fold(cordic_theta);
  wire [ANGLE_W-1:0] theta_prev = ls_q[DW-1:INTEG_W];
  wire [ANGLE_W-1:0] freq_raw = cordic_theta - theta_prev;
  wire [ANGLE_W-1:0] freq_disc = first_q ? {ANGLE_W{1'b0}} : (coef_fll_2q ? fold(
      freq_raw
  ) : freq_raw);

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  reg [MUL_W-1:0] mac_a;
  reg [MUL_W-1:0] mac_b;

  always @(*) gain_pass = mc_pass;

  always @(*) begin
    mac_a = {1'b0, coef_gain};
    mac_b = {{(MUL_W - ANGLE_W) {phi_disc[ANGLE_W-1]}}, phi_disc};
    case (mc_pass)
      PASS_F1, PASS_F2: mac_b = {{(MUL_W - ANGLE_W) {freq_disc[ANGLE_W-1]}}, freq_disc};
      PASS_D1, PASS_D2: mac_b = {{(MUL_W - ANGLE_W) {div_quot[ANGLE_W-1]}}, div_quot};
      PASS_PS: begin
        mac_a = {int_ps_q[ANGLE_W-1], int_ps_q};
        mac_b = {int_ps_q[ANGLE_W-1], int_ps_q};
      end
      PASS_QS: begin
        mac_a = {int_qs_q[ANGLE_W-1], int_qs_q};
        mac_b = {int_qs_q[ANGLE_W-1], int_qs_q};
      end
      PASS_COS_LO: begin
        mac_a = {9'd0, coef_cos_thr};
        mac_b = {1'b0, ls_q[15:0]};
      end
      PASS_COS_MID: begin
        mac_a = {9'd0, coef_cos_thr};
        mac_b = {1'b0, ls_q[31:16]};
      end
      PASS_COS_HI: begin
        mac_a = {9'd0, coef_cos_thr};
        mac_b = {{(MUL_W - HI_W) {fp_hi_q[HI_W-1]}}, fp_hi_q};
      end
      PASS_AID_LL: begin
        mac_a = {1'b0, AID_LO};
        mac_b = {1'b0, tmp_q[15:0]};
      end
      PASS_AID_HL: begin
        mac_a = {1'b0, AID_LO};
        mac_b = {tmp_q[31], tmp_q[31:16]};
      end
      PASS_AID_LH: begin
        mac_a = {1'b0, AID_HI};
        mac_b = {1'b0, tmp_q[15:0]};
      end
      PASS_AID_HH: begin
        mac_a = {1'b0, AID_HI};
        mac_b = {tmp_q[31], tmp_q[31:16]};
      end
      default: ;
    endcase
  end

  wire [PROD_W-1:0] mac_p;

  ga_trk_loop_mac u_mac (
      .clk     (clk),
      .mac_a_s0(mac_a),
      .mac_b_s0(mac_b),
      .mac_p_s3(mac_p)
  );

  // ---------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------
  // One 50-bit adder after one arithmetic shifter. A gain term rounds by the
  // carry in, since (p + 2^(S-1)) >>> S equals (p >>> S) plus bit S-1 of p.
  // TMP only holds fd', the carrier difference or the aiding, so it keeps 36
  // bits and is sign-extended on the left input.
  reg  [ALU_W-1:0] alu_x;
  reg  [ALU_W-1:0] alu_left;
  reg  [      4:0] alu_amount;

  wire [ALU_W-1:0] fd_ext = {{(ALU_W - LOCK_W) {fd_hi_q[HI_W-1]}}, fd_hi_q, ls_q[DW-1:32]};
  wire [ALU_W-1:0] fp_ext = {{(ALU_W - LOCK_W) {fp_hi_q[HI_W-1]}}, fp_hi_q, ls_q[31:0]};

  always @(*) shift_pass = mc_term;

  always @(*) begin
    case (alu_src)
      X_P:     alu_x = {{(ALU_W - PROD_W) {mac_p[PROD_W-1]}}, mac_p};
      X_ACC:   alu_x = acc_q;
      X_LS:    alu_x = {{(ALU_W - INTEG_W) {ls_q[INTEG_W-1]}}, ls_q[INTEG_W-1:0]};
      X_FD:    alu_x = fd_ext;
      X_FP:    alu_x = fp_ext;
      X_FD8:   alu_x = {fd_ext[ALU_W-9:0], 8'd0};
      X_IFW:   alu_x = {{(ALU_W - WORD_W) {1'b0}}, regs_if_word};
      X_CARR:  alu_x = {{(ALU_W - WORD_W) {1'b0}}, carr_q};
      X_CODE:  alu_x = {{(ALU_W - WORD_W) {1'b0}}, code_q};
      default: alu_x = CODE_NOM;
    endcase
  end

  always @(*) begin
    case (alu_lhs)
      L_ACC:   alu_left = acc_q;
      L_TMP:   alu_left = {{(ALU_W - LOCK_W) {tmp_q[LOCK_W-1]}}, tmp_q};
      default: alu_left = {ALU_W{1'b0}};
    endcase
  end

  always @(*) begin
    case (alu_shift)
      SH_1:    alu_amount = 5'd1;
      SH_16:   alu_amount = 5'd16;
      SH_LOCK: alu_amount = {2'b00, coef_lshift};
      SH_GAIN: alu_amount = coef_shift;
      default: alu_amount = 5'd0;
    endcase
  end

  wire [ALU_W-1:0] alu_y = $signed(alu_x) >>> alu_amount;
  wire [      5:0] round_bit = {1'b0, coef_shift} - 1'b1;
  wire             alu_cin = alu_neg | (alu_round & (coef_shift != 5'd0) & mac_p[round_bit]);
  // The carry in rides on an extra low bit, so the sum is one two-input adder.
  wire [  ALU_W:0] alu_carry = {alu_left, 1'b1} + {alu_y ^ {ALU_W{alu_neg}}, alu_cin};
  wire [ALU_W-1:0] alu_sum = alu_carry[ALU_W:1];

  always @(posedge clk) begin
    if (alu_op == OP_SAT) begin
      acc_q <= sat48(acc_q);
    end else if (alu_op == OP_ADD && alu_dst == D_ACC) begin
      acc_q <= alu_sum;
    end
    if (alu_op == OP_ADD && alu_dst == D_TMP) begin
      tmp_q <= alu_sum[LOCK_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Loop state RAM
  // ---------------------------------------------------------------------------
  reg [DW-1:0] ls_wdata;

  wire [SET_W-1:0] pull_new = eng_cfg_q ? pend_sets_q[SET_W-1:0] : pull_q;
  wire [SET_W-1:0] track_new = eng_cfg_q ? pend_sets_q[2*SET_W-1:SET_W] : track_q;

  // Lock counters and state, with the set in use before the update and the
  // counters of row 1 in ls_q
  wire [CNT_W-1:0] lock_old = ls_q[LS_LOCK+:CNT_W];
  wire [CNT_W-1:0] weak_old = ls_q[LS_WEAK+:CNT_W];
  wire [CNT_W-1:0] weak_inc = (weak_old == 8'hFF) ? weak_old : weak_old + 1'b1;
  wire [CNT_W-1:0] lock_inc = (lock_old == 8'hFF) ? lock_old : lock_old + 1'b1;
  wire [CNT_W-1:0] weak_next = pwr_fail_q ? weak_inc : {CNT_W{1'b0}};
  wire lock_count = sel_track ? ~phase_pass_q : phase_pass_q;
  wire [CNT_W-1:0] lock_next = lock_count ? lock_inc : {CNT_W{1'b0}};
  wire go_lost = (coef_lost_n != 8'd0) && (weak_next >= coef_lost_n);
  wire go_flip = (lock_next >= coef_lock_n);
  wire [CNT_W-1:0] lock_new = go_lost ? lock_old : (go_flip ? {CNT_W{1'b0}} : lock_next);

  always @(*) begin
    case ({
      micro_start, mc_row
    })
      3'b000:  ls_wdata = {cordic_theta, acc_q[INTEG_W-1:0]};
      3'b001:  ls_wdata = {weak_next, lock_new, acc_q[INTEG_W-1:0]};
      3'b010:  ls_wdata = {3'd0, 1'b0, track_new, pull_new, fd_hi_q, fp_hi_q, acc_q[INTEG_W-1:0]};
      3'b011:  ls_wdata = {tmp_q[31:0], acc_q[31:0]};
      3'b101:  ls_wdata = {16'd0, carr_q, 16'd0};
      3'b110:  ls_wdata = {3'd0, 1'b1, cmd_track_q, cmd_pull_q, 8'd0, acc_q[31:0], 16'd0};
      default: ls_wdata = {DW{1'b0}};
    endcase
  end

  assign loop_st_ram_en    = mc_rd | mc_wr;
  assign loop_st_ram_we    = mc_wr;
  assign loop_st_ram_addr  = {eng_chan_q, mc_row};
  assign loop_st_ram_wdata = ls_wdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_cap_q <= 1'b0;
    end else begin
      ls_cap_q <= mc_rd & ~bank_clear;
    end
  end

  always @(posedge clk) begin
    if (ls_cap_q) ls_q <= loop_st_ram_rdata;
  end

  // Step captures
  wire [LOCK_W-1:0] fp_new = acc_q[LOCK_W-1:0];

  always @(posedge clk) begin
    case (mc_cap)
      CAP_ROW2: begin
        first_q <= ls_q[LS_FIRST];
        pull_q  <= ls_q[LS_PULL+:SET_W];
        track_q <= ls_q[LS_TRACK+:SET_W];
        fd_hi_q <= ls_q[LS_FD_HI+:HI_W];
        fp_hi_q <= ls_q[LS_FP_HI+:HI_W];
      end
      CAP_FILT: begin
        fd_hi_q    <= tmp_q[32+:HI_W];
        fp_hi_q    <= acc_q[32+:HI_W];
        pwr_fail_q <= ($signed(fp_new) < $signed({16'd0, coef_pwr_thr, 4'd0}));
      end
      CAP_PHASE: phase_pass_q <= ~acc_q[ALU_W-1];
      CAP_CARR:  carr_q <= acc_q[16+:WORD_W];
      CAP_CODE: begin
        if ($signed(acc_q) < CODE_MIN) begin
          code_q <= GA_TRK_CODE_MIN;
        end else if ($signed(acc_q) > CODE_MAX) begin
          code_q <= GA_TRK_CODE_MAX;
        end else begin
          code_q <= acc_q[WORD_W-1:0];
        end
      end
      CAP_SPACE: spacing_q <= coef_spacing;
      default:   ;
    endcase
    if (micro_int && mc_wr && mc_row == 2'd1) begin
      lost_q <= go_lost;
      flip_q <= go_flip;
    end
    if (cmd_take) begin
      carr_q <= regs_cmd_carr;
      code_q <= regs_cmd_code;
    end
    if (eng_state_q == ENG_INT_SPACE) begin
      spacing_q <= coef_spacing;
    end
  end

  // ---------------------------------------------------------------------------
  // Control row writes
  // ---------------------------------------------------------------------------
  reg  [ROW_W-1:0] ctl_row_q;
  reg  [ROW_W-1:0] ctl_last_q;
  reg              ctl_done_q;

  wire             cmd_config = (cmd_op_q == GA_TRK_OP_CONFIG);
  reg  [   DW-1:0] ctl1_new;

  always @(*) begin
    ctl1_new = loop_ctl_ram_rdata;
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

  // Row 1 is merged straight from the RAM output in the cycle after its read.
  // A write that loses the port to the correlator reads the row again.
  wire ctl_merge = (ctl_row_q == 2'd1) && (eng_kind_q != KIND_START);

  always @(*) begin
    eng_ctl_req   = 1'b0;
    eng_ctl_we    = 1'b0;
    eng_ctl_row   = ctl_row_q;
    eng_ctl_wdata = {DW{1'b0}};
    if (micro_int && !ctl1_got_q && !ctl_cap_q) begin
      eng_ctl_req = 1'b1;
      eng_ctl_row = 2'd1;
    end else if ((eng_state_q == ENG_WRITE) && !ctl_done_q) begin
      eng_ctl_req = 1'b1;
      eng_ctl_we  = ~ctl_merge | ctl_cap_q;
      case (ctl_row_q)
        2'd0: eng_ctl_wdata = {code_q, carr_q};
        2'd1: eng_ctl_wdata = ctl1_new;
        default: begin
          eng_ctl_wdata = (eng_kind_q == KIND_DONE || eng_kind_q == KIND_INT) ? {DW{1'b0}} :
              {16'd0, cmd_sample_q};
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (ctl_cap_q && micro_int) begin
      pend_sets_q <= loop_ctl_ram_rdata[CR_PEND_PULL+:2*SET_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // The output is driven from the engine's own registers, which hold until
  // the registers unit takes it.
  reg              out_valid;
  reg [       1:0] out_type;
  reg [CHAN_W-1:0] out_chan;
  reg [ ROW_W-1:0] out_row;
  reg [    DW-1:0] out_data;


  assign loop_out_valid = out_valid;
  assign loop_out_type  = out_type;
  assign loop_out_chan  = out_chan;
  assign loop_out_row   = out_row;
  assign loop_out_data  = out_data;

  // Report words
  wire [DW-1:0] report_word = {
    eng_chan_q,
    nx_reason_q,
    nx_state_q,
    nx_prompt_q,
    nx_state_q != sel_state,
    nx_prompt_q ? int_epoch_q : {GA_TRK_RPT_EPOCH_W{1'b0}},
    nx_prompt_q ? int_qs_q : 16'd0,
    nx_prompt_q ? int_ps_q : 16'd0
  };

  wire [DW-1:0] overrun_word = {
    ovr_chan_q, GA_TRK_RS_OVERRUN, GA_TRK_ST_LOST, 1'b0, 1'b1, {GA_TRK_RPT_EPOCH_W{1'b0}}, 32'd0
  };

  // Snapshot rows, words 0 to 7 of the measurement window in pairs
  reg [DW-1:0] snap_row;

  always @(*) begin
    case (eng_step_q[ROW_W-1:0])
      2'd0: begin
        snap_row = {13'd0, sel_state, 6'd0, head_data[GA_TRK_QD_CHIP+:10], head_epoch};
      end
      2'd1: snap_row = {head_data[GA_TRK_QD_CODE+:WORD_W], head_data[GA_TRK_QD_FRAC+:WORD_W]};
      2'd2: snap_row = {head_data[GA_TRK_QD_CYCLES+:WORD_W], head_data[GA_TRK_QD_PHASE+:WORD_W]};
      default: snap_row = {32'd0, head_data[GA_TRK_QD_CARR+:WORD_W]};
    endcase
  end

  always @(*) begin
    out_valid = 1'b0;
    out_type  = GA_TRK_O_REPORT;
    out_chan  = eng_chan_q;
    out_row   = {ROW_W{1'b0}};
    out_data  = report_word;
    case (eng_state_q)
      ENG_REPORT: out_valid = 1'b1;
      ENG_SNAP: begin
        out_valid = 1'b1;
        out_type  = GA_TRK_O_MEAS;
        out_row   = eng_step_q[ROW_W-1:0];
        out_data  = snap_row;
      end
      ENG_SET_DONE: begin
        out_valid = 1'b1;
        out_type  = GA_TRK_O_SET_DONE;
        out_chan  = {CHAN_W{1'b0}};
        out_data  = {DW{1'b0}};
      end
      ENG_OVR: begin
        out_valid = sel_live;
        out_chan  = ovr_chan_q;
        out_data  = overrun_word;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Command check
  // ---------------------------------------------------------------------------
  wire cmd_ch_stopped = stopped(sel_state);
  wire cmd_ch_running = running(sel_state);
  wire cmd_ch_lost = (sel_state == GA_TRK_ST_LOST);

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
  // Sequencer
  // ---------------------------------------------------------------------------
  reg [3:0] eng_next;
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
  reg write_go;

  wire ctl_last_ack = eng_ctl_ack && eng_ctl_we && (ctl_row_q == ctl_last_q);
  wire write_end = ctl_done_q || ctl_last_ack;
  wire [STATE_W-1:0] lock_state = lost_q ? GA_TRK_ST_LOST :
      (flip_q ? (sel_track ? GA_TRK_ST_PULL_IN : GA_TRK_ST_TRACK) : sel_state);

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
    write_go   = 1'b0;
    q_pop      = 1'b0;
    q_flush    = 1'b0;
    st_we      = 1'b0;
    st_chan    = eng_chan_q;
    st_state   = nx_state_q;
    st_reason  = nx_reason_q;
    st_outst   = nx_outst_q;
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
          if (sel_outst) begin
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
            eng_next   = ENG_MICRO;
          end else if (regs_cmd_op != GA_TRK_OP_NONE) begin
            st_we      = 1'b1;
            st_state   = sel_state;
            st_reason  = sel_reason;
            st_outst   = 1'b1;
            kind_next  = KIND_CMD;
            entry_next = 1'b0;
            cmd_next   = 1'b1;
            write_go   = 1'b1;
            ctl_first  = 2'd1;
            ctl_last   = 2'd2;
            eng_next   = ENG_WRITE;
          end
        end else if (head_valid) begin
          chan_next  = head_chan;
          entry_next = 1'b1;
          cmd_next   = 1'b0;
          nx_load    = 1'b1;
          nx_state   = sel_state;
          nx_reason  = sel_reason;
          nx_outst   = 1'b0;
          nx_prompt  = 1'b0;
          case (head_type)
            GA_TRK_Q_INT: begin
              if (running(sel_state)) begin
                kind_next = KIND_INT;
                nx_prompt = 1'b1;
                eng_next  = ENG_MICRO;
              end else begin
                q_pop = 1'b1;
              end
            end
            GA_TRK_Q_START_DONE: begin
              kind_next = KIND_DONE;
              nx_state  = GA_TRK_ST_PULL_IN;
              nx_reason = GA_TRK_RS_NONE;
              write_go  = 1'b1;
              ctl_first = 2'd1;
              ctl_last  = 2'd2;
              eng_next  = ENG_WRITE;
            end
            GA_TRK_Q_STOP_DONE: begin
              kind_next = KIND_DONE;
              nx_state  = GA_TRK_ST_IDLE;
              nx_reason = GA_TRK_RS_NONE;
              write_go  = 1'b1;
              ctl_first = 2'd1;
              ctl_last  = 2'd2;
              eng_next  = ENG_WRITE;
            end
            GA_TRK_Q_LATE: begin
              kind_next = KIND_DONE;
              err_set   = 1'b1;
              err_code  = GA_TRK_ERR_LATE;
              err_chan  = head_chan;
              if (running(sel_state)) begin
                nx_state  = GA_TRK_ST_LOST;
                nx_reason = GA_TRK_RS_LATE;
              end else if (sel_state == GA_TRK_ST_WAIT) begin
                nx_state  = GA_TRK_ST_IDLE;
                nx_reason = GA_TRK_RS_LATE;
              end
              write_go  = 1'b1;
              ctl_first = 2'd1;
              ctl_last  = 2'd2;
              eng_next  = ENG_WRITE;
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

      ENG_MICRO: begin
        q_pop = micro_int && (eng_step_q == 7'd2);
        if (mc_last && micro_start) begin
          write_go  = 1'b1;
          ctl_first = 2'd0;
          ctl_last  = 2'd2;
          eng_next  = ENG_WRITE;
        end else if (mc_last) begin
          nx_load  = 1'b1;
          nx_state = lock_state;
          if (lost_q) begin
            nx_reason = GA_TRK_RS_WEAK;
            nx_outst  = 1'b0;
          end else begin
            nx_outst = eng_cfg_q ? 1'b0 : sel_outst;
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
        if (regs_out_ready) begin
          st_we    = 1'b1;
          q_pop    = eng_entry_q && (eng_kind_q == KIND_DONE);
          cmd_next = 1'b0;
          eng_next = ENG_IDLE;
        end
      end

      ENG_SNAP: begin
        if (regs_out_ready) begin
          if (eng_step_q[ROW_W-1:0] == 2'd3) begin
            q_pop    = 1'b1;
            eng_next = ENG_IDLE;
          end
        end
      end

      ENG_SET_DONE: begin
        if (regs_out_ready) begin
          q_pop    = 1'b1;
          eng_next = ENG_IDLE;
        end
      end

      ENG_OVR: begin
        st_chan   = ovr_chan_q;
        st_state  = GA_TRK_ST_LOST;
        st_reason = GA_TRK_RS_OVERRUN;
        st_outst  = 1'b0;
        if (!sel_live || regs_out_ready) begin
          st_we = sel_live;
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
  wire step_hold = mc_wait || (eng_state_q == ENG_SNAP && !regs_out_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q    <= ENG_IDLE;
      eng_kind_q     <= KIND_INT;
      eng_entry_q    <= 1'b0;
      eng_cmd_q      <= 1'b0;
      eng_chan_q     <= {CHAN_W{1'b0}};
      eng_cfg_q      <= 1'b0;
      eng_step_q     <= {STEP_W{1'b0}};
      eng_coef_sel_q <= {SET_W{1'b0}};
      ovr_chan_q     <= {CHAN_W{1'b0}};
      ovr_req_q      <= 1'b0;
      ovr_halt_q     <= 1'b0;
      loop_busy_q    <= 1'b0;
      nx_state_q     <= GA_TRK_ST_IDLE;
      nx_reason_q    <= GA_TRK_RS_NONE;
      nx_outst_q     <= 1'b0;
      nx_prompt_q    <= 1'b0;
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
      eng_step_q    <= {STEP_W{1'b0}};
      ovr_req_q     <= 1'b0;
      ovr_halt_q    <= 1'b0;
      loop_busy_q   <= 1'b0;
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
        eng_step_q <= {STEP_W{1'b0}};
      end else if (!(&eng_step_q) && !step_hold) begin
        eng_step_q <= eng_step_q + 1'b1;
      end

      if (eng_idle && ovr_req_q) begin
        ovr_chan_q <= {CHAN_W{1'b0}};
      end else if (eng_state_q == ENG_OVR && (!sel_live || regs_out_ready)) begin
        ovr_chan_q <= ovr_chan_q + 1'b1;
      end

      // Start of an update or a START
      if (eng_idle && eng_next == ENG_MICRO && kind_next == KIND_INT) begin
        loop_busy_q   <= 1'b1;
        eng_cfg_q     <= head_cfg;
        ctl1_got_q    <= 1'b0;
        cordic_seen_q <= 1'b0;
        div_seen_q    <= 1'b0;
      end else if (eng_idle && eng_next == ENG_MICRO) begin
        eng_cfg_q      <= 1'b0;
        eng_coef_sel_q <= regs_cmd_pull;
      end

      // Loads of an update
      if (cordic_done) cordic_seen_q <= 1'b1;
      if (div_done) div_seen_q <= 1'b1;
      ctl_cap_q <= eng_ctl_ack && !eng_ctl_we;
      if (ctl_cap_q) ctl1_got_q <= 1'b1;
      if (mc_cap == CAP_ROW2) begin
        eng_coef_sel_q <= sel_track ? ls_q[LS_TRACK+:SET_W] : ls_q[LS_PULL+:SET_W];
      end

      // Set of the new state for the spacing
      if (eng_state_q == ENG_INT_SEL) begin
        eng_coef_sel_q <= (nx_state_q == GA_TRK_ST_TRACK) ? track_new : pull_new;
      end

      // Control row writes
      if (write_go) begin
        ctl_row_q  <= ctl_first;
        ctl_last_q <= ctl_last;
        ctl_done_q <= ctl_skip;
      end else if (eng_ctl_ack && eng_ctl_we) begin
        ctl_row_q <= ctl_row_q + 1'b1;
        if (ctl_row_q == ctl_last_q) ctl_done_q <= 1'b1;
      end

      if (eng_state_q == ENG_WRITE && write_end && eng_kind_q == KIND_INT) begin
        loop_busy_q <= 1'b0;
      end
    end
  end

  // Prompts and epoch of the INT under update
  always @(posedge clk) begin
    if (eng_idle && eng_next == ENG_MICRO && kind_next == KIND_INT) begin
      int_ps_q    <= head_ps;
      int_qs_q    <= head_qs;
      int_epoch_q <= head_epoch[GA_TRK_RPT_EPOCH_W-1:0];
    end
  end

  // Command fields
  always @(posedge clk) begin
    if (cmd_take) begin
      cmd_op_q     <= regs_cmd_op;
      cmd_sample_q <= regs_cmd_sample;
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
  wire loop_unused = ^{alu_carry[0], sel_status[SLOT_W-1:6], st_read[SLOT_W-1:6], mag_prod[ACC_W+5], mag_prod[5:0], acc_q[ALU_W-1:INTEG_W]};

endmodule
