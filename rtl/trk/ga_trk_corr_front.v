// =============================================================================
// ga_trk_corr_front.v : slot NCO state, epochs and word issue
// =============================================================================

module ga_trk_corr_front #(
    parameter integer BLOCK_WORDS = 128
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        front_clear,
    // control and state rows
    input  wire        front_words_load,
    input  wire        front_frac_load,
    input  wire [63:0] front_ctl_rdata,
    input  wire        front_row_load,
    input  wire [ 2:0] front_row,
    input  wire [63:0] front_row_rdata,
    // start state
    input  wire        front_start_setup,
    input  wire        front_start_step,
    input  wire        front_words_up,
    // snapshot steps
    input  wire        front_stall,
    input  wire        front_snap_load,
    input  wire        front_snap_step,
    input  wire        front_snap_down,
    input  wire [ 2:0] front_start_len,
    input  wire [ 4:0] front_start_bp,
    // slot constants
    input  wire        front_go,
    input  wire [ 2:0] front_act,
    input  wire [10:0] front_pos,
    input  wire [ 1:0] front_cfg,
    input  wire        front_arm,
    // block read
    input  wire        front_half,
    input  wire        buf_rd_gnt,
    output wire        corr_rd_req,
    output wire [ 7:0] corr_rd_addr,
    // queue and lanes
    input  wire        front_q_busy,
    input  wire        lane_int_valid,
    input  wire [15:0] lane_hit,
    output wire        front_adv,
    output wire        front_tok_valid,
    output wire [15:0] front_tok_mask,
    output wire        front_tok_last,
    output wire        front_tok_int,
    output wire        front_tok_restart,
    output wire        front_int_pend,
    output wire        front_int_cfg,
    output wire        front_empty,
    // code generator
    output wire        front_code_adv,
    output wire [ 1:0] front_code_step,
    output wire [ 1:0] front_frac_carry,
    // state
    output wire [35:0] front_carr_scaled,
    output wire [35:0] front_code_scaled,
    output wire [63:0] front_carr,
    output wire [31:0] front_frac,
    output wire        front_f0_valid,
    output wire [ 6:0] front_f0_word,
    output wire        front_f3_valid,
    output wire        front_f3_pass,
    output wire [10:0] front_chip,
    output wire [31:0] front_epoch,
    output wire [ 4:0] front_ms20,
    output wire [ 2:0] front_len,
    output wire [ 4:0] front_bp,
    output wire        front_armed
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer WW = 7;
  localparam integer POS_W = WW + GA_TRK_LANE_W;
  localparam integer LANES = GA_TRK_LANES;
  localparam integer CHIP_W = GA_TRK_CHIP_W;
  localparam integer WORD_W = GA_TRK_WORD_W;
  localparam integer EPOCH_W = GA_TRK_EPOCH_W;
  localparam integer PHASE_W = 2 * GA_TRK_WORD_W;
  localparam integer SUM_W = WORD_W + 2;
  localparam integer LOW_W = WORD_W + 4;
  localparam integer HIGH_W = PHASE_W - LOW_W;
  localparam integer RIPPLE_W = LOW_W;

  localparam integer LAST_WORD_I = BLOCK_WORDS - 1;

  localparam [WW-1:0] LAST_WORD = LAST_WORD_I[WW-1:0];
  localparam [CHIP_W-1:0] CHIP_LAST = 11'd1022;
  localparam [CHIP_W-1:0] CHIP_LEN = 11'd1023;
  localparam [4:0] MS20_LAST = 5'd19;

  localparam [2:0] ACT_START = 3'd3;
  localparam [2:0] ACT_STOP = 3'd4;

  localparam [1:0] CFG_NONE = 2'd0;
  localparam [1:0] CFG_ANY = 2'd1;
  localparam [1:0] CFG_AT = 2'd2;

  // ---------------------------------------------------------------------------
  // Ripple-carry sum
  // ---------------------------------------------------------------------------
  // The sums are built bit by bit, so synthesis keeps a ripple chain. It is
  // much smaller than the parallel-prefix adder that an operator gives and
  // fits the cycle at these widths.
  function automatic [RIPPLE_W:0] ripple_sum;
    input [RIPPLE_W-1:0] a;
    input [RIPPLE_W-1:0] b;
    input carry_in;
    integer i;
    reg carry;
    begin
      carry = carry_in;
      for (i = 0; i < RIPPLE_W; i = i + 1) begin
        ripple_sum[i] = a[i] ^ b[i] ^ carry;
        carry         = (a[i] & b[i]) | (carry & (a[i] ^ b[i]));
      end
      ripple_sum[RIPPLE_W] = carry;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Integration end test
  // ---------------------------------------------------------------------------
  // The epoch ends an integration if ((ms20 - bp) mod 20) mod L is zero.
  // Every L divides 20, so this holds when ms20 and bp agree modulo L.
  function automatic [2:0] mod5;
    input [4:0] value;
    begin
      case (value)
        5'd1, 5'd6, 5'd11, 5'd16: mod5 = 3'd1;
        5'd2, 5'd7, 5'd12, 5'd17: mod5 = 3'd2;
        5'd3, 5'd8, 5'd13, 5'd18: mod5 = 3'd3;
        5'd4, 5'd9, 5'd14, 5'd19: mod5 = 3'd4;
        default:                  mod5 = 3'd0;
      endcase
    end
  endfunction

  function automatic int_ends;
    input [4:0] ms20;
    input [4:0] bp;
    input [2:0] len;
    reg same_mod5;
    begin
      same_mod5 = (mod5(ms20) == mod5(bp));
      case (len)
        3'd0:    int_ends = 1'b1;
        3'd1:    int_ends = (ms20[0] == bp[0]);
        3'd2:    int_ends = (ms20[1:0] == bp[1:0]);
        3'd3:    int_ends = same_mod5;
        3'd4:    int_ends = same_mod5 && (ms20[0] == bp[0]);
        default: int_ends = (ms20 == bp);
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // NCO words
  // ---------------------------------------------------------------------------
  // The words are held scaled to the step in use, so the adders take them
  // without a shifter. They are loaded at one time the words for the START
  // steps, scaled to 16 times before the first word, and brought back to
  // one time in two steps of four for the snapshot, which leaves them
  // unscaled for the SNAP entry.
  reg  [ LOW_W-1:0] carr_scaled;
  reg  [ LOW_W-1:0] code_scaled;

  wire [WORD_W-1:0] carr_word_in;
  wire [WORD_W-1:0] code_word_in;

  assign carr_word_in = front_ctl_rdata[GA_TRK_CR_CARR+:WORD_W];
  assign code_word_in = front_ctl_rdata[GA_TRK_CR_CODE+:WORD_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carr_scaled <= {LOW_W{1'b0}};
      code_scaled <= {LOW_W{1'b0}};
    end else if (front_words_load) begin
      carr_scaled <= {{(LOW_W - WORD_W) {carr_word_in[WORD_W-1]}}, carr_word_in};
      code_scaled <= {{(LOW_W - WORD_W) {1'b0}}, code_word_in};
    end else if (front_words_up) begin
      carr_scaled <= {carr_scaled[LOW_W-5:0], 4'd0};
      code_scaled <= {code_scaled[LOW_W-5:0], 4'd0};
    end else if ((front_snap_load && front_row == 3'd0) || front_snap_down) begin
      carr_scaled <= {{2{carr_scaled[LOW_W-1]}}, carr_scaled[LOW_W-1:2]};
      code_scaled <= {2'd0, code_scaled[LOW_W-1:2]};
    end
  end

  // ---------------------------------------------------------------------------
  // Slot words
  // ---------------------------------------------------------------------------
  wire [WW-1:0] pos_word;
  wire [WW-1:0] first_word;
  wire [WW-1:0] last_word;
  wire          act_start;
  wire          act_stop;

  assign pos_word   = front_pos[POS_W-1:GA_TRK_LANE_W];
  assign act_start  = (front_act == ACT_START);
  assign act_stop   = (front_act == ACT_STOP);
  assign first_word = act_start ? pos_word : {WW{1'b0}};
  assign last_word  = act_stop ? pos_word : LAST_WORD;

  // ---------------------------------------------------------------------------
  // Front stage 0: lane-0 NCO state of the next word
  // ---------------------------------------------------------------------------
  // A START step subtracts the words once from the same adders, so that k0
  // steps leave the state of lane 0 of the start word. A snapshot step adds
  // one or four times the words. The sum is exact for code words below 2^30,
  // as is the step of a word.
  reg  [ WORD_W-1:0] f0_frac;
  reg  [PHASE_W-1:0] f0_carr;
  reg                carr_carry;
  reg  [     WW-1:0] f0_word;
  reg                f0_valid;
  reg                f1_valid;
  reg                f3_valid;
  reg  [     WW-1:0] f1_word;
  reg  [     WW-1:0] f3_word;
  reg  [        1:0] f1_step;
  reg  [        1:0] f3_step;

  wire               f_adv;
  wire               f0_step;
  wire               carr_load;
  wire [PHASE_W-1:0] carr_term;
  wire [  SUM_W-1:0] code_term;
  wire [ RIPPLE_W:0] carr_low_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ RIPPLE_W:0] carr_high_sum;
  wire [ RIPPLE_W:0] code_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  SUM_W-1:0] f0_sum;
  wire               carr_high_step;

  assign carr_term = {{HIGH_W{carr_scaled[LOW_W-1]}}, carr_scaled} ^ {PHASE_W{front_start_step}};
  assign code_term = code_scaled[SUM_W-1:0] ^ {SUM_W{front_start_step}};
  assign f0_step = front_start_step || front_snap_step || (f_adv && f0_valid);

  // The upper part of the carrier phase takes the carry of the lower part one
  // cycle late, which halves the carry chain. Every bit of the step above
  // the lower part is its sign. The phase is exact once carr_carry is low,
  // which is the cycle after a step.
  assign carr_low_sum = ripple_sum(f0_carr[LOW_W-1:0], carr_term[LOW_W-1:0], front_start_step);
  assign carr_high_step = f0_step && carr_term[LOW_W];
  assign carr_high_sum = ripple_sum(
      {
        {(RIPPLE_W - HIGH_W) {1'b0}}, f0_carr[PHASE_W-1:LOW_W]
      },
      {
        {(RIPPLE_W - HIGH_W) {1'b0}}, {HIGH_W{carr_high_step}}
      },
      carr_carry
  );
  assign code_sum = ripple_sum(
      {
        {(RIPPLE_W - WORD_W) {1'b0}}, f0_frac
      },
      {
        {(RIPPLE_W - SUM_W) {1'b0}}, code_term
      },
      front_start_step
  );
  assign f0_sum = code_sum[SUM_W-1:0];
  assign carr_load = (front_row_load || front_snap_load) && front_row == 3'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f0_frac    <= {WORD_W{1'b0}};
      f0_carr    <= {PHASE_W{1'b0}};
      carr_carry <= 1'b0;
    end else begin
      if (carr_load) begin
        f0_carr <= front_row_rdata;
      end else if (front_start_setup) begin
        f0_carr <= {PHASE_W{1'b0}};
      end else begin
        if (f0_step) begin
          f0_carr[LOW_W-1:0] <= carr_low_sum[LOW_W-1:0];
        end
        if (f0_step || carr_carry) begin
          f0_carr[PHASE_W-1:LOW_W] <= carr_high_sum[HIGH_W-1:0];
        end
      end
      carr_carry <= f0_step && carr_low_sum[LOW_W] && !carr_load && !front_start_setup;
      if (front_frac_load) begin
        f0_frac <= front_ctl_rdata[GA_TRK_CR_FRAC+:WORD_W];
      end else if ((front_row_load || front_snap_load) && front_row == 3'd1) begin
        f0_frac <= front_row_rdata[WORD_W-1:0];
      end else if (f0_step) begin
        f0_frac <= f0_sum[WORD_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f0_word  <= {WW{1'b0}};
      f0_valid <= 1'b0;
      f1_valid <= 1'b0;
      f3_valid <= 1'b0;
      f1_word  <= {WW{1'b0}};
      f3_word  <= {WW{1'b0}};
      f1_step  <= 2'd0;
      f3_step  <= 2'd0;
    end else begin
      if (front_go) begin
        f0_word  <= first_word;
        f0_valid <= 1'b1;
      end else if (f_adv) begin
        if (f0_valid) begin
          f0_word  <= f0_word + 1'b1;
          f0_valid <= (f0_word != last_word);
        end
        f1_valid <= f0_valid;
        f3_valid <= f1_valid;
        f1_word  <= f0_word;
        f3_word  <= f1_word;
        f1_step  <= f0_sum[SUM_W-1:WORD_W];
        f3_step  <= f1_step;
      end
      if (front_clear) begin
        f0_valid <= 1'b0;
        f1_valid <= 1'b0;
        f3_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Front stage 3: epochs, code state and word issue
  // ---------------------------------------------------------------------------
  reg  [ CHIP_W-1:0] f3_chip;
  reg  [EPOCH_W-1:0] f3_epoch;
  reg  [        4:0] f3_ms20;
  reg  [        2:0] f3_len;
  reg  [        4:0] f3_bp;
  reg                f3_armed;
  reg                f3_pass;
  reg  [        1:0] f3_cfg;
  reg                int_pend;
  reg                int_cfg;

  wire               f3_chip_ge;
  wire               f3_chip_last;
  wire               f3_first_epoch;
  wire               f3_ends;
  wire [  LANES-1:0] f3_hit;
  wire [  LANES-1:0] f3_allow;
  wire               f3_pos_word;
  wire               f3_start_word;
  wire               f3_stop_word;
  wire               f3_found;
  wire [  LANES-1:0] f3_below_pos;
  wire [  LANES-1:0] f3_base_mask;
  wire [  LANES-1:0] f3_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ RIPPLE_W:0] epoch_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EPOCH_W-1:0] f3_epoch_next;
  wire [        4:0] f3_ms20_next;
  wire [        2:0] f3_len_next;
  wire [        4:0] f3_bp_next;
  wire               f3_cfg_at;
  wire               f3_cfg_hit;
  wire               f3_event;
  wire               f3_tok_int;
  wire               f3_tok_restart;
  wire               f3_tok_last;
  wire               f3_int_ok;
  wire               f3_req;
  wire               f3_fire;
  wire               f3_done;
  wire [ CHIP_W-1:0] chip_term;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ RIPPLE_W:0] chip_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ CHIP_W-1:0] f3_chip_next;
  wire               start_borrow;

  genvar g;

  // The end test of the next epoch follows from the settings in use.
  assign f3_chip_ge     = (f3_chip >= CHIP_LEN);
  assign f3_chip_last   = (f3_chip == CHIP_LAST);
  assign f3_first_epoch = &f3_epoch;
  assign f3_ms20_next   = (f3_ms20 == MS20_LAST) ? 5'd0 : f3_ms20 + 1'b1;
  assign f3_ends        = !f3_first_epoch && int_ends(f3_ms20_next, f3_bp, f3_len);

  // U_k = code_chip + (P_k >> 16) reaches 1023. The lanes that reach it
  // form a tail of the word, so the lanes before the epoch are the others.
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_hit
      assign f3_hit[g]       = f3_chip_ge || (f3_chip_last && lane_hit[g]);
      assign f3_below_pos[g] = (g < front_pos[GA_TRK_LANE_W-1:0]);
    end
  endgenerate

  // An epoch at or after the STOP lane is past the end of the channel.
  assign f3_pos_word = (f3_word == pos_word);
  assign f3_start_word = act_start && f3_pos_word;
  assign f3_stop_word = act_stop && f3_pos_word;
  assign f3_allow = f3_stop_word ? f3_below_pos : {LANES{1'b1}};
  assign f3_found = |(f3_hit & f3_allow);
  assign f3_base_mask = f3_start_word ? ~f3_below_pos :
      (f3_stop_word ? f3_below_pos : {LANES{1'b1}});
  assign f3_mask = !f3_found ? f3_base_mask :
      (f3_pass ? (f3_base_mask & f3_hit) : (f3_base_mask & ~f3_hit));

  assign epoch_sum = ripple_sum({{(RIPPLE_W - EPOCH_W) {1'b0}}, f3_epoch}, {RIPPLE_W{1'b0}}, 1'b1);
  assign f3_epoch_next = epoch_sum[EPOCH_W-1:0];
  assign f3_cfg_at = (f3_word > pos_word) || (f3_pos_word && !(|(f3_hit & f3_below_pos)));
  assign f3_cfg_hit = f3_ends && ((f3_cfg == CFG_ANY) || ((f3_cfg == CFG_AT) && f3_cfg_at));
  assign f3_len_next = f3_cfg_hit ? front_start_len : f3_len;
  assign f3_bp_next = f3_cfg_hit ? front_start_bp : f3_bp;
  assign f3_event = f3_found && !f3_pass;
  assign f3_tok_int = f3_event && f3_ends;
  assign f3_tok_restart = f3_event && (f3_ends || f3_first_epoch);
  assign f3_tok_last = (act_stop ? f3_pos_word : (f3_word == LAST_WORD)) && (!f3_found || f3_pass);

  // One integration at a time, into an empty queue register, so that
  // entries keep their order.
  assign f3_int_ok = !int_pend && !front_q_busy;
  assign f3_req = f3_valid && !front_stall && (!f3_tok_int || f3_int_ok);
  assign f3_fire = f3_req && buf_rd_gnt;
  assign f3_done = f3_fire && (!f3_found || f3_pass);
  assign f_adv = (!f3_valid || f3_done) && !front_stall;
  assign start_borrow = f0_sum[WORD_W];

  // A START borrow takes one chip off, and an epoch takes 1023 off, which is
  // 1025 modulo 2^11.
  assign chip_term = front_start_step ? {CHIP_W{1'b1}} : {f3_found, {(CHIP_W - 3) {1'b0}}, f3_step};
  assign chip_sum = ripple_sum(
      {
        {(RIPPLE_W - CHIP_W) {1'b0}}, f3_chip
      },
      {
        {(RIPPLE_W - CHIP_W) {1'b0}}, chip_term
      },
      f3_found && !front_start_step
  );
  assign f3_chip_next = chip_sum[CHIP_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f3_chip  <= {CHIP_W{1'b0}};
      f3_epoch <= {EPOCH_W{1'b0}};
      f3_ms20  <= 5'd0;
      f3_len   <= 3'd0;
      f3_bp    <= 5'd0;
      f3_armed <= 1'b0;
      f3_pass  <= 1'b0;
      f3_cfg   <= CFG_NONE;
      int_pend <= 1'b0;
      int_cfg  <= 1'b0;
    end else begin
      // Loads while the front is empty
      if (front_row_load && front_row == 3'd1) begin
        f3_epoch <= front_row_rdata[PHASE_W-1:WORD_W];
      end
      if (front_row_load && front_row == 3'd2) begin
        f3_chip  <= front_row_rdata[10:0];
        f3_ms20  <= front_row_rdata[35:31];
        f3_len   <= front_row_rdata[38:36];
        f3_bp    <= front_row_rdata[43:39];
        f3_armed <= front_row_rdata[44];
      end
      if (front_start_setup) begin
        f3_chip  <= CHIP_LEN;
        f3_epoch <= {EPOCH_W{1'b1}};
        f3_ms20  <= MS20_LAST;
        f3_len   <= front_start_len;
        f3_bp    <= front_start_bp;
        f3_armed <= 1'b0;
      end
      if (front_start_step && start_borrow) begin
        f3_chip <= f3_chip_next;
      end
      if (front_go) begin
        f3_armed <= front_arm;
        f3_cfg   <= front_cfg;
        f3_pass  <= 1'b0;
      end

      // Word issue
      if (f3_fire) begin
        if (f3_event) begin
          f3_pass  <= 1'b1;
          f3_epoch <= f3_epoch_next;
          f3_ms20  <= f3_ms20_next;
          f3_len   <= f3_len_next;
          f3_bp    <= f3_bp_next;
          if (f3_cfg_hit) begin
            f3_armed <= 1'b0;
            f3_cfg   <= CFG_NONE;
          end
        end
        if (f3_done) begin
          f3_pass <= 1'b0;
          f3_chip <= f3_chip_next;
        end
      end

      // Integration waiting for its sums
      if (f3_fire && f3_tok_int) begin
        int_pend <= 1'b1;
        int_cfg  <= f3_cfg_hit;
      end else if (lane_int_valid) begin
        int_pend <= 1'b0;
      end
      if (front_clear) begin
        f3_pass  <= 1'b0;
        int_pend <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign corr_rd_req       = f3_req;
  assign corr_rd_addr      = {front_half, f3_word};

  assign front_adv         = f_adv;
  assign front_tok_valid   = f3_fire && !front_clear;
  assign front_tok_mask    = f3_mask;
  assign front_tok_last    = f3_tok_last;
  assign front_tok_int     = f3_tok_int;
  assign front_tok_restart = f3_tok_restart;
  assign front_int_pend    = int_pend;
  assign front_int_cfg     = int_cfg;
  assign front_empty       = !f0_valid && !f1_valid && !f3_valid;
  assign front_code_adv    = f3_done;
  assign front_code_step   = f3_step;
  assign front_frac_carry  = f0_sum[SUM_W-1:WORD_W];

  assign front_carr_scaled = carr_scaled;
  assign front_code_scaled = code_scaled;
  assign front_carr        = f0_carr;
  assign front_frac        = f0_frac;
  assign front_f0_valid    = f0_valid;
  assign front_f0_word     = f0_word;
  assign front_f3_valid    = f3_valid;
  assign front_f3_pass     = f3_pass;
  assign front_chip        = f3_chip;
  assign front_epoch       = f3_epoch;
  assign front_ms20        = f3_ms20;
  assign front_len         = f3_len;
  assign front_bp          = f3_bp;
  assign front_armed       = f3_armed;

endmodule
