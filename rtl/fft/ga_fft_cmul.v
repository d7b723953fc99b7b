// =============================================================================
// ga_fft_cmul.v : two-stage complex multiplier with rounding
// =============================================================================

module ga_fft_cmul (
    input  wire        clk,
    input  wire        cm_code,
    input  wire [15:0] cm_d_re_s6,
    input  wire [15:0] cm_d_im_s6,
    input  wire [15:0] cm_w_re_s6,
    input  wire [15:0] cm_w_im_s6,
    output wire [15:0] cm_z_re_s8,
    output wire [15:0] cm_z_im_s8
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

  localparam [SUM_W-1:0] TW_HALF = {{(SUM_W - 1) {1'b0}}, 1'b1} << (TW_SHIFT - 1);
  localparam [SUM_W-1:0] CS_HALF = {{(SUM_W - 1) {1'b0}}, 1'b1} << (CS_SHIFT - 1);

  // ---------------------------------------------------------------------------
  // Stage 1: partial products
  // ---------------------------------------------------------------------------
  // Each real product d * w is split at bit 8 of w into d * w[15:8] (signed)
  // and d * w[7:0] (unsigned), and the two halves are registered. The upper
  // half is kept modulo 2^22 like the sums.
  localparam integer SPLIT = 8;
  localparam integer HI_W = SUM_W - SPLIT;
  localparam integer LO_W = GA_PT_W + SPLIT + 1;

  function [HI_W-1:0] mul_hi;
    input [GA_PT_W-1:0] d;
    input [GA_PT_W-SPLIT-1:0] w_hi;
    begin
      mul_hi = $signed(d) * $signed(w_hi);
    end
  endfunction

  function [LO_W-1:0] mul_lo;
    input [GA_PT_W-1:0] d;
    input [SPLIT-1:0] w_lo;
    begin
      mul_lo = $signed(d) * $signed({1'b0, w_lo});
    end
  endfunction

  reg [HI_W-1:0] cm_rr_hi_s7;
  reg [HI_W-1:0] cm_ii_hi_s7;
  reg [HI_W-1:0] cm_ri_hi_s7;
  reg [HI_W-1:0] cm_ir_hi_s7;
  reg [LO_W-1:0] cm_rr_lo_s7;
  reg [LO_W-1:0] cm_ii_lo_s7;
  reg [LO_W-1:0] cm_ri_lo_s7;
  reg [LO_W-1:0] cm_ir_lo_s7;

  always @(posedge clk) begin
    cm_rr_hi_s7 <= mul_hi(cm_d_re_s6, cm_w_re_s6[GA_PT_W-1:SPLIT]);
    cm_ii_hi_s7 <= mul_hi(cm_d_im_s6, cm_w_im_s6[GA_PT_W-1:SPLIT]);
    cm_ri_hi_s7 <= mul_hi(cm_d_re_s6, cm_w_im_s6[GA_PT_W-1:SPLIT]);
    cm_ir_hi_s7 <= mul_hi(cm_d_im_s6, cm_w_re_s6[GA_PT_W-1:SPLIT]);
    cm_rr_lo_s7 <= mul_lo(cm_d_re_s6, cm_w_re_s6[SPLIT-1:0]);
    cm_ii_lo_s7 <= mul_lo(cm_d_im_s6, cm_w_im_s6[SPLIT-1:0]);
    cm_ri_lo_s7 <= mul_lo(cm_d_re_s6, cm_w_im_s6[SPLIT-1:0]);
    cm_ir_lo_s7 <= mul_lo(cm_d_im_s6, cm_w_re_s6[SPLIT-1:0]);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products, sums and the rounding constant
  // ---------------------------------------------------------------------------
  function [SUM_W-1:0] join_prod;
    input [HI_W-1:0] hi;
    input [LO_W-1:0] lo;
    reg [SUM_W-1:0] hi_x;
    reg [SUM_W-1:0] lo_x;
    begin
      hi_x      = {hi, {SPLIT{1'b0}}};
      lo_x      = {{(SUM_W - LO_W) {lo[LO_W-1]}}, lo};
      join_prod = hi_x + lo_x;
    end
  endfunction

  wire [ SUM_W-1:0] cm_rr = join_prod(cm_rr_hi_s7, cm_rr_lo_s7);
  wire [ SUM_W-1:0] cm_ii = join_prod(cm_ii_hi_s7, cm_ii_lo_s7);
  wire [ SUM_W-1:0] cm_ri = join_prod(cm_ri_hi_s7, cm_ri_lo_s7);
  wire [ SUM_W-1:0] cm_ir = join_prod(cm_ir_hi_s7, cm_ir_lo_s7);

  wire [ SUM_W-1:0] cm_half = cm_code ? CS_HALF : TW_HALF;
  wire [ SUM_W-1:0] cm_re_sum = cm_rr - cm_ii + cm_half;
  wire [ SUM_W-1:0] cm_im_sum = cm_ri + cm_ir + cm_half;

  // A tie leaves the bits below the shift at zero after the half is added.
  reg  [KEEP_W-1:0] cm_re_s8;
  reg  [KEEP_W-1:0] cm_im_s8;
  reg               cm_re_low0_s8;
  reg               cm_im_low0_s8;

  always @(posedge clk) begin
    cm_re_s8      <= cm_re_sum[SUM_W-1:KEEP_LO];
    cm_im_s8      <= cm_im_sum[SUM_W-1:KEEP_LO];
    cm_re_low0_s8 <= ~|cm_re_sum[KEEP_LO-1:0];
    cm_im_low0_s8 <= ~|cm_im_sum[KEEP_LO-1:0];
  end

  // ---------------------------------------------------------------------------
  // Scaling and ties to even
  // ---------------------------------------------------------------------------
  // Adding the half rounds a tie up, and clearing bit 0 of that result then
  // gives the even neighbour.
  localparam integer TW_GAP = TW_SHIFT - KEEP_LO;

  wire cm_re_tie = cm_re_low0_s8 & (cm_code | ~|cm_re_s8[TW_GAP-1:0]);
  wire cm_im_tie = cm_im_low0_s8 & (cm_code | ~|cm_im_s8[TW_GAP-1:0]);

  wire [GA_PT_W-1:0] cm_re_up = cm_code ? cm_re_s8[0+:GA_PT_W] : cm_re_s8[TW_GAP+:GA_PT_W];
  wire [GA_PT_W-1:0] cm_im_up = cm_code ? cm_im_s8[0+:GA_PT_W] : cm_im_s8[TW_GAP+:GA_PT_W];

  assign cm_z_re_s8 = {cm_re_up[GA_PT_W-1:1], cm_re_up[0] & ~cm_re_tie};
  assign cm_z_im_s8 = {cm_im_up[GA_PT_W-1:1], cm_im_up[0] & ~cm_im_tie};

endmodule
