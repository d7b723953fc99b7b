// =============================================================================
// ga_trk_loop_ucode.v : loop engine microcode of an update and a START
// =============================================================================

module ga_trk_loop_ucode (
    input  wire       micro_start,
    input  wire       micro_int,
    input  wire [6:0] eng_step,
    input  wire       int_ready,
    output wire       uc_rd,
    output wire       uc_wr,
    output wire [1:0] uc_row,
    output wire       uc_cf,
    output wire [2:0] uc_cf_word,
    output wire       uc_cordic,
    output wire       uc_div,
    output wire       uc_cap_row2,
    output wire       uc_cap_filt,
    output wire       uc_cap_phase,
    output wire       uc_cap_carr,
    output wire       uc_cap_code,
    output wire       uc_wait,
    output wire       uc_last,
    output wire       uc_acc_we,
    output wire       uc_tmp_we,
    output wire       uc_sat,
    output wire       uc_left_acc,
    output wire       uc_left_tmp,
    output wire [8:0] uc_src,
    output wire       uc_sh_1,
    output wire       uc_sh_16,
    output wire       uc_sh_lock,
    output wire       uc_sh_gain,
    output wire       uc_sh_8,
    output wire       uc_neg,
    output wire       uc_round,
    output wire [2:0] uc_term,
    output wire       uc_mac_go,
    output wire [9:0] uc_mac,
    output wire       uc_gain_hi
);

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
  // Multiplier passes. The first seven are gain terms in the order of the
  // shift fields of coefficient words 4 and 5.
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

  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] OP_ADD = 2'd1;
  localparam [1:0] OP_SAT = 2'd2;

  localparam [1:0] L_ZERO = 2'd0;
  localparam [1:0] L_ACC = 2'd1;
  localparam [1:0] L_TMP = 2'd2;

  // Right operand, as bit numbers of uc_src
  localparam [3:0] X_P = 4'd0;
  localparam [3:0] X_ACC = 4'd1;
  localparam [3:0] X_LS = 4'd2;
  localparam [3:0] X_FD = 4'd3;
  localparam [3:0] X_FP = 4'd4;
  localparam [3:0] X_IFW = 4'd5;
  localparam [3:0] X_CARR = 4'd6;
  localparam [3:0] X_CODE = 4'd7;
  localparam [3:0] X_NOM = 4'd8;

  localparam [2:0] SH_0 = 3'd0;
  localparam [2:0] SH_1 = 3'd1;
  localparam [2:0] SH_16 = 3'd2;
  localparam [2:0] SH_LOCK = 3'd3;
  localparam [2:0] SH_GAIN = 3'd4;
  localparam [2:0] SH_8 = 3'd5;

  localparam D_ACC = 1'b0;
  localparam D_TMP = 1'b1;

  localparam integer UOP_W = 14;

  localparam [3:0] CAP_NONE = 4'd0;
  localparam [3:0] CAP_ROW2 = 4'd1;
  localparam [3:0] CAP_FILT = 4'd2;
  localparam [3:0] CAP_PHASE = 4'd3;
  localparam [3:0] CAP_CARR = 4'd5;
  localparam [3:0] CAP_CODE = 4'd6;
  localparam [3:0] CAP_CORDIC = 4'd8;
  localparam [3:0] CAP_DIV = 4'd9;

  localparam [2:0] CF_W0 = 3'd0;
  localparam [2:0] CF_W1 = 3'd1;
  localparam [2:0] CF_W2 = 3'd2;
  localparam [2:0] CF_W3 = 3'd3;
  localparam [2:0] CF_W4 = 3'd4;
  localparam [2:0] CF_W5 = 3'd5;
  localparam [2:0] CF_W6 = 3'd6;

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

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  // A multiplier pass issued at step n can be summed from step n + 5 until
  // one step after the next pass, and passes are at least four steps apart.
  // A loop state row read at step n is in ls_q from step n + 2. Coefficient
  // fields other than those of word 3 are taken from the RAM output, so their
  // word is read in the step before its use. Word 3 is read at step 3 and
  // held for the update.
  reg             mc_go;
  reg [      3:0] mc_pass;
  reg [UOP_W-1:0] mc_alu;
  reg [      3:0] mc_term;
  reg             mc_rd;
  reg             mc_wr;
  reg [      1:0] mc_row;
  reg             mc_cf;
  reg [      2:0] mc_cf_word;
  reg [      3:0] mc_cap;
  reg             mc_wait;
  reg             mc_last;

  always @(*) begin
    mc_go      = 1'b0;
    mc_pass    = PASS_PS;
    mc_alu     = uop(OP_NONE, L_ZERO, X_P, SH_0, 1'b0, 1'b0, D_ACC);
    mc_term    = PASS_K1;
    mc_rd      = 1'b0;
    mc_wr      = 1'b0;
    mc_row     = 2'd0;
    mc_cf      = 1'b0;
    mc_cf_word = CF_W3;
    mc_cap     = CAP_NONE;
    mc_wait    = 1'b0;
    mc_last    = 1'b0;
    if (micro_start) begin
      case (eng_step)
        // Spacing of the pull-in set, carrier aiding of the START words
        7'd0: begin
          mc_alu = uop(OP_ADD, L_ZERO, X_CARR, SH_0, 1'b0, 1'b0, D_ACC);
          mc_cf  = 1'b1;
        end
        7'd1:  mc_alu = uop(OP_ADD, L_ACC, X_IFW, SH_0, 1'b1, 1'b0, D_TMP);
        7'd2: begin
          mc_go   = 1'b1;
          mc_pass = PASS_AID_LL;
        end
        7'd3:  mc_wr = 1'b1;
        7'd4: begin
          mc_wr  = 1'b1;
          mc_row = 2'd1;
        end
        7'd5: begin
          mc_wr  = 1'b1;
          mc_row = 2'd3;
        end
        7'd6: begin
          mc_go   = 1'b1;
          mc_pass = PASS_AID_HL;
        end
        7'd7:  mc_alu = uop(OP_ADD, L_ZERO, X_P, SH_16, 1'b0, 1'b0, D_ACC);
        7'd10: begin
          mc_go   = 1'b1;
          mc_pass = PASS_AID_LH;
        end
        7'd11: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
        7'd14: begin
          mc_go   = 1'b1;
          mc_pass = PASS_AID_HH;
        end
        7'd15: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
        7'd16: mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_16, 1'b0, 1'b0, D_ACC);
        7'd19: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_TMP);

        // Code integrator start value
        7'd20:   mc_alu = uop(OP_ADD, L_TMP, X_CODE, SH_0, 1'b1, 1'b0, D_ACC);
        7'd21:   mc_alu = uop(OP_ADD, L_ACC, X_NOM, SH_0, 1'b0, 1'b0, D_ACC);
        7'd22:   mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_0, 1'b1, 1'b0, D_ACC);
        7'd23: begin
          mc_wr   = 1'b1;
          mc_row  = 2'd2;
          mc_last = 1'b1;
        end
        default: ;
      endcase
    end else if (micro_int) begin
      case (eng_step)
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
        7'd3: begin
          mc_go   = 1'b1;
          mc_pass = PASS_PS;
          mc_cf   = 1'b1;
        end
        7'd4: mc_cap = CAP_DIV;

        // Lock filters, with QS held for both sums
        7'd7: begin
          mc_go   = 1'b1;
          mc_pass = PASS_QS;
        end
        7'd8:  mc_alu = uop(OP_ADD, L_ZERO, X_P, SH_0, 1'b0, 1'b0, D_ACC);
        7'd9:  mc_alu = uop(OP_ADD, L_ACC, X_FD, SH_0, 1'b1, 1'b0, D_ACC);
        7'd12: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b1, 1'b0, D_ACC);
        7'd13: mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_LOCK, 1'b0, 1'b0, D_ACC);
        7'd14: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_FD, SH_0, 1'b0, 1'b0, D_TMP);
          mc_go   = 1'b1;
          mc_pass = PASS_PS;
        end
        7'd15: mc_alu = uop(OP_ADD, L_ZERO, X_P, SH_0, 1'b0, 1'b0, D_ACC);
        7'd16: mc_alu = uop(OP_ADD, L_ACC, X_FP, SH_0, 1'b1, 1'b0, D_ACC);
        7'd19: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
        7'd20: mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_LOCK, 1'b0, 1'b0, D_ACC);
        7'd21: begin
          mc_alu     = uop(OP_ADD, L_ACC, X_FP, SH_0, 1'b0, 1'b0, D_ACC);
          mc_cf      = 1'b1;
          mc_cf_word = CF_W5;
        end

        // Phase test, 256 fd' - COS_THR fp' in three passes. The low pass
        // takes fp' from acc, the others from the row read back. The low
        // product is shifted down 8 before fd' is added, which keeps the sign
        // of every partial sum.
        7'd22: begin
          mc_wr   = 1'b1;
          mc_row  = 2'd3;
          mc_go   = 1'b1;
          mc_pass = PASS_COS_LO;
        end
        7'd23: begin
          mc_rd  = 1'b1;
          mc_row = 2'd3;
        end
        7'd24: begin
          mc_cf      = 1'b1;
          mc_cf_word = CF_W6;
        end
        7'd25: begin
          mc_cap     = CAP_FILT;
          mc_cf      = 1'b1;
          mc_cf_word = CF_W5;
        end
        7'd26: begin
          mc_go   = 1'b1;
          mc_pass = PASS_COS_MID;
        end
        7'd27: mc_alu = uop(OP_ADD, L_ZERO, X_P, SH_0, 1'b1, 1'b0, D_ACC);
        7'd28: mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_8, 1'b0, 1'b0, D_ACC);
        7'd29: begin
          mc_alu     = uop(OP_ADD, L_ACC, X_FD, SH_0, 1'b0, 1'b0, D_ACC);
          mc_cf      = 1'b1;
          mc_cf_word = CF_W5;
        end
        7'd30: begin
          mc_alu  = uop(OP_ADD, L_ZERO, X_ACC, SH_8, 1'b0, 1'b0, D_ACC);
          mc_go   = 1'b1;
          mc_pass = PASS_COS_HI;
        end
        7'd31: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b1, 1'b0, D_ACC);
        7'd32: mc_wait = ~int_ready;
        7'd33: begin
          mc_alu     = uop(OP_ADD, L_ZERO, X_ACC, SH_16, 1'b0, 1'b0, D_ACC);
          mc_cf      = 1'b1;
          mc_cf_word = CF_W1;
        end
        7'd34: begin
          mc_rd   = 1'b1;
          mc_go   = 1'b1;
          mc_pass = PASS_K3;
        end
        7'd35: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b1, 1'b0, D_ACC);
        7'd36: mc_cap = CAP_PHASE;

        // Carrier filter
        7'd37: begin
          mc_alu     = uop(OP_ADD, L_ZERO, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
          mc_cf      = 1'b1;
          mc_cf_word = CF_W2;
        end
        7'd38: begin
          mc_go      = 1'b1;
          mc_pass    = PASS_F2;
          mc_cf      = 1'b1;
          mc_cf_word = CF_W4;
        end
        7'd39: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_K3;
        end
        7'd41: begin
          mc_cf      = 1'b1;
          mc_cf_word = CF_W1;
        end
        7'd42: begin
          mc_go      = 1'b1;
          mc_pass    = PASS_F1;
          mc_cf      = 1'b1;
          mc_cf_word = CF_W4;
        end
        7'd43: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_F2;
        end
        7'd44: begin
          mc_alu = uop(OP_SAT, L_ZERO, X_ACC, SH_0, 1'b0, 1'b0, D_ACC);
          mc_rd  = 1'b1;
          mc_row = 2'd1;
        end
        7'd45: begin
          mc_alu = uop(OP_ADD, L_ACC, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
          mc_wr  = 1'b1;
        end
        7'd46: begin
          mc_alu     = uop(OP_ADD, L_ZERO, X_ACC, SH_1, 1'b0, 1'b0, D_ACC);
          mc_cf      = 1'b1;
          mc_cf_word = CF_W0;
        end
        7'd47: begin
          mc_alu     = uop(OP_ADD, L_ACC, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
          mc_go      = 1'b1;
          mc_pass    = PASS_K2;
          mc_cf      = 1'b1;
          mc_cf_word = CF_W4;
        end
        7'd48: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_F1;
        end
        7'd50: begin
          mc_cf      = 1'b1;
          mc_cf_word = CF_W0;
        end
        7'd51: begin
          mc_go      = 1'b1;
          mc_pass    = PASS_K1;
          mc_cf      = 1'b1;
          mc_cf_word = CF_W4;
        end
        7'd52: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_K2;
        end
        7'd53: begin
          mc_alu     = uop(OP_SAT, L_ZERO, X_ACC, SH_0, 1'b0, 1'b0, D_ACC);
          mc_cf      = 1'b1;
          mc_cf_word = CF_W5;
        end
        7'd54: begin
          mc_alu = uop(OP_ADD, L_ACC, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
          mc_wr  = 1'b1;
          mc_row = 2'd1;
        end
        7'd55: begin
          mc_alu     = uop(OP_ADD, L_ZERO, X_ACC, SH_1, 1'b0, 1'b0, D_ACC);
          mc_cf      = 1'b1;
          mc_cf_word = CF_W4;
        end
        7'd56: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_K1;
        end
        7'd57: begin
          mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_16, 1'b0, 1'b0, D_ACC);
          mc_cap = CAP_CARR;
        end

        // Carrier aiding
        7'd58: mc_alu = uop(OP_ADD, L_ACC, X_IFW, SH_0, 1'b1, 1'b0, D_TMP);
        7'd59: begin
          mc_go   = 1'b1;
          mc_pass = PASS_AID_LL;
        end
        7'd60: begin
          mc_rd  = 1'b1;
          mc_row = 2'd2;
        end
        7'd63: begin
          mc_go   = 1'b1;
          mc_pass = PASS_AID_HL;
        end
        7'd64: mc_alu = uop(OP_ADD, L_ZERO, X_P, SH_16, 1'b0, 1'b0, D_ACC);
        7'd67: begin
          mc_go   = 1'b1;
          mc_pass = PASS_AID_LH;
        end
        7'd68: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
        7'd71: begin
          mc_go   = 1'b1;
          mc_pass = PASS_AID_HH;
        end
        7'd72: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_ACC);
        7'd73: mc_alu = uop(OP_ADD, L_ZERO, X_ACC, SH_16, 1'b0, 1'b0, D_ACC);
        7'd74: mc_cf = 1'b1;
        7'd75: begin
          mc_go   = 1'b1;
          mc_pass = PASS_D2;
        end
        7'd76: mc_alu = uop(OP_ADD, L_ACC, X_P, SH_0, 1'b0, 1'b0, D_TMP);

        // Code filter
        7'd77:   mc_alu = uop(OP_ADD, L_ZERO, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
        7'd78: begin
          mc_cf      = 1'b1;
          mc_cf_word = CF_W2;
        end
        7'd79: begin
          mc_go      = 1'b1;
          mc_pass    = PASS_D1;
          mc_cf      = 1'b1;
          mc_cf_word = CF_W5;
        end
        7'd80: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_D2;
        end
        7'd81:   mc_alu = uop(OP_SAT, L_ZERO, X_ACC, SH_0, 1'b0, 1'b0, D_ACC);
        7'd82: begin
          mc_alu = uop(OP_ADD, L_ACC, X_LS, SH_0, 1'b0, 1'b0, D_ACC);
          mc_wr  = 1'b1;
          mc_row = 2'd2;
        end
        7'd83: begin
          mc_alu     = uop(OP_ADD, L_ZERO, X_ACC, SH_1, 1'b0, 1'b0, D_ACC);
          mc_cf      = 1'b1;
          mc_cf_word = CF_W4;
        end
        7'd84: begin
          mc_alu  = uop(OP_ADD, L_ACC, X_P, SH_GAIN, 1'b0, 1'b1, D_ACC);
          mc_term = PASS_D1;
        end
        7'd85:   mc_alu = uop(OP_ADD, L_TMP, X_ACC, SH_16, 1'b0, 1'b0, D_ACC);
        7'd86:   mc_alu = uop(OP_ADD, L_ACC, X_NOM, SH_0, 1'b0, 1'b0, D_ACC);
        7'd87: begin
          mc_cap  = CAP_CODE;
          mc_last = 1'b1;
        end
        default: ;
      endcase
    end
  end


  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  wire [1:0] alu_op = mc_alu[13:12];
  wire [1:0] alu_lhs = mc_alu[11:10];
  wire [3:0] alu_src = mc_alu[9:6];
  wire [2:0] alu_shift = mc_alu[5:3];

  assign uc_rd = mc_rd;
  assign uc_wr = mc_wr;
  assign uc_row = mc_row;
  assign uc_cf = mc_cf;
  assign uc_cf_word = mc_cf_word;
  assign uc_cordic = (mc_cap == CAP_CORDIC);
  assign uc_div = (mc_cap == CAP_DIV);
  assign uc_cap_row2 = (mc_cap == CAP_ROW2);
  assign uc_cap_filt = (mc_cap == CAP_FILT);
  assign uc_cap_phase = (mc_cap == CAP_PHASE);
  assign uc_cap_carr = (mc_cap == CAP_CARR);
  assign uc_cap_code = (mc_cap == CAP_CODE);
  assign uc_wait = mc_wait;
  assign uc_last = mc_last;

  assign uc_acc_we = (alu_op != OP_NONE) && (mc_alu[0] == D_ACC);
  assign uc_tmp_we = (alu_op == OP_ADD) && (mc_alu[0] == D_TMP);
  assign uc_sat = (alu_op == OP_SAT);
  assign uc_left_acc = (alu_lhs == L_ACC);
  assign uc_left_tmp = (alu_lhs == L_TMP);
  assign uc_src = 9'd1 << alu_src;
  assign uc_sh_1 = (alu_shift == SH_1);
  assign uc_sh_16 = (alu_shift == SH_16);
  assign uc_sh_lock = (alu_shift == SH_LOCK);
  assign uc_sh_gain = (alu_shift == SH_GAIN);
  assign uc_sh_8 = (alu_shift == SH_8);
  assign uc_neg = mc_alu[2];
  assign uc_round = mc_alu[1];
  assign uc_term = mc_term[2:0];

  assign uc_mac_go = mc_go;

  // Multiplier operand pairs, and the upper half of a gain word or of the
  // aiding constant
  assign uc_mac[0] = (mc_pass == PASS_K1) || (mc_pass == PASS_K2) || (mc_pass == PASS_K3);
  assign uc_mac[1] = (mc_pass == PASS_F1) || (mc_pass == PASS_F2);
  assign uc_mac[2] = (mc_pass == PASS_D1) || (mc_pass == PASS_D2);
  assign uc_mac[3] = (mc_pass == PASS_PS);
  assign uc_mac[4] = (mc_pass == PASS_QS);
  assign uc_mac[5] = (mc_pass == PASS_COS_LO);
  assign uc_mac[6] = (mc_pass == PASS_COS_MID);
  assign uc_mac[7] = (mc_pass == PASS_COS_HI);
  assign uc_mac[8] = (mc_pass == PASS_AID_LL) || (mc_pass == PASS_AID_LH);
  assign uc_mac[9] = (mc_pass == PASS_AID_HL) || (mc_pass == PASS_AID_HH);
  assign uc_gain_hi   = (mc_pass == PASS_K2) || (mc_pass == PASS_F1) || (mc_pass == PASS_D1) ||
      (mc_pass == PASS_AID_LH) || (mc_pass == PASS_AID_HH);

  wire ucode_unused = mc_term[3];

endmodule
