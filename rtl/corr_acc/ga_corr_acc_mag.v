// =============================================================================
// ga_corr_acc_mag.v : pipelined alpha-max-plus-beta-min magnitude
// =============================================================================

module ga_corr_acc_mag (
    input  wire        clk,
    input  wire [15:0] mag_re_s0,
    input  wire [15:0] mag_im_s0,
    output wire [14:0] mag_out_s3
);

  `include "ga_defs.vh"

  localparam integer MAG_SUM_W = GA_PT_W + 1;
  localparam integer MAG_PROD_W = GA_PT_W + 5;
  localparam integer MAG_SHIFT = 6;

  // ---------------------------------------------------------------------------
  // Absolute values, larger and smaller
  // ---------------------------------------------------------------------------
  // |-32768| is kept as the unsigned value 32768.
  wire [GA_PT_W-1:0] mag_abs_re_s0;
  wire [GA_PT_W-1:0] mag_abs_im_s0;
  wire               mag_re_larger_s0;

  assign mag_abs_re_s0    = mag_re_s0[GA_PT_W-1] ? (~mag_re_s0 + 1'b1) : mag_re_s0;
  assign mag_abs_im_s0    = mag_im_s0[GA_PT_W-1] ? (~mag_im_s0 + 1'b1) : mag_im_s0;
  assign mag_re_larger_s0 = (mag_abs_re_s0 >= mag_abs_im_s0);

  reg [GA_PT_W-1:0] mag_hi_s1;
  reg [GA_PT_W-1:0] mag_lo_s1;

  always @(posedge clk) begin
    mag_hi_s1 <= mag_re_larger_s0 ? mag_abs_re_s0 : mag_abs_im_s0;
    mag_lo_s1 <= mag_re_larger_s0 ? mag_abs_im_s0 : mag_abs_re_s0;
  end

  // ---------------------------------------------------------------------------
  // Weighted sum 2*hi + lo
  // ---------------------------------------------------------------------------
  reg [MAG_SUM_W-1:0] mag_sum_s2;

  always @(posedge clk) begin
    mag_sum_s2 <= {mag_hi_s1, 1'b0} + {1'b0, mag_lo_s1};
  end

  // ---------------------------------------------------------------------------
  // Scaling by 15/64
  // ---------------------------------------------------------------------------
  // The fraction bits are dropped. Their reduction is named unused so that
  // lint accepts the unconnected bits without a waiver.
  wire [MAG_PROD_W-1:0] mag_prod_s2;
  wire                  mag_unused_frac_s2;

  assign mag_prod_s2        = {mag_sum_s2, 4'b0000} - {4'b0000, mag_sum_s2};
  assign mag_unused_frac_s2 = ^mag_prod_s2[MAG_SHIFT-1:0];

  reg [GA_MAG_W-1:0] mag_out_q_s3;

  always @(posedge clk) begin
    mag_out_q_s3 <= mag_prod_s2[MAG_SHIFT+:GA_MAG_W];
  end

  assign mag_out_s3 = mag_out_q_s3;

endmodule
