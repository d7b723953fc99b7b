// =============================================================================
// ga_capture_wipe.v : carrier oscillator and wipe-off datapath
// =============================================================================

module ga_capture_wipe (
    input  wire        clk,
    input  wire        rst_n,
    // oscillator control
    input  wire        wipe_load,
    input  wire [31:0] wipe_phase_init,
    input  wire [31:0] wipe_step,
    input  wire        wipe_adv_s0,
    // captured sample of the beat in stage 2
    input  wire [ 3:0] wipe_smp_s2,
    // wiped-off point, stage 4
    output wire [15:0] wipe_re_s4,
    output wire [15:0] wipe_im_s4
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer      OCT_W      = 3;
  localparam integer      ROM_AW     = 8;
  localparam integer      MAG_W      = GA_WIPE_W - 1;  // octant values are positive
  localparam integer      TERM_MAG_W = MAG_W + 2;      // times 3
  localparam integer      TERM_W     = TERM_MAG_W + 1;
  localparam integer      SUM_W      = TERM_W + 1;

  localparam [ROM_AW-1:0] OCT_SPAN   = 8'd128;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Sample times table value
  // ---------------------------------------------------------------------------
  // A sample {sign, mag} scales by 1 or 3 (x + 2x), and the sign of the
  // product is the sample sign flipped by the table sign.
  function signed [TERM_W-1:0] wipe_term;
    input [1:0] sample;
    input [MAG_W-1:0] table_mag;
    input table_neg;
    reg [TERM_MAG_W-1:0] mag_ext;
    reg [TERM_MAG_W-1:0] scaled;
    begin
      mag_ext   = {2'b00, table_mag};
      scaled    = sample[0] ? (mag_ext + (mag_ext << 1)) : mag_ext;
      wipe_term = (sample[1] ^ table_neg) ? -{1'b0, scaled} : {1'b0, scaled};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 0: carrier oscillator
  // ---------------------------------------------------------------------------
  reg [GA_NCO_W-1:0] wipe_phase_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_phase_s0 <= {GA_NCO_W{1'b0}};
    end else if (wipe_load) begin
      wipe_phase_s0 <= wipe_phase_init;
    end else if (wipe_adv_s0) begin
      wipe_phase_s0 <= wipe_phase_s0 + wipe_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: octant and table address
  // ---------------------------------------------------------------------------
  // Odd octants run backwards through the table, so their address is
  // 128 - offset and reaches entry 128.
  wire [GA_WIPE_IDX_W-1:0] wipe_index = wipe_phase_s0[GA_NCO_W-1-:GA_WIPE_IDX_W];
  wire [        OCT_W-1:0] wipe_oct = wipe_index[GA_WIPE_IDX_W-1-:OCT_W];
  wire [       ROM_AW-1:0] wipe_offset = {1'b0, wipe_index[GA_WIPE_IDX_W-OCT_W-1:0]};

  reg  [        OCT_W-1:0] wipe_oct_s1;
  reg  [       ROM_AW-1:0] wipe_addr_s1;

  always @(posedge clk) begin
    wipe_oct_s1  <= wipe_oct;
    wipe_addr_s1 <= wipe_oct[0] ? (OCT_SPAN - wipe_offset) : wipe_offset;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: table and octant fold
  // ---------------------------------------------------------------------------
  wire [MAG_W-1:0] wipe_rom_cos;
  wire [MAG_W-1:0] wipe_rom_sin;

  ga_capture_wipe_rom u_rom (
      .rom_addr(wipe_addr_s1),
      .rom_cos (wipe_rom_cos),
      .rom_sin (wipe_rom_sin)
  );

  wire             wipe_swap = wipe_oct_s1[1] ^ wipe_oct_s1[0];

  reg  [MAG_W-1:0] wipe_cos_mag_s2;
  reg  [MAG_W-1:0] wipe_sin_mag_s2;
  reg              wipe_cos_neg_s2;
  reg              wipe_sin_neg_s2;

  always @(posedge clk) begin
    wipe_cos_mag_s2 <= wipe_swap ? wipe_rom_sin : wipe_rom_cos;
    wipe_sin_mag_s2 <= wipe_swap ? wipe_rom_cos : wipe_rom_sin;
    wipe_cos_neg_s2 <= wipe_oct_s1[2] ^ wipe_oct_s1[1];
    wipe_sin_neg_s2 <= wipe_oct_s1[2];
  end

  // ---------------------------------------------------------------------------
  // Stage 3: products
  // ---------------------------------------------------------------------------
  wire [1:0] wipe_i_s2 = wipe_smp_s2[3:2];
  wire [1:0] wipe_q_s2 = wipe_smp_s2[1:0];

  reg signed [TERM_W-1:0] wipe_i_cos_s3;
  reg signed [TERM_W-1:0] wipe_q_sin_s3;
  reg signed [TERM_W-1:0] wipe_q_cos_s3;
  reg signed [TERM_W-1:0] wipe_i_sin_neg_s3;

  always @(posedge clk) begin
    wipe_i_cos_s3     <= wipe_term(wipe_i_s2, wipe_cos_mag_s2, wipe_cos_neg_s2);
    wipe_q_sin_s3     <= wipe_term(wipe_q_s2, wipe_sin_mag_s2, wipe_sin_neg_s2);
    wipe_q_cos_s3     <= wipe_term(wipe_q_s2, wipe_cos_mag_s2, wipe_cos_neg_s2);
    wipe_i_sin_neg_s3 <= wipe_term(wipe_i_s2, wipe_sin_mag_s2, ~wipe_sin_neg_s2);
  end

  // ---------------------------------------------------------------------------
  // Stage 4: sums
  // ---------------------------------------------------------------------------
  reg signed [SUM_W-1:0] wipe_sum_re_s4;
  reg signed [SUM_W-1:0] wipe_sum_im_s4;

  always @(posedge clk) begin
    wipe_sum_re_s4 <= {wipe_i_cos_s3[TERM_W-1], wipe_i_cos_s3}
               + {wipe_q_sin_s3[TERM_W-1], wipe_q_sin_s3};
    wipe_sum_im_s4 <= {wipe_q_cos_s3[TERM_W-1], wipe_q_cos_s3}
               + {wipe_i_sin_neg_s3[TERM_W-1], wipe_i_sin_neg_s3};
  end

  assign wipe_re_s4 = {{(GA_PT_W - SUM_W) {wipe_sum_re_s4[SUM_W-1]}}, wipe_sum_re_s4};
  assign wipe_im_s4 = {{(GA_PT_W - SUM_W) {wipe_sum_im_s4[SUM_W-1]}}, wipe_sum_im_s4};

endmodule
