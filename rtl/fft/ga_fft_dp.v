// =============================================================================
// ga_fft_dp.v : butterfly datapath, operand and result staging
// =============================================================================

module ga_fft_dp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        dp_clear,
    // pass mode
    input  wire        md_fwd,
    input  wire        md_p10,
    input  wire        md_code11,
    input  wire        md_pair_in,
    input  wire        md_pair_out,
    input  wire        md_p20,
    input  wire [ 2:0] dp_shift,
    // bank reads
    input  wire        rd_en_s0,
    input  wire        rd_bank_s0,
    input  wire [63:0] bank0_rdata,
    input  wire [63:0] bank1_rdata,
    // replay and code streams
    input  wire        rep_take,
    input  wire [15:0] rep_a_re,
    input  wire [15:0] rep_a_im,
    input  wire [15:0] rep_b_re,
    input  wire [15:0] rep_b_im,
    input  wire        load_take,
    input  wire [ 1:0] load_chips,
    // token tags and operands
    input  wire        tag_half_s2,
    input  wire        tag_swap_s2,
    input  wire [15:0] tw_re_s5,
    input  wire [15:0] tw_im_s5,
    input  wire [47:0] code_rd_data,
    // results
    output wire        tok_s2,
    output wire        ret_ev,
    output wire [63:0] wr_data_s10,
    output wire        out_vld_s9,
    output wire [31:0] out_a_s9,
    output wire [31:0] out_b_s9
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes and helpers
  // ---------------------------------------------------------------------------
  localparam integer PT_W = 2 * GA_PT_W;
  localparam integer WD_W = GA_FFT_ROW_W;
  localparam integer CS_PT_W = 2 * GA_CS_W;
  localparam signed [GA_PT_W-1:0] CS_HI = GA_CS_MAX[GA_PT_W-1:0];
  localparam signed [GA_PT_W-1:0] CS_LO = -CS_HI;
  localparam [GA_PT_W-1:0] CODE_POS = GA_CODE_AMP[GA_PT_W-1:0];
  localparam [GA_PT_W-1:0] CODE_NEG = -CODE_POS;

  // rnd(v, sh) on one component, ties to even. The value is shifted first and
  // then incremented when the dropped part is over one half, or exactly one
  // half with an odd quotient.
  function [GA_PT_W-1:0] rnd_comp;
    input [GA_PT_W-1:0] value;
    input [GA_SHIFT_W-1:0] shift;
    reg [GA_PT_W-1:0] quot;
    reg [GA_PT_W-1:0] half;
    reg guard;
    reg sticky;
    begin
      quot = $signed(value) >>> shift;
      half = (shift == {GA_SHIFT_W{1'b0}}) ? {GA_PT_W{1'b0}}
           : ({{(GA_PT_W - 1) {1'b0}}, 1'b1} << (shift - 1'b1));
      guard = |(value & half);
      sticky = |(value & (half - 1'b1));
      rnd_comp = quot + {{(GA_PT_W - 1) {1'b0}}, guard & (sticky | quot[0])};
    end
  endfunction

  // Clip to the code spectrum range and keep 12 bits
  function [GA_CS_W-1:0] clip_comp;
    input [GA_PT_W-1:0] value;
    reg signed [GA_PT_W-1:0] sv;
    begin
      sv = value;
      clip_comp = (sv > CS_HI) ? CS_HI[GA_CS_W-1:0]
                : (sv < CS_LO) ? CS_LO[GA_CS_W-1:0] : sv[GA_CS_W-1:0];
    end
  endfunction

  // Conjugate of the clipped point, as {im, re}
  function [CS_PT_W-1:0] code_point;
    input [PT_W-1:0] value;
    reg [GA_CS_W-1:0] cre;
    reg [GA_CS_W-1:0] cim;
    begin
      cre        = clip_comp(value[GA_PT_W-1:0]);
      cim        = clip_comp(value[PT_W-1:GA_PT_W]);
      code_point = {-cim, cre};
    end
  endfunction

  // Component-wise sum and difference of points
  function [PT_W-1:0] pt_add;
    input [PT_W-1:0] lhs;
    input [PT_W-1:0] rhs;
    begin
      pt_add = {lhs[PT_W-1:GA_PT_W] + rhs[PT_W-1:GA_PT_W], lhs[GA_PT_W-1:0] + rhs[GA_PT_W-1:0]};
    end
  endfunction

  function [PT_W-1:0] pt_sub;
    input [PT_W-1:0] lhs;
    input [PT_W-1:0] rhs;
    begin
      pt_sub = {lhs[PT_W-1:GA_PT_W] - rhs[PT_W-1:GA_PT_W], lhs[GA_PT_W-1:0] - rhs[GA_PT_W-1:0]};
    end
  endfunction

  // Code spectrum point to a 16-bit multiplier operand
  function [PT_W-1:0] cs_operand;
    input [CS_PT_W-1:0] value;
    begin
      cs_operand = {
        {(GA_PT_W - GA_CS_W) {value[CS_PT_W-1]}},
        value[CS_PT_W-1:GA_CS_W],
        {(GA_PT_W - GA_CS_W) {value[GA_CS_W-1]}},
        value[GA_CS_W-1:0]
      };
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Token pipeline
  // ---------------------------------------------------------------------------
  // A token marks a word (s2 to s4), a butterfly (s5 to s9) or a code product
  // (s6 to s8). In P10 one word token becomes two product tokens at s6.
  reg  rd_en_s1;
  reg  rd_bank_s1;
  reg  dp_tok_s2;
  reg  dp_tok_s3;
  reg  dp_tok_s4;
  reg  dp_tok_s5;
  reg  dp_tok_s6;
  reg  dp_tok_s7;
  reg  dp_tok_s8;
  reg  dp_tok_s9;
  reg  dp_p10v_s5;
  reg  dp_half_s3;
  reg  dp_half_s4;
  reg  dp_half_s5;
  reg  dp_half_s6;
  reg  dp_half_s7;
  reg  dp_half_s8;
  reg  dp_half_s9;
  reg  dp_swap_s3;
  reg  dp_swap_s4;
  reg  dp_swap_s5;
  reg  dp_swap_s6;
  reg  dp_swap_s7;
  reg  dp_swap_s8;
  reg  dp_swap_s9;
  reg  dp_swap_s10;
  reg  dp_pend_s10;
  reg  dp_out_s9;

  wire dp_bf1_s9 = dp_tok_s9 & md_pair_out & dp_half_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_s1    <= 1'b0;
      rd_bank_s1  <= 1'b0;
      dp_tok_s2   <= 1'b0;
      dp_tok_s3   <= 1'b0;
      dp_tok_s4   <= 1'b0;
      dp_tok_s5   <= 1'b0;
      dp_tok_s6   <= 1'b0;
      dp_tok_s7   <= 1'b0;
      dp_tok_s8   <= 1'b0;
      dp_tok_s9   <= 1'b0;
      dp_p10v_s5  <= 1'b0;
      dp_half_s3  <= 1'b0;
      dp_half_s4  <= 1'b0;
      dp_half_s5  <= 1'b0;
      dp_half_s6  <= 1'b0;
      dp_half_s7  <= 1'b0;
      dp_half_s8  <= 1'b0;
      dp_half_s9  <= 1'b0;
      dp_swap_s3  <= 1'b0;
      dp_swap_s4  <= 1'b0;
      dp_swap_s5  <= 1'b0;
      dp_swap_s6  <= 1'b0;
      dp_swap_s7  <= 1'b0;
      dp_swap_s8  <= 1'b0;
      dp_swap_s9  <= 1'b0;
      dp_swap_s10 <= 1'b0;
      dp_pend_s10 <= 1'b0;
      dp_out_s9   <= 1'b0;
    end else if (dp_clear) begin
      rd_en_s1    <= 1'b0;
      rd_bank_s1  <= 1'b0;
      dp_tok_s2   <= 1'b0;
      dp_tok_s3   <= 1'b0;
      dp_tok_s4   <= 1'b0;
      dp_tok_s5   <= 1'b0;
      dp_tok_s6   <= 1'b0;
      dp_tok_s7   <= 1'b0;
      dp_tok_s8   <= 1'b0;
      dp_tok_s9   <= 1'b0;
      dp_p10v_s5  <= 1'b0;
      dp_half_s3  <= 1'b0;
      dp_half_s4  <= 1'b0;
      dp_half_s5  <= 1'b0;
      dp_half_s6  <= 1'b0;
      dp_half_s7  <= 1'b0;
      dp_half_s8  <= 1'b0;
      dp_half_s9  <= 1'b0;
      dp_swap_s3  <= 1'b0;
      dp_swap_s4  <= 1'b0;
      dp_swap_s5  <= 1'b0;
      dp_swap_s6  <= 1'b0;
      dp_swap_s7  <= 1'b0;
      dp_swap_s8  <= 1'b0;
      dp_swap_s9  <= 1'b0;
      dp_swap_s10 <= 1'b0;
      dp_pend_s10 <= 1'b0;
      dp_out_s9   <= 1'b0;
    end else begin
      rd_en_s1    <= rd_en_s0;
      rd_bank_s1  <= rd_bank_s0;
      dp_tok_s2   <= rd_en_s1 | rep_take;
      dp_tok_s3   <= dp_tok_s2;
      dp_tok_s4   <= dp_tok_s3;
      dp_tok_s5   <= dp_tok_s4;
      dp_tok_s6   <= dp_tok_s5 | dp_p10v_s5;
      dp_tok_s7   <= dp_tok_s6;
      dp_tok_s8   <= dp_tok_s7;
      dp_tok_s9   <= dp_tok_s8 & (~md_p10 | dp_half_s8);
      dp_p10v_s5  <= dp_tok_s5 & md_p10;
      dp_half_s3  <= tag_half_s2;
      dp_half_s4  <= dp_half_s3;
      dp_half_s5  <= dp_half_s4;
      dp_half_s6  <= md_p10 ? dp_p10v_s5 : dp_half_s5;
      dp_half_s7  <= dp_half_s6;
      dp_half_s8  <= dp_half_s7;
      dp_half_s9  <= dp_half_s8;
      dp_swap_s3  <= tag_swap_s2;
      dp_swap_s4  <= dp_swap_s3;
      dp_swap_s5  <= dp_swap_s4;
      dp_swap_s6  <= dp_swap_s5;
      dp_swap_s7  <= dp_swap_s6;
      dp_swap_s8  <= dp_swap_s7;
      dp_swap_s9  <= dp_swap_s8;
      dp_swap_s10 <= dp_swap_s9;
      dp_pend_s10 <= dp_bf1_s9;
      dp_out_s9   <= dp_tok_s8 & md_p20;
    end
  end

  assign tok_s2 = dp_tok_s2;

  // ---------------------------------------------------------------------------
  // s2: registered bank output or replay beat
  // ---------------------------------------------------------------------------
  reg [WD_W-1:0] dp_word_s2;

  always @(posedge clk) begin
    if (rep_take) begin
      dp_word_s2 <= {rep_b_im, rep_b_re, rep_a_im, rep_a_re};
    end else begin
      dp_word_s2 <= rd_bank_s1 ? bank1_rdata : bank0_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // s3: input shift
  // ---------------------------------------------------------------------------
  reg [WD_W-1:0] dp_word_s3;

  always @(posedge clk) begin
    dp_word_s3 <= {
      rnd_comp(dp_word_s2[63:48], dp_shift),
      rnd_comp(dp_word_s2[47:32], dp_shift),
      rnd_comp(dp_word_s2[31:16], dp_shift),
      rnd_comp(dp_word_s2[15:0], dp_shift)
    };
  end

  // ---------------------------------------------------------------------------
  // s4: word hold
  // ---------------------------------------------------------------------------
  // In a pair the first word waits here for the second, and the upper point
  // of the second word is kept for the second butterfly.
  reg [WD_W-1:0] dp_hold_s4;
  reg [PT_W-1:0] dp_hi2_s4;

  always @(posedge clk) begin
    if (dp_tok_s3 & (~md_pair_in | ~dp_half_s3)) begin
      dp_hold_s4 <= dp_word_s3;
    end
    if (dp_tok_s3 & md_pair_in & dp_half_s3) begin
      dp_hi2_s4 <= dp_word_s3[WD_W-1:PT_W];
    end
  end

  // ---------------------------------------------------------------------------
  // s5: butterfly operands
  // ---------------------------------------------------------------------------
  wire [PT_W-1:0] dp_first = ~md_pair_in ? dp_hold_s4[PT_W-1:0]
                           : dp_half_s4 ? dp_hold_s4[WD_W-1:PT_W] : dp_hold_s4[PT_W-1:0];
  wire [PT_W-1:0] dp_second = ~md_pair_in ? dp_hold_s4[WD_W-1:PT_W]
                            : dp_half_s4 ? dp_hi2_s4 : dp_word_s3[PT_W-1:0];
  wire dp_xch = md_pair_in & dp_swap_s4;

  reg [PT_W-1:0] dp_a_s5;
  reg [PT_W-1:0] dp_b_s5;

  // The operands load on every cycle. In P10 the word stays in dp_hold_s4
  // for both product cycles, because words arrive every second cycle.
  always @(posedge clk) begin
    dp_a_s5 <= dp_xch ? dp_second : dp_first;
    dp_b_s5 <= dp_xch ? dp_first : dp_second;
  end

  // ---------------------------------------------------------------------------
  // s6: butterfly sum and multiplier operands
  // ---------------------------------------------------------------------------
  wire [PT_W-1:0] dp_sum = pt_add(dp_a_s5, dp_b_s5);
  wire [PT_W-1:0] dp_dif = pt_sub(dp_a_s5, dp_b_s5);

  reg [PT_W-1:0] dp_x_s6;
  reg [CS_PT_W-1:0] dp_cs_hi_s6;

  wire [PT_W-1:0] dp_d_s5 = md_p10 ? (dp_tok_s5 ? dp_sum : dp_dif) : md_fwd ? dp_dif : dp_b_s5;
  wire [PT_W-1:0] dp_cs_lo = cs_operand(code_rd_data[CS_PT_W-1:0]);
  wire [PT_W-1:0] dp_cs_hi = cs_operand(dp_cs_hi_s6);
  wire [PT_W-1:0] dp_w_s5 = ~md_p10 ? {tw_im_s5, tw_re_s5} : dp_tok_s5 ? dp_cs_lo : dp_cs_hi;

  always @(posedge clk) begin
    dp_x_s6     <= md_fwd ? dp_sum : dp_a_s5;
    dp_cs_hi_s6 <= code_rd_data[2*CS_PT_W-1:CS_PT_W];
  end

  // ---------------------------------------------------------------------------
  // s6 to s8: complex multiplier
  // ---------------------------------------------------------------------------
  wire [GA_PT_W-1:0] dp_z_re_s8;
  wire [GA_PT_W-1:0] dp_z_im_s8;

  ga_fft_cmul u_cmul (
      .clk       (clk),
      .cm_code   (md_p10),
      .cm_d_re_s5(dp_d_s5[GA_PT_W-1:0]),
      .cm_d_im_s5(dp_d_s5[PT_W-1:GA_PT_W]),
      .cm_w_re_s5(dp_w_s5[GA_PT_W-1:0]),
      .cm_w_im_s5(dp_w_s5[PT_W-1:GA_PT_W]),
      .cm_z_re_s8(dp_z_re_s8),
      .cm_z_im_s8(dp_z_im_s8)
  );

  // In P10 the x line is idle, so dp_x_s8 holds the first product of a word
  // for one cycle, and it meets the second product at the post-adder.
  wire [PT_W-1:0] dp_z = {dp_z_im_s8, dp_z_re_s8};

  reg  [PT_W-1:0] dp_x_s7;
  reg  [PT_W-1:0] dp_x_s8;

  always @(posedge clk) begin
    dp_x_s7 <= dp_x_s6;
    dp_x_s8 <= md_p10 ? dp_z : dp_x_s7;
  end

  // ---------------------------------------------------------------------------
  // s9: post-adder
  // ---------------------------------------------------------------------------
  wire [PT_W-1:0] dp_post_add = pt_add(dp_x_s8, dp_z);
  wire [PT_W-1:0] dp_post_sub = pt_sub(dp_x_s8, dp_z);
  wire            dp_direct = md_fwd & ~md_p10;

  reg  [PT_W-1:0] dp_o0_s9;
  reg  [PT_W-1:0] dp_o1_s9;

  always @(posedge clk) begin
    dp_o0_s9 <= dp_direct ? dp_x_s8 : dp_post_add;
    dp_o1_s9 <= dp_direct ? dp_z : dp_post_sub;
  end

  assign out_vld_s9 = dp_out_s9;
  assign out_a_s9   = dp_o0_s9;
  assign out_b_s9   = dp_o1_s9;

  // ---------------------------------------------------------------------------
  // s10, s11: write data
  // ---------------------------------------------------------------------------
  // A pair writes its bank 0 word first and its bank 1 word one cycle later,
  // which keeps the read-to-write distance odd. Replay beats can have gaps,
  // so the first butterfly is held until the second arrives.
  reg [PT_W-1:0] dp_lo0_s10;
  reg [PT_W-1:0] dp_lo1_s10;
  reg [PT_W-1:0] dp_pend_hi_s10;
  reg [WD_W-1:0] dp_wr_s10;

  wire [WD_W-1:0] dp_word_a = {dp_o0_s9, dp_lo0_s10};
  wire [WD_W-1:0] dp_word_b = {dp_o1_s9, dp_lo1_s10};
  wire [WD_W-1:0] dp_pend_word = {dp_pend_hi_s10, dp_swap_s10 ? dp_lo0_s10 : dp_lo1_s10};
  wire [WD_W-1:0] dp_load_word = {
    {GA_PT_W{1'b0}},
    load_chips[1] ? CODE_NEG : CODE_POS,
    {GA_PT_W{1'b0}},
    load_chips[0] ? CODE_NEG : CODE_POS
  };
  wire [WD_W-1:0] dp_code_word = {
    {(WD_W - GA_CODE_ROW_W) {1'b0}}, code_point(dp_o1_s9), code_point(dp_o0_s9)
  };

  // The write word is read only in the cycle after a retirement, so it has
  // no hold.
  always @(posedge clk) begin
    if (dp_tok_s9 & md_pair_out & ~dp_half_s9) begin
      dp_lo0_s10 <= dp_o0_s9;
      dp_lo1_s10 <= dp_o1_s9;
    end
    dp_pend_hi_s10 <= dp_swap_s9 ? dp_o0_s9 : dp_o1_s9;
    if (load_take) begin
      dp_wr_s10 <= dp_load_word;
    end else if (dp_pend_s10) begin
      dp_wr_s10 <= dp_pend_word;
    end else if (dp_bf1_s9) begin
      dp_wr_s10 <= dp_swap_s9 ? dp_word_b : dp_word_a;
    end else if (md_code11) begin
      dp_wr_s10 <= dp_code_word;
    end else begin
      dp_wr_s10 <= {dp_o1_s9, dp_o0_s9};
    end
  end

  assign ret_ev = load_take | dp_pend_s10 | dp_bf1_s9 | (dp_tok_s9 & (md_code11 | md_p10 | md_p20));
  assign wr_data_s10 = dp_wr_s10;

endmodule
