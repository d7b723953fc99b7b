// =============================================================================
// ga_fft.v : shared transform engine
// =============================================================================

module ga_fft #(
    parameter integer LOG2N = 11
) (
    input  wire             clk,
    input  wire             rst_n,
    // program control
    input  wire             seq_fft_start,
    input  wire             seq_fft_code,
    input  wire             seq_abort,
    input  wire             seq_p20_grant,
    output wire             fft_busy,
    output wire             fft_done,
    output wire             fft_pass_done,
    output wire [      5:0] fft_pass_id,
    // replay stream
    output wire             fft_rep_start,
    input  wire             cap_rep_valid,
    input  wire [     15:0] cap_rep_a_re,
    input  wire [     15:0] cap_rep_a_im,
    input  wire [     15:0] cap_rep_b_re,
    input  wire [     15:0] cap_rep_b_im,
    // code stream
    output wire             fft_code_start,
    input  wire             code_smp_valid,
    input  wire [      1:0] code_smp,
    // code spectrum write
    output wire             fft_code_wr_en,
    output wire [LOG2N-2:0] fft_code_wr_addr,
    output wire [     47:0] fft_code_wr_data,
    output wire             fft_code_exp_valid,
    output wire [      6:0] fft_code_exp,
    // code operand read
    output wire             fft_code_rd_en,
    output wire [LOG2N-2:0] fft_code_rd_addr,
    input  wire [     47:0] code_rd_data,
    input  wire [      6:0] code_exp,
    // output stream
    output wire             fft_p20_start,
    output wire [      6:0] fft_cell_exp,
    output wire             fft_out_valid,
    output wire [LOG2N-2:0] fft_out_idx,
    output wire [     15:0] fft_out_a_re,
    output wire [     15:0] fft_out_a_im,
    output wire [     15:0] fft_out_b_re,
    output wire [     15:0] fft_out_b_im
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam integer WORD_W = LOG2N - 1;
  localparam integer ROW_W = LOG2N - 2;
  localparam integer POS_W = $clog2(LOG2N);
  localparam integer TW_K_W = GA_IDX_W - 1;
  localparam integer TW_SCALE = GA_LOG2N - LOG2N;
  localparam integer EXP_W = GA_EXP_W;

  localparam [WORD_W-1:0] WORD_LAST = {WORD_W{1'b1}};
  localparam [POS_W-1:0] POS_ZERO = {POS_W{1'b0}};
  localparam integer POS_TOP_I = LOG2N - 2;
  localparam integer POS_LAST_I = LOG2N - 1;
  localparam [POS_W-1:0] POS_TOP = POS_TOP_I[POS_W-1:0];
  localparam [POS_W-1:0] POS_LAST = POS_LAST_I[POS_W-1:0];

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  localparam integer PASS_MID_I = LOG2N - 1;
  localparam integer PASS_LAST_I = 2 * LOG2N - 2;
  localparam [GA_PASS_W-1:0] PASS_MID = PASS_MID_I[GA_PASS_W-1:0];
  localparam [GA_PASS_W-1:0] PASS_LAST = PASS_LAST_I[GA_PASS_W-1:0];
  localparam [GA_PASS_W-1:0] CODE_STAGES = LOG2N[GA_PASS_W-1:0];
  localparam [GA_PASS_W-1:0] CODE_LAST = GA_PASS_CODE_LOAD + CODE_STAGES;

  localparam [1:0] RULE_NONE = 2'd0;
  localparam [1:0] RULE_PLAIN = 2'd1;
  localparam [1:0] RULE_P10 = 2'd2;
  localparam [1:0] RULE_CODE = 2'd3;

  // ---------------------------------------------------------------------------
  // Controller states
  // ---------------------------------------------------------------------------
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_STREAM = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_GRANT = 3'd4;

  // ---------------------------------------------------------------------------
  // Word order
  // ---------------------------------------------------------------------------
  // Pair q of a stage whose partner words differ in word bit pos is {j, j with
  // bit pos set}, with j the index q and a zero inserted at pos. Word sel of
  // the pair is the one in bank sel, so reads and writes alternate banks.
  function [WORD_W-1:0] low_word;
    input [ROW_W-1:0] pair;
    input [POS_W-1:0] pos;
    reg [WORD_W-1:0] wide;
    reg [WORD_W-1:0] keep;
    begin
      wide     = {1'b0, pair};
      keep     = ~({WORD_W{1'b1}} << pos);
      low_word = (wide & keep) | ((wide & ~keep) << 1);
    end
  endfunction

  function [WORD_W-1:0] pair_word;
    input [ROW_W-1:0] pair;
    input [POS_W-1:0] pos;
    input sel;
    begin
      pair_word = low_word(pair, pos) | ({{(WORD_W - 1) {1'b0}}, sel ^ (^pair)} << pos);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  reg  [          2:0] ctl_state;
  reg                  ctl_code;
  reg  [GA_PASS_W-1:0] ctl_pass;
  reg  [    EXP_W-1:0] ctl_exp;
  reg  [   WORD_W-1:0] ctl_rd_cnt;
  reg                  ctl_rd_skip;
  reg  [   WORD_W-1:0] ctl_tag_cnt;
  reg  [   WORD_W-1:0] ctl_ret_cnt;

  // pass mode, decoded once per pass
  reg                  md_load;
  reg                  md_fwd;
  reg                  md_p10;
  reg                  md_code11;
  reg                  md_p20;
  reg                  md_pair_in;
  reg                  md_pair_out;
  reg                  md_bank_wr;
  reg  [          1:0] md_rule;
  reg  [    POS_W-1:0] md_pos;
  reg  [    POS_W-1:0] md_tw_shift;

  // bank requests
  reg                  rd_en_s0;
  reg                  rd_bank_s0;
  reg  [    ROW_W-1:0] rd_row_s0;
  reg                  wr_en_s10;
  reg                  wr_bank_s10;
  reg  [    ROW_W-1:0] wr_row_s10;

  // pulses and outputs
  reg                  ctl_done_s11;
  reg                  ctl_pass_end;
  reg                  ctl_shift_s1;
  reg                  ctl_shift_s2;
  reg                  ctl_done;
  reg                  ctl_code_exp_vld;
  reg                  ctl_rep_start;
  reg                  ctl_code_start;
  reg                  ctl_p20_start;
  reg  [    EXP_W-1:0] ctl_cell_exp;
  reg                  ctl_code_wr_en;
  reg  [   WORD_W-1:0] ctl_code_wr_addr;
  reg                  ctl_code_rd_en;
  reg  [   WORD_W-1:0] ctl_code_rd_addr;
  reg  [   TW_K_W-1:0] tw_k_s3;

  wire                 dp_tok_s2;
  wire                 dp_ret_ev;
  wire [         63:0] dp_wr_data_s10;
  wire                 dp_out_vld_s9;
  wire [         31:0] dp_out_a_s9;
  wire [         31:0] dp_out_b_s9;
  wire [          2:0] bf_shift;
  wire [         15:0] tw_re_s5;
  wire [         15:0] tw_im_s5;

  wire                 ctl_abort = seq_abort;
  wire                 ctl_last_pass = ctl_code ? (ctl_pass == CODE_LAST) : (ctl_pass == PASS_LAST);
  wire [GA_PASS_W-1:0] ctl_next_pass = ctl_pass + 1'b1;

  // ---------------------------------------------------------------------------
  // Stream intake
  // ---------------------------------------------------------------------------
  wire                 ctl_stream = (ctl_state == ST_STREAM);
  wire                 rep_take = ctl_stream & ~ctl_code & cap_rep_valid;
  wire                 load_take = ctl_stream & ctl_code & code_smp_valid;

  // ---------------------------------------------------------------------------
  // Pass decode
  // ---------------------------------------------------------------------------
  reg  [GA_PASS_W-1:0] dc_pass;
  reg                  dc_p0;
  reg                  dc_load;
  reg                  dc_fwd;
  reg                  dc_p10;
  reg                  dc_code11;
  reg                  dc_p20;
  reg                  dc_plain;
  reg  [          1:0] dc_rule;
  reg  [    POS_W-1:0] dc_pos;
  reg  [    POS_W-1:0] dc_tw_shift;
  reg  [    POS_W-1:0] dc_stage;

  always @(*) begin
    dc_pass     = (ctl_state == ST_IDLE) ? (seq_fft_code ? GA_PASS_CODE_LOAD : GA_PASS_P0)
                : ctl_next_pass;
    dc_p0 = 1'b0;
    dc_load = 1'b0;
    dc_fwd = 1'b0;
    dc_p10 = 1'b0;
    dc_code11 = 1'b0;
    dc_p20 = 1'b0;
    dc_plain = 1'b0;
    dc_rule = RULE_PLAIN;
    dc_pos = POS_ZERO;
    dc_tw_shift = POS_ZERO;
    dc_stage = POS_ZERO;
    if (dc_pass >= GA_PASS_CODE_LOAD) begin
      dc_stage = dc_pass[POS_W-1:0] - GA_PASS_CODE_LOAD[POS_W-1:0];
      if (dc_pass == GA_PASS_CODE_LOAD) begin
        dc_load = 1'b1;
        dc_rule = RULE_NONE;
      end else if (dc_pass == CODE_LAST) begin
        dc_code11   = 1'b1;
        dc_fwd      = 1'b1;
        dc_rule     = RULE_CODE;
        dc_tw_shift = POS_LAST;
      end else begin
        dc_plain    = 1'b1;
        dc_fwd      = 1'b1;
        dc_pos      = POS_LAST - dc_stage;
        dc_tw_shift = dc_stage - 1'b1;
      end
    end else if (dc_pass == GA_PASS_P0) begin
      dc_p0   = 1'b1;
      dc_fwd  = 1'b1;
      dc_rule = RULE_NONE;
      dc_pos  = POS_TOP;
    end else if (dc_pass < PASS_MID) begin
      dc_plain    = 1'b1;
      dc_fwd      = 1'b1;
      dc_pos      = POS_TOP - dc_pass[POS_W-1:0];
      dc_tw_shift = dc_pass[POS_W-1:0];
    end else if (dc_pass == PASS_MID) begin
      dc_p10  = 1'b1;
      dc_rule = RULE_P10;
    end else if (dc_pass == PASS_LAST) begin
      dc_p20 = 1'b1;
      dc_pos = POS_TOP;
    end else begin
      dc_stage    = dc_pass[POS_W-1:0] - PASS_MID[POS_W-1:0];
      dc_plain    = 1'b1;
      dc_pos      = dc_stage - 1'b1;
      dc_tw_shift = POS_LAST - dc_stage;
    end
  end

  // ---------------------------------------------------------------------------
  // Program and pass sequencing
  // ---------------------------------------------------------------------------
  wire ctl_begin = (ctl_state == ST_IDLE) & seq_fft_start;
  wire ctl_advance = ctl_pass_end & ~ctl_last_pass;
  wire ctl_rd_issue = (ctl_state == ST_RUN) & ~(md_p10 & ctl_rd_skip);
  wire ctl_stream_last = (rep_take | load_take) & (ctl_rd_cnt == WORD_LAST);
  wire ctl_ret_last = dp_ret_ev & (ctl_ret_cnt == WORD_LAST);
  wire ctl_grant_ok = seq_p20_grant & ~ctl_pass_end & ~ctl_shift_s1 & ~ctl_shift_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_state   <= ST_IDLE;
      ctl_code    <= 1'b0;
      ctl_pass    <= {GA_PASS_W{1'b0}};
      ctl_rd_cnt  <= {WORD_W{1'b0}};
      ctl_rd_skip <= 1'b0;
      md_load     <= 1'b0;
      md_fwd      <= 1'b0;
      md_p10      <= 1'b0;
      md_code11   <= 1'b0;
      md_p20      <= 1'b0;
      md_pair_in  <= 1'b0;
      md_pair_out <= 1'b0;
      md_bank_wr  <= 1'b0;
      md_rule     <= RULE_NONE;
      md_pos      <= POS_ZERO;
      md_tw_shift <= POS_ZERO;
    end else if (ctl_abort) begin
      ctl_state   <= ST_IDLE;
      ctl_rd_cnt  <= {WORD_W{1'b0}};
      ctl_rd_skip <= 1'b0;
      md_load     <= 1'b0;
      md_p10      <= 1'b0;
      md_code11   <= 1'b0;
      md_p20      <= 1'b0;
      md_pair_in  <= 1'b0;
      md_pair_out <= 1'b0;
      md_bank_wr  <= 1'b0;
    end else begin
      if (ctl_begin | ctl_advance) begin
        ctl_pass    <= dc_pass;
        md_load     <= dc_load;
        md_fwd      <= dc_fwd;
        md_p10      <= dc_p10;
        md_code11   <= dc_code11;
        md_p20      <= dc_p20;
        md_pair_in  <= dc_plain | dc_p20;
        md_pair_out <= dc_plain | dc_p0;
        md_bank_wr  <= dc_plain | dc_p0 | dc_load | dc_p10;
        md_rule     <= dc_rule;
        md_pos      <= dc_pos;
        md_tw_shift <= dc_tw_shift;
      end
      if (ctl_rd_issue | rep_take | load_take) begin
        ctl_rd_cnt <= ctl_rd_cnt + 1'b1;
      end
      ctl_rd_skip <= (ctl_state == ST_RUN) & ~ctl_rd_skip;
      case (ctl_state)
        ST_IDLE: begin
          if (seq_fft_start) begin
            ctl_state <= ST_STREAM;
            ctl_code  <= seq_fft_code;
          end
        end
        ST_STREAM: begin
          if (ctl_stream_last) begin
            ctl_state <= ST_WAIT;
          end
        end
        ST_RUN: begin
          if (ctl_rd_issue & (ctl_rd_cnt == WORD_LAST)) begin
            ctl_state <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (ctl_pass_end) begin
            ctl_state <= ctl_last_pass ? ST_IDLE : dc_p20 ? ST_GRANT : ST_RUN;
          end
        end
        ST_GRANT: begin
          if (ctl_grant_ok) begin
            ctl_state <= ST_RUN;
          end
        end
        default: ctl_state <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Bank reads
  // ---------------------------------------------------------------------------
  wire [ POS_W-1:0] rd_pos = md_pair_in ? md_pos : POS_ZERO;
  wire [WORD_W-1:0] rd_word = pair_word(ctl_rd_cnt[WORD_W-1:1], rd_pos, ctl_rd_cnt[0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_s0   <= 1'b0;
      rd_bank_s0 <= 1'b0;
      rd_row_s0  <= {ROW_W{1'b0}};
    end else begin
      rd_en_s0 <= ctl_rd_issue & ~ctl_abort;
      if (ctl_rd_issue) begin
        rd_bank_s0 <= ^rd_word;
        rd_row_s0  <= rd_word[WORD_W-1:1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Butterfly tags, twiddle index and code operand reads
  // ---------------------------------------------------------------------------
  // The tag counter numbers the word tokens at s2. In a butterfly pass token
  // t is butterfly t, whose point a is x = 2 * low_word + t[0]. The twiddle
  // index is x shifted left and taken modulo the half table, so the top bit
  // of the shifted value is dropped.
  wire [  WORD_W-1:0] tag_low = low_word(ctl_tag_cnt[WORD_W-1:1], md_pos);
  wire [   LOG2N-1:0] tag_x = {tag_low, ctl_tag_cnt[0]};
  wire [   LOG2N-1:0] tag_k_wide = tag_x << md_tw_shift;
  wire [TW_K_W-1:0] tag_k = {tag_k_wide[WORD_W-1:0], {TW_SCALE{1'b0}}};
  wire [  WORD_W-1:0] tag_code_word = pair_word(ctl_tag_cnt[WORD_W-1:1], POS_ZERO, ctl_tag_cnt[0]);
  wire tag_unused = tag_k_wide[LOG2N-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_tag_cnt      <= {WORD_W{1'b0}};
      ctl_code_rd_en   <= 1'b0;
      ctl_code_rd_addr <= {WORD_W{1'b0}};
      tw_k_s3          <= {TW_K_W{1'b0}};
    end else if (ctl_abort) begin
      ctl_tag_cnt    <= {WORD_W{1'b0}};
      ctl_code_rd_en <= 1'b0;
    end else begin
      if (dp_tok_s2) begin
        ctl_tag_cnt <= ctl_tag_cnt + 1'b1;
      end
      ctl_code_rd_en <= dp_tok_s2 & md_p10;
      if (dp_tok_s2 & md_p10) begin
        ctl_code_rd_addr <= tag_code_word;
      end
      tw_k_s3 <= tag_k;
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement: bank writes, code spectrum writes, output beats
  // ---------------------------------------------------------------------------
  wire [POS_W-1:0] ret_pos = md_pair_out ? md_pos : POS_ZERO;
  wire [WORD_W-1:0] ret_word = md_load ? ctl_ret_cnt : pair_word(
      ctl_ret_cnt[WORD_W-1:1], ret_pos, ctl_ret_cnt[0]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_ret_cnt      <= {WORD_W{1'b0}};
      wr_en_s10        <= 1'b0;
      wr_bank_s10      <= 1'b0;
      wr_row_s10       <= {ROW_W{1'b0}};
      ctl_code_wr_en   <= 1'b0;
      ctl_code_wr_addr <= {WORD_W{1'b0}};
    end else if (ctl_abort) begin
      ctl_ret_cnt    <= {WORD_W{1'b0}};
      wr_en_s10      <= 1'b0;
      ctl_code_wr_en <= 1'b0;
    end else begin
      wr_en_s10      <= dp_ret_ev & md_bank_wr;
      ctl_code_wr_en <= dp_ret_ev & md_code11;
      if (dp_ret_ev) begin
        ctl_ret_cnt      <= ctl_ret_cnt + 1'b1;
        wr_bank_s10      <= ^ret_word;
        wr_row_s10       <= ret_word[WORD_W-1:1];
        ctl_code_wr_addr <= ret_word;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass end, exponent and pulses
  // ---------------------------------------------------------------------------
  // The pass end follows the last write by one cycle. The shift of the next
  // pass is ready two cycles later and is then added to the exponent.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_done_s11     <= 1'b0;
      ctl_pass_end     <= 1'b0;
      ctl_shift_s1     <= 1'b0;
      ctl_shift_s2     <= 1'b0;
      ctl_done         <= 1'b0;
      ctl_code_exp_vld <= 1'b0;
      ctl_rep_start    <= 1'b0;
      ctl_code_start   <= 1'b0;
      ctl_p20_start    <= 1'b0;
      ctl_exp          <= {EXP_W{1'b0}};
      ctl_cell_exp     <= {EXP_W{1'b0}};
    end else if (ctl_abort) begin
      ctl_done_s11     <= 1'b0;
      ctl_pass_end     <= 1'b0;
      ctl_shift_s1     <= 1'b0;
      ctl_shift_s2     <= 1'b0;
      ctl_done         <= 1'b0;
      ctl_code_exp_vld <= 1'b0;
      ctl_rep_start    <= 1'b0;
      ctl_code_start   <= 1'b0;
      ctl_p20_start    <= 1'b0;
    end else begin
      ctl_done_s11     <= ctl_ret_last;
      ctl_pass_end     <= ctl_done_s11;
      ctl_shift_s1     <= ctl_pass_end & ~ctl_last_pass;
      ctl_shift_s2     <= ctl_shift_s1;
      ctl_done         <= ctl_done_s11 & ctl_last_pass;
      ctl_code_exp_vld <= ctl_done_s11 & ctl_last_pass & ctl_code;
      ctl_rep_start    <= ctl_begin & ~seq_fft_code;
      ctl_code_start   <= ctl_begin & seq_fft_code;
      ctl_p20_start    <= (ctl_state == ST_GRANT) & ctl_grant_ok;
      if (ctl_begin) begin
        ctl_exp <= seq_fft_code ? {EXP_W{1'b0}} : code_exp;
      end else if (ctl_shift_s2) begin
        ctl_exp <= ctl_exp + {{(EXP_W - GA_SHIFT_W) {1'b0}}, bf_shift};
      end
      if ((ctl_state == ST_GRANT) & ctl_grant_ok) begin
        ctl_cell_exp <= ctl_exp;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Reads and writes never meet in one bank, because reads alternate banks
  // and every write lands an odd number of cycles after the read of its word.
  wire        bank0_rd = rd_en_s0 & ~rd_bank_s0;
  wire        bank1_rd = rd_en_s0 & rd_bank_s0;
  wire        bank0_wr = wr_en_s10 & ~wr_bank_s10;
  wire        bank1_wr = wr_en_s10 & wr_bank_s10;
  wire [63:0] bank0_rdata;
  wire [63:0] bank1_rdata;

  ga_sram_1p #(
      .AW(LOG2N - 2),
      .DW(GA_FFT_ROW_W)
  ) u_bank0 (
      .clk      (clk),
      .ram_en   (bank0_rd | bank0_wr),
      .ram_we   (bank0_wr),
      .ram_addr (bank0_wr ? wr_row_s10 : rd_row_s0),
      .ram_wdata(dp_wr_data_s10),
      .ram_rdata(bank0_rdata)
  );

  ga_sram_1p #(
      .AW(LOG2N - 2),
      .DW(GA_FFT_ROW_W)
  ) u_bank1 (
      .clk      (clk),
      .ram_en   (bank1_rd | bank1_wr),
      .ram_we   (bank1_wr),
      .ram_addr (bank1_wr ? wr_row_s10 : rd_row_s0),
      .ram_wdata(dp_wr_data_s10),
      .ram_rdata(bank1_rdata)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  ga_fft_tw u_tw (
      .clk     (clk),
      .tw_fwd  (md_fwd),
      .tw_k_s3 (tw_k_s3),
      .tw_re_s5(tw_re_s5),
      .tw_im_s5(tw_im_s5)
  );

  ga_fft_dp u_dp (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_clear    (ctl_abort),
      .md_fwd      (md_fwd),
      .md_p10      (md_p10),
      .md_code11   (md_code11),
      .md_pair_in  (md_pair_in),
      .md_pair_out (md_pair_out),
      .md_p20      (md_p20),
      .dp_shift    (bf_shift),
      .rd_en_s0    (rd_en_s0),
      .rd_bank_s0  (rd_bank_s0),
      .bank0_rdata (bank0_rdata),
      .bank1_rdata (bank1_rdata),
      .rep_take    (rep_take),
      .rep_a_re    (cap_rep_a_re),
      .rep_a_im    (cap_rep_a_im),
      .rep_b_re    (cap_rep_b_re),
      .rep_b_im    (cap_rep_b_im),
      .load_take   (load_take),
      .load_chips  (code_smp),
      .tag_half_s2 (ctl_tag_cnt[0]),
      .tag_swap_s2 (^ctl_tag_cnt[WORD_W-1:1]),
      .tw_re_s5    (tw_re_s5),
      .tw_im_s5    (tw_im_s5),
      .code_rd_data(code_rd_data),
      .tok_s2      (dp_tok_s2),
      .ret_ev      (dp_ret_ev),
      .wr_data_s10 (dp_wr_data_s10),
      .out_vld_s9  (dp_out_vld_s9),
      .out_a_s9    (dp_out_a_s9),
      .out_b_s9    (dp_out_b_s9)
  );

  ga_fft_bfp u_bfp (
      .clk        (clk),
      .rst_n      (rst_n),
      .bf_clear   (ctl_abort),
      .bf_wr      (wr_en_s10),
      .bf_wr_data (dp_wr_data_s10),
      .bf_pass_end(ctl_pass_end),
      .bf_rule    (md_rule),
      .bf_shift   (bf_shift)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign fft_busy           = (ctl_state != ST_IDLE);
  assign fft_done           = ctl_done;
  assign fft_pass_done      = ctl_pass_end;
  assign fft_pass_id        = ctl_pass;
  assign fft_rep_start      = ctl_rep_start;
  assign fft_code_start     = ctl_code_start;
  assign fft_code_wr_en     = ctl_code_wr_en;
  assign fft_code_wr_addr   = ctl_code_wr_addr;
  assign fft_code_wr_data   = dp_wr_data_s10[GA_CODE_ROW_W-1:0];
  assign fft_code_exp_valid = ctl_code_exp_vld;
  assign fft_code_exp       = ctl_exp;
  assign fft_code_rd_en     = ctl_code_rd_en;
  assign fft_code_rd_addr   = ctl_code_rd_addr;
  assign fft_p20_start      = ctl_p20_start;
  assign fft_cell_exp       = ctl_cell_exp;
  assign fft_out_valid      = dp_out_vld_s9;
  assign fft_out_idx        = ctl_ret_cnt;
  assign fft_out_a_re       = dp_out_a_s9[15:0];
  assign fft_out_a_im       = dp_out_a_s9[31:16];
  assign fft_out_b_re       = dp_out_b_s9[15:0];
  assign fft_out_b_im       = dp_out_b_s9[31:16];

endmodule
