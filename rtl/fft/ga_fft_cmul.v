// =============================================================================
// ga_fft_cmul.v : three-multiplier complex product with rounding
// =============================================================================

module ga_fft_cmul (
    input  wire        clk,
    input  wire        cm_code,
    input  wire [15:0] cm_d_re_s5,
    input  wire [15:0] cm_d_im_s5,
    input  wire [15:0] cm_w_re_s5,
    input  wire [15:0] cm_w_im_s5,
    output reg  [15:0] cm_z_re_s8,
    output reg  [15:0] cm_z_im_s8
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Results of both product kinds fit 16 bits, so the sums are formed modulo
  // 2^30 and only bits 29:11 are kept. The bits below 11 matter only through
  // the carry and the tie test.
  localparam integer TW_SHIFT = GA_TW_FRAC;
  localparam integer CS_SHIFT = GA_CS_FRAC;
  localparam integer SUM_W = TW_SHIFT + GA_PT_W;
  localparam integer KEEP_LO = CS_SHIFT;
  localparam integer KEEP_W = SUM_W - KEEP_LO;
  localparam integer DSUM_W = GA_PT_W + 1;

  localparam [SUM_W-1:0] TW_HALF = {{(SUM_W - 1) {1'b0}}, 1'b1} << (TW_SHIFT - 1);
  localparam [SUM_W-1:0] CS_HALF = {{(SUM_W - 1) {1'b0}}, 1'b1} << (CS_SHIFT - 1);

  // ---------------------------------------------------------------------------
  // s6: pre-adders
  // ---------------------------------------------------------------------------
  // With data a + jb and weight c + jd the products are k1 = c (a + b),
  // k2 = a (d - c) and k3 = b (c + d), so re = k1 - k3 and im = k1 + k2
  // exactly. The weight sums are kept to 16 bits, because a twiddle has
  // |c| + |d| <= 23171 and a code point |c| + |d| <= 4094.
  reg [GA_PT_W-1:0] cm_a_s6;
  reg [GA_PT_W-1:0] cm_b_s6;
  reg [ DSUM_W-1:0] cm_ab_s6;
  reg [GA_PT_W-1:0] cm_c_s6;
  reg [GA_PT_W-1:0] cm_dc_s6;
  reg [GA_PT_W-1:0] cm_cd_s6;

  always @(posedge clk) begin
    cm_a_s6  <= cm_d_re_s5;
    cm_b_s6  <= cm_d_im_s5;
    cm_ab_s6 <= {cm_d_re_s5[GA_PT_W-1], cm_d_re_s5} + {cm_d_im_s5[GA_PT_W-1], cm_d_im_s5};
    cm_c_s6  <= cm_w_re_s5;
    cm_dc_s6 <= cm_w_im_s5 - cm_w_re_s5;
    cm_cd_s6 <= cm_w_re_s5 + cm_w_im_s5;
  end

  // ---------------------------------------------------------------------------
  // s7: products
  // ---------------------------------------------------------------------------
  // Each product is kept modulo 2^30 like the sums.
  function [SUM_W-1:0] mul_keep;
    input [GA_PT_W-1:0] coef;
    input [DSUM_W-1:0] data;
    begin
      mul_keep = $signed(coef) * $signed(data);
    end
  endfunction

  reg [SUM_W-1:0] cm_k1_s7;
  reg [SUM_W-1:0] cm_k2_s7;
  reg [SUM_W-1:0] cm_k3_s7;

  always @(posedge clk) begin
    cm_k1_s7 <= mul_keep(cm_c_s6, cm_ab_s6);
    cm_k2_s7 <= mul_keep(cm_dc_s6, {cm_a_s6[GA_PT_W-1], cm_a_s6});
    cm_k3_s7 <= mul_keep(cm_cd_s6, {cm_b_s6[GA_PT_W-1], cm_b_s6});
  end

  // ---------------------------------------------------------------------------
  // s8: sums, scaling and ties to even
  // ---------------------------------------------------------------------------
  wire [SUM_W-1:0] cm_half = cm_code ? CS_HALF : TW_HALF;
  wire [SUM_W-1:0] cm_re_sum = cm_k1_s7 - cm_k3_s7 + cm_half;
  wire [SUM_W-1:0] cm_im_sum = cm_k1_s7 + cm_k2_s7 + cm_half;

  // Adding the half rounds a tie up, and a tie leaves the bits below the
  // shift at zero. Clearing bit 0 of the result then gives the even
  // neighbour.
  localparam integer TW_GAP = TW_SHIFT - KEEP_LO;

  wire [KEEP_W-1:0] cm_re_keep = cm_re_sum[SUM_W-1:KEEP_LO];
  wire [KEEP_W-1:0] cm_im_keep = cm_im_sum[SUM_W-1:KEEP_LO];
  wire cm_re_tie = ~|cm_re_sum[KEEP_LO-1:0] & (cm_code | ~|cm_re_keep[TW_GAP-1:0]);
  wire cm_im_tie = ~|cm_im_sum[KEEP_LO-1:0] & (cm_code | ~|cm_im_keep[TW_GAP-1:0]);

  wire [GA_PT_W-1:0] cm_re_up = cm_code ? cm_re_keep[0+:GA_PT_W] : cm_re_keep[TW_GAP+:GA_PT_W];
  wire [GA_PT_W-1:0] cm_im_up = cm_code ? cm_im_keep[0+:GA_PT_W] : cm_im_keep[TW_GAP+:GA_PT_W];

  always @(posedge clk) begin
    cm_z_re_s8 <= {cm_re_up[GA_PT_W-1:1], cm_re_up[0] & ~cm_re_tie};
    cm_z_im_s8 <= {cm_im_up[GA_PT_W-1:1], cm_im_up[0] & ~cm_im_tie};
  end

endmodule
