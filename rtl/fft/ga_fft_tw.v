// =============================================================================
// ga_fft_tw.v : twiddle fold, table lookup and sign
// =============================================================================

module ga_fft_tw (
    input  wire        clk,
    input  wire        tw_fwd,
    input  wire [ 9:0] tw_k_s3,
    output wire [15:0] tw_re_s5,
    output wire [15:0] tw_im_s5
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam integer K_W = GA_IDX_W - 1;
  localparam integer IDX_W = K_W - 1;
  localparam integer VAL_W = GA_TW_W - 1;
  localparam [IDX_W-1:0] QUARTER = {1'b1, {(IDX_W - 1) {1'b0}}} << 1;

  // ---------------------------------------------------------------------------
  // Octant fold
  // ---------------------------------------------------------------------------
  // k in the second quadrant is read as the first quadrant turned by 90
  // degrees, and the upper half of a quadrant as the octant mirrored.
  wire [IDX_W-1:0] tw_kq = tw_k_s3[IDX_W-1:0];
  wire             tw_quad = tw_k_s3[K_W-1];
  wire             tw_swap = tw_kq[IDX_W-1] & (|tw_kq[IDX_W-2:0]);

  reg  [IDX_W-1:0] tw_idx_s4;
  reg              tw_swap_s4;
  reg              tw_quad_s4;

  always @(posedge clk) begin
    tw_idx_s4  <= tw_swap ? QUARTER - tw_kq : tw_kq;
    tw_swap_s4 <= tw_swap;
    tw_quad_s4 <= tw_quad;
  end

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  wire [VAL_W-1:0] tw_cos;
  wire [VAL_W-1:0] tw_sin;

  ga_fft_twiddle u_table (
      .tw_idx(tw_idx_s4),
      .tw_cos(tw_cos),
      .tw_sin(tw_sin)
  );

  reg [VAL_W-1:0] tw_cos_s5;
  reg [VAL_W-1:0] tw_sin_s5;
  reg             tw_swap_s5;
  reg             tw_quad_s5;

  always @(posedge clk) begin
    tw_cos_s5  <= tw_cos;
    tw_sin_s5  <= tw_sin;
    tw_swap_s5 <= tw_swap_s4;
    tw_quad_s5 <= tw_quad_s4;
  end

  // ---------------------------------------------------------------------------
  // Unfold and sign
  // ---------------------------------------------------------------------------
  // A forward stage uses TR - j TI, an inverse stage TR + j TI.
  wire [GA_TW_W-1:0] tw_c = {1'b0, tw_swap_s5 ? tw_sin_s5 : tw_cos_s5};
  wire [GA_TW_W-1:0] tw_s = {1'b0, tw_swap_s5 ? tw_cos_s5 : tw_sin_s5};
  wire [GA_TW_W-1:0] tw_tr = tw_quad_s5 ? -tw_s : tw_c;
  wire [GA_TW_W-1:0] tw_ti = tw_quad_s5 ? tw_c : tw_s;

  assign tw_re_s5 = tw_tr;
  assign tw_im_s5 = tw_fwd ? -tw_ti : tw_ti;

endmodule
