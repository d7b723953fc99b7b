// =============================================================================
// ga_trk_loop_path.v : loop engine microcode and arithmetic datapath
// =============================================================================

module ga_trk_loop_path (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        path_clear,
    input  wire [31:0] regs_if_word,
    input  wire        micro_start,
    input  wire        micro_int,
    input  wire [ 6:0] eng_step,
    input  wire [ 5:0] eng_chan,
    input  wire        eng_cfg,
    input  wire        int_take,
    input  wire        int_ready,
    input  wire        space_read,
    input  wire        nx_track,
    input  wire        sel_track,
    input  wire [ 3:0] pend_sets,
    input  wire        cmd_start,
    input  wire [31:0] regs_cmd_carr,
    input  wire [31:0] regs_cmd_code,
    input  wire [ 1:0] regs_cmd_pull,
    input  wire [ 1:0] regs_cmd_track,
    input  wire [23:0] head_ip,
    input  wire [23:0] head_qp,
    input  wire [15:0] cordic_theta,
    input  wire [15:0] div_quot,
    input  wire        cordic_done,
    input  wire        div_done,
    output wire        cordic_start,
    output wire        div_start,
    output wire        path_wait,
    output wire        path_last,
    output wire        arith_done,
    output wire        lost,
    output wire        flip,
    output wire [31:0] carr_word,
    output wire [31:0] code_word,
    output wire [ 4:0] spacing,
    output wire [15:0] int_ps,
    output wire [15:0] int_qs,
    output wire        path_ram_en,
    output wire        path_ram_we,
    output wire [ 7:0] path_ram_addr,
    output wire [63:0] path_ram_wdata,
    input  wire [63:0] path_ram_rdata
);

  `include "ga_trk_defs.vh"

  localparam integer WORD_W = GA_TRK_WORD_W;
  localparam integer ACC_W = GA_TRK_ACC_W;
  localparam integer INTEG_W = GA_TRK_INTEG_W;
  localparam integer ALU_W = INTEG_W + 2;
  localparam integer LOCK_W = GA_TRK_LOCK_W;
  localparam integer ANGLE_W = GA_TRK_ANGLE_W;
  localparam integer SET_W = GA_TRK_SET_W;
  localparam integer DW = GA_TRK_RAM_DW;
  localparam integer AW = GA_TRK_RAM_AW;
  localparam integer CNT_W = 8;
  localparam integer MUL_W = 17;
  localparam integer PROD_W = 2 * MUL_W;
  localparam integer HI_W = LOCK_W - 32;
  localparam integer CF_WORD_W = 3;

  // Coefficient rows of the loop state RAM, word w of set s at 192 + 8 s + w
  localparam [AW-SET_W-CF_WORD_W-1:0] CF_BASE = 3'b110;
  localparam [CF_WORD_W-1:0] CF_W3 = 3'd3;

  // Fields of a coefficient word, from bit 0 of its row
  localparam integer CW_SPACING = GA_TRK_CF_SPACING - 96;
  localparam integer CW_FLL_2Q = GA_TRK_CF_FLL_2Q - 96;
  localparam integer CW_LSHIFT = GA_TRK_CF_LSHIFT - 96;
  localparam integer CW_SD2 = GA_TRK_CF_SD2 - 160;
  localparam integer CW_COS_THR = GA_TRK_CF_COS_THR - 160;
  localparam integer CW_LOCK_N = GA_TRK_CF_LOCK_N - 160;
  localparam integer CW_LOST_N = GA_TRK_CF_LOST_N - 160;
  localparam integer SHIFTS_W = 30;

  // Loop state rows: 0 {theta_prev, cr}, 1 {weak, lock, cf},
  // 2 {first, track, pull, fd[35:32], fp[35:32], cd}, 3 {fd[31:0], fp[31:0]}
  localparam integer LS_LOCK = 48;
  localparam integer LS_WEAK = 56;
  localparam integer LS_FP_HI = 48;
  localparam integer LS_FD_HI = 52;
  localparam integer LS_PULL = 56;
  localparam integer LS_TRACK = 58;
  localparam integer LS_FIRST = 60;

  localparam [15:0] AID_LO = GA_TRK_AID_MUL[15:0];
  localparam [15:0] AID_HI = GA_TRK_AID_MUL[31:16];

  localparam signed [ALU_W-1:0] CODE_NOM = {{(ALU_W - WORD_W) {1'b0}}, GA_TRK_CODE_NOM};
  localparam signed [ALU_W-1:0] CODE_MIN = {{(ALU_W - WORD_W) {1'b0}}, GA_TRK_CODE_MIN};
  localparam signed [ALU_W-1:0] CODE_MAX = {{(ALU_W - WORD_W) {1'b0}}, GA_TRK_CODE_MAX};

  // ---------------------------------------------------------------------------
  // Microcode
  // ---------------------------------------------------------------------------
  wire       uc_rd;
  wire       uc_wr;
  wire [1:0] uc_row;
  wire       uc_cf;
  wire [2:0] uc_cf_word;
  wire       uc_cap_row2;
  wire       uc_cap_filt;
  wire       uc_cap_phase;
  wire       uc_cap_carr;
  wire       uc_cap_code;
  wire       uc_acc_we;
  wire       uc_tmp_we;
  wire       uc_sat;
  wire       uc_left_acc;
  wire       uc_left_tmp;
  wire [8:0] uc_src;
  wire       uc_sh_1;
  wire       uc_sh_16;
  wire       uc_sh_lock;
  wire       uc_sh_gain;
  wire       uc_sh_8;
  wire       uc_neg;
  wire       uc_round;
  wire [2:0] uc_term;
  wire       uc_mac_go;
  wire [9:0] uc_mac;
  wire       uc_gain_hi;

  ga_trk_loop_ucode u_ucode (
      .micro_start (micro_start),
      .micro_int   (micro_int),
      .eng_step    (eng_step),
      .int_ready   (int_ready),
      .uc_rd       (uc_rd),
      .uc_wr       (uc_wr),
      .uc_row      (uc_row),
      .uc_cf       (uc_cf),
      .uc_cf_word  (uc_cf_word),
      .uc_cordic   (cordic_start),
      .uc_div      (div_start),
      .uc_cap_row2 (uc_cap_row2),
      .uc_cap_filt (uc_cap_filt),
      .uc_cap_phase(uc_cap_phase),
      .uc_cap_carr (uc_cap_carr),
      .uc_cap_code (uc_cap_code),
      .uc_wait     (path_wait),
      .uc_last     (path_last),
      .uc_acc_we   (uc_acc_we),
      .uc_tmp_we   (uc_tmp_we),
      .uc_sat      (uc_sat),
      .uc_left_acc (uc_left_acc),
      .uc_left_tmp (uc_left_tmp),
      .uc_src      (uc_src),
      .uc_sh_1     (uc_sh_1),
      .uc_sh_16    (uc_sh_16),
      .uc_sh_lock  (uc_sh_lock),
      .uc_sh_gain  (uc_sh_gain),
      .uc_sh_8     (uc_sh_8),
      .uc_neg      (uc_neg),
      .uc_round    (uc_round),
      .uc_term     (uc_term),
      .uc_mac_go   (uc_mac_go),
      .uc_mac      (uc_mac),
      .uc_gain_hi  (uc_gain_hi)
  );

  // ---------------------------------------------------------------------------
  // Working registers
  // ---------------------------------------------------------------------------
  reg  [    ALU_W-1:0] acc_q;
  reg  [   LOCK_W-1:0] tmp_q;
  reg  [       DW-1:0] ls_q;
  reg                  ls_cap_q;
  reg                  cf_cap_q;
  reg  [          2:0] cf_word_q;
  reg  [   WORD_W-1:0] carr_q;
  reg  [   WORD_W-1:0] code_q;
  reg  [    SET_W-1:0] pull_q;
  reg  [    SET_W-1:0] track_q;
  reg  [    SET_W-1:0] set_q;
  reg                  first_q;
  reg  [     HI_W-1:0] fd_hi_q;
  reg  [     HI_W-1:0] fp_hi_q;
  reg                  pwr_fail_q;
  reg                  phase_pass_q;
  reg                  lost_q;
  reg                  flip_q;
  reg  [  ANGLE_W-1:0] int_ps_q;
  reg  [  ANGLE_W-1:0] int_qs_q;
  reg                  cordic_seen_q;
  reg                  div_seen_q;

  // Fields of coefficient word 3 held for one update
  reg  [          4:0] cf_spacing_q;
  reg                  cf_fll_2q_q;
  reg  [          2:0] cf_lshift_q;

  // ---------------------------------------------------------------------------
  // Coefficient reads
  // ---------------------------------------------------------------------------
  // The set in use is known from step 3 of an update. The spacing read at
  // the end of an update uses the set of the new state instead.
  wire [    SET_W-1:0] pull_new = eng_cfg ? pend_sets[SET_W-1:0] : pull_q;
  wire [    SET_W-1:0] track_new = eng_cfg ? pend_sets[2*SET_W-1:SET_W] : track_q;
  wire [    SET_W-1:0] space_set = nx_track ? track_new : pull_new;
  wire                 cf_read = uc_cf | space_read;
  wire [    SET_W-1:0] cf_set = space_read ? space_set : set_q;
  wire [CF_WORD_W-1:0] cf_word = space_read ? CF_W3 : uc_cf_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_cap_q <= 1'b0;
    end else begin
      cf_cap_q <= cf_read & ~path_clear;
    end
  end

  always @(posedge clk) begin
    if (cf_read) cf_word_q <= cf_word;
    if (cf_cap_q && cf_word_q == CF_W3) begin
      cf_spacing_q <= path_ram_rdata[CW_SPACING+:5];
      cf_fll_2q_q  <= path_ram_rdata[CW_FLL_2Q];
      cf_lshift_q  <= path_ram_rdata[CW_LSHIFT+:3];
    end
  end

  // Set of an update from row 2 and the channel's state, of a START from
  // its pull-in set
  always @(posedge clk) begin
    if (cmd_start) begin
      set_q <= regs_cmd_pull;
    end else if (uc_cap_row2) begin
      set_q <= sel_track ? ls_q[LS_TRACK+:SET_W] : ls_q[LS_PULL+:SET_W];
    end
  end

  // Gains, shifts, COS_THR, PWR_THR, LOCK_N and LOST_N are the RAM output of
  // the read one step before. Word 4 holds the shifts of the first six gain
  // terms and word 5 that of the seventh.
  wire [15:0] coef_gain = uc_gain_hi ? path_ram_rdata[31:16] : path_ram_rdata[15:0];
  wire [15:0] aid_half = uc_gain_hi ? AID_HI : AID_LO;
  wire [SHIFTS_W+4:0] shift_fields = {path_ram_rdata[CW_SD2+:5], path_ram_rdata[SHIFTS_W-1:0]};
  wire [4:0] coef_shift = shift_fields[uc_term*5+:5];
  wire [7:0] coef_cos_thr = path_ram_rdata[CW_COS_THR+:8];
  wire [7:0] coef_lock_n = path_ram_rdata[CW_LOCK_N+:8];
  wire [7:0] coef_lost_n = path_ram_rdata[CW_LOST_N+:8];
  wire [15:0] coef_pwr_thr = path_ram_rdata[15:0];

  assign spacing = cf_spacing_q;

  // ---------------------------------------------------------------------------
  // Discriminator inputs
  // ---------------------------------------------------------------------------
  wire [ANGLE_W-1:0] phi_disc;
  wire [ANGLE_W-1:0] freq_disc;
  wire [ANGLE_W-1:0] theta_prev = ls_q[DW-1:INTEG_W];

  // The half-cycle fold is a flip of the sign bit when bits 15 and 14 differ.
  assign phi_disc = (cordic_theta[15] ^ cordic_theta[14]) ?
      {~cordic_theta[15], cordic_theta[14:0]} : cordic_theta;

  wire [ANGLE_W-1:0] freq_raw = cordic_theta - theta_prev;
  wire [ANGLE_W-1:0] freq_fold = (freq_raw[15] ^ freq_raw[14]) ?
      {~freq_raw[15], freq_raw[14:0]} : freq_raw;

  assign freq_disc = first_q ? {ANGLE_W{1'b0}} : (cf_fll_2q_q ? freq_fold : freq_raw);

  // IP >>> 8 of a 24-bit sum always fits 16 bits, so sat16 never acts.
  always @(posedge clk) begin
    if (int_take) begin
      int_ps_q <= head_ip[ACC_W-1:8];
      int_qs_q <= head_qp[ACC_W-1:8];
    end
  end

  assign int_ps = int_ps_q;
  assign int_qs = int_qs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_seen_q <= 1'b0;
      div_seen_q    <= 1'b0;
    end else if (path_clear || int_take) begin
      cordic_seen_q <= 1'b0;
      div_seen_q    <= 1'b0;
    end else begin
      if (cordic_done) cordic_seen_q <= 1'b1;
      if (div_done) div_seen_q <= 1'b1;
    end
  end

  assign arith_done = cordic_seen_q & div_seen_q;

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  reg [MUL_W-1:0] mac_a;
  reg [MUL_W-1:0] mac_b;

  always @(*) begin
    mac_a = {1'b0, coef_gain};
    mac_b = {MUL_W{1'b0}};
    if (uc_mac[0]) mac_b = {{(MUL_W - ANGLE_W) {phi_disc[ANGLE_W-1]}}, phi_disc};
    if (uc_mac[1]) mac_b = {{(MUL_W - ANGLE_W) {freq_disc[ANGLE_W-1]}}, freq_disc};
    if (uc_mac[2]) mac_b = {{(MUL_W - ANGLE_W) {div_quot[ANGLE_W-1]}}, div_quot};
    if (uc_mac[3]) begin
      mac_a = {int_ps_q[ANGLE_W-1], int_ps_q};
      mac_b = {int_ps_q[ANGLE_W-1], int_ps_q};
    end
    if (uc_mac[4]) begin
      mac_a = {int_qs_q[ANGLE_W-1], int_qs_q};
      mac_b = {int_qs_q[ANGLE_W-1], int_qs_q};
    end
    if (uc_mac[5] || uc_mac[6] || uc_mac[7]) mac_a = {9'd0, coef_cos_thr};
    if (uc_mac[5]) mac_b = {1'b0, acc_q[15:0]};
    if (uc_mac[6]) mac_b = {1'b0, ls_q[31:16]};
    if (uc_mac[7]) mac_b = {{(MUL_W - HI_W) {fp_hi_q[HI_W-1]}}, fp_hi_q};
    if (uc_mac[8] || uc_mac[9]) mac_a = {1'b0, aid_half};
    if (uc_mac[8]) mac_b = {1'b0, tmp_q[15:0]};
    if (uc_mac[9]) mac_b = {tmp_q[31], tmp_q[31:16]};
  end

  wire [PROD_W-1:0] mac_p;

  ga_trk_loop_mac u_mac (
      .clk     (clk),
      .rst_n   (rst_n),
      .mac_go  (uc_mac_go),
      .mac_a_s0(mac_a),
      .mac_b_s0(mac_b),
      .mac_p   (mac_p)
  );

  // ---------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------
  // One 50-bit adder after one arithmetic shifter. A gain term rounds by the
  // carry in, since (p + 2^(S-1)) >>> S equals (p >>> S) plus bit S-1 of p.
  // The shifter carries one guard bit below x, which holds bit S-1 after the
  // shift and 0 for S = 0.
  // TMP only holds fd', the carrier difference or the aiding, so it keeps 36
  // bits and is sign-extended on the left input.
  reg  [ALU_W-1:0] alu_x;
  reg  [ALU_W-1:0] alu_left;
  reg  [      4:0] alu_amount;

  wire [ALU_W-1:0] fd_ext = {{(ALU_W - LOCK_W) {fd_hi_q[HI_W-1]}}, fd_hi_q, ls_q[DW-1:32]};
  wire [ALU_W-1:0] fp_ext = {{(ALU_W - LOCK_W) {fp_hi_q[HI_W-1]}}, fp_hi_q, ls_q[31:0]};

  always @(*) begin
    alu_x = {ALU_W{1'b0}};
    if (uc_src[0]) alu_x = alu_x | {{(ALU_W - PROD_W) {mac_p[PROD_W-1]}}, mac_p};
    if (uc_src[1]) alu_x = alu_x | acc_q;
    if (uc_src[2]) alu_x = alu_x | {{(ALU_W - INTEG_W) {ls_q[INTEG_W-1]}}, ls_q[INTEG_W-1:0]};
    if (uc_src[3]) alu_x = alu_x | fd_ext;
    if (uc_src[4]) alu_x = alu_x | fp_ext;
    if (uc_src[5]) alu_x = alu_x | {{(ALU_W - WORD_W) {1'b0}}, regs_if_word};
    if (uc_src[6]) alu_x = alu_x | {{(ALU_W - WORD_W) {1'b0}}, carr_q};
    if (uc_src[7]) alu_x = alu_x | {{(ALU_W - WORD_W) {1'b0}}, code_q};
    if (uc_src[8]) alu_x = alu_x | CODE_NOM;
  end

  always @(*) begin
    alu_left = {ALU_W{1'b0}};
    if (uc_left_acc) alu_left = acc_q;
    if (uc_left_tmp) alu_left = {{(ALU_W - LOCK_W) {tmp_q[LOCK_W-1]}}, tmp_q};
  end

  always @(*) begin
    alu_amount = 5'd0;
    if (uc_sh_1) alu_amount = 5'd1;
    if (uc_sh_8) alu_amount = 5'd8;
    if (uc_sh_16) alu_amount = 5'd16;
    if (uc_sh_lock) alu_amount = {2'b00, cf_lshift_q};
    if (uc_sh_gain) alu_amount = coef_shift;
  end

  wire [ALU_W:0] alu_guard = $signed({alu_x, 1'b0}) >>> alu_amount;
  wire [ALU_W-1:0] alu_y = alu_guard[ALU_W:1];
  wire alu_cin = uc_neg | (uc_round & alu_guard[0]);
  // The carry in rides on an extra low bit, so the sum is one two-input adder.
  wire [ALU_W:0] alu_carry = {alu_left, 1'b1} + {alu_y ^ {ALU_W{uc_neg}}, alu_cin};
  wire [ALU_W-1:0] alu_sum = alu_carry[ALU_W:1];

  // A saturating step passes acc through the ALU and replaces it by the limit
  // of its sign when bits 49 to 47 differ.
  wire             acc_over = uc_sat & (acc_q[ALU_W-1:INTEG_W-1] != 3'b000) &
      (acc_q[ALU_W-1:INTEG_W-1] != 3'b111);
  wire [ALU_W-1:0] acc_limit = {{3{acc_q[ALU_W-1]}}, {(INTEG_W - 1) {~acc_q[ALU_W-1]}}};

  always @(posedge clk) begin
    if (uc_acc_we) begin
      acc_q <= acc_over ? acc_limit : alu_sum;
    end
    if (uc_tmp_we) begin
      tmp_q <= alu_sum[LOCK_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Lock counters and state
  // ---------------------------------------------------------------------------
  // The set in use is the one before the update, with the counters of row 1
  // in ls_q.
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

  assign lost = lost_q;
  assign flip = flip_q;

  // ---------------------------------------------------------------------------
  // Loop state RAM
  // ---------------------------------------------------------------------------
  reg [DW-1:0] ls_wdata;

  always @(*) begin
    case ({
      micro_start, uc_row
    })
      3'b000:  ls_wdata = {cordic_theta, acc_q[INTEG_W-1:0]};
      3'b001:  ls_wdata = {weak_next, lock_new, acc_q[INTEG_W-1:0]};
      3'b010:  ls_wdata = {3'd0, 1'b0, track_new, pull_new, fd_hi_q, fp_hi_q, acc_q[INTEG_W-1:0]};
      3'b011:  ls_wdata = {tmp_q[31:0], acc_q[31:0]};
      3'b101:  ls_wdata = {16'd0, carr_q, 16'd0};
      3'b110:  ls_wdata = {3'd0, 1'b1, track_q, pull_q, 8'd0, acc_q[31:0], 16'd0};
      default: ls_wdata = {DW{1'b0}};
    endcase
  end

  assign path_ram_en    = uc_rd | uc_wr | cf_read;
  assign path_ram_we    = uc_wr;
  assign path_ram_addr  = cf_read ? {CF_BASE, cf_set, cf_word} : {eng_chan, uc_row};
  assign path_ram_wdata = ls_wdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_cap_q <= 1'b0;
    end else begin
      ls_cap_q <= uc_rd & ~path_clear;
    end
  end

  always @(posedge clk) begin
    if (ls_cap_q) ls_q <= path_ram_rdata;
  end

  // ---------------------------------------------------------------------------
  // Step captures
  // ---------------------------------------------------------------------------
  wire [LOCK_W-1:0] fp_new = acc_q[LOCK_W-1:0];

  always @(posedge clk) begin
    if (uc_cap_row2) begin
      first_q <= ls_q[LS_FIRST];
      pull_q  <= ls_q[LS_PULL+:SET_W];
      track_q <= ls_q[LS_TRACK+:SET_W];
      fd_hi_q <= ls_q[LS_FD_HI+:HI_W];
      fp_hi_q <= ls_q[LS_FP_HI+:HI_W];
    end
    if (uc_cap_filt) begin
      fd_hi_q    <= tmp_q[32+:HI_W];
      fp_hi_q    <= acc_q[32+:HI_W];
      pwr_fail_q <= ($signed(fp_new) < $signed({16'd0, coef_pwr_thr, 4'd0}));
    end
    if (uc_cap_phase) phase_pass_q <= ~acc_q[ALU_W-1];
    if (uc_cap_carr) carr_q <= acc_q[16+:WORD_W];
    if (uc_cap_code) begin
      if ($signed(acc_q) < CODE_MIN) begin
        code_q <= GA_TRK_CODE_MIN;
      end else if ($signed(acc_q) > CODE_MAX) begin
        code_q <= GA_TRK_CODE_MAX;
      end else begin
        code_q <= acc_q[WORD_W-1:0];
      end
    end
    if (micro_int && uc_wr && uc_row == 2'd1) begin
      lost_q <= go_lost;
      flip_q <= go_flip;
    end
    if (cmd_start) begin
      carr_q  <= regs_cmd_carr;
      code_q  <= regs_cmd_code;
      pull_q  <= regs_cmd_pull;
      track_q <= regs_cmd_track;
    end
  end

  assign carr_word = carr_q;
  assign code_word = code_q;

  // Sign bits, shifted-out fractions and headroom that the formats drop.
  wire path_unused = ^{alu_carry[0], acc_q[ALU_W-1:INTEG_W], head_ip[7:0], head_qp[7:0]};

endmodule
