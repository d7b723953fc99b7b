// =============================================================================
// ga_fft_cmul_free.sv : complex multiplier with free products for proofs
// =============================================================================

// The products are not modelled. The miter drives cm_z_free of each copy from
// one free input and asserts that both copies give the multiplier the same
// operands, so two real multipliers from one state would give the same
// registered products.
module ga_fft_cmul (
    input  wire        clk,
    input  wire        cm_code,
    input  wire [15:0] cm_d_re_s5,
    input  wire [15:0] cm_d_im_s5,
    input  wire [15:0] cm_w_re_s5,
    input  wire [15:0] cm_w_im_s5,
    output wire [15:0] cm_z_re_s8,
    output wire [15:0] cm_z_im_s8
);

  wire [31:0] cm_z_free;

  assign cm_z_re_s8 = cm_z_free[15:0];
  assign cm_z_im_s8 = cm_z_free[31:16];

endmodule
