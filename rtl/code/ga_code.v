// =============================================================================
// ga_code.v : C/A code generator and code spectrum store
// =============================================================================

module ga_code (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_abort,
    input  wire [ 9:0] seq_g2_init,
    // code sample stream
    input  wire        fft_code_start,
    output wire        code_smp_valid,
    output wire [ 1:0] code_smp,
    // spectrum write
    input  wire        fft_code_wr_en,
    input  wire [ 9:0] fft_code_wr_addr,
    input  wire [47:0] fft_code_wr_data,
    input  wire        fft_code_exp_valid,
    input  wire [ 6:0] fft_code_exp,
    // operand read
    input  wire        fft_code_rd_en,
    input  wire [ 9:0] fft_code_rd_addr,
    output wire [47:0] code_rd_data,
    output wire [ 6:0] code_exp
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer CODE_NCO_W = GA_IDX_W;
  localparam integer CODE_BEAT_W = GA_WORD_AW;

  localparam [CODE_NCO_W:0] CODE_NCO_STEP = 12'd1023;
  localparam [CODE_BEAT_W-1:0] CODE_LAST_BEAT = 10'd1023;
  localparam [GA_G2_W-1:0] CODE_G1_INIT = {GA_G2_W{1'b1}};

  localparam integer CODE_STAGE_9 = GA_G2_W - 2;
  localparam integer CODE_STAGE_10 = GA_G2_W - 1;

  // Feedback from stages 3, 10 (G1) and 2, 3, 6, 8, 9, 10 (G2)
  localparam [GA_G2_W-1:0] CODE_G1_TAPS = 10'b10_0000_0100;
  localparam [GA_G2_W-1:0] CODE_G2_TAPS = 10'b11_1010_0110;

  // ---------------------------------------------------------------------------
  // Gold code state
  // ---------------------------------------------------------------------------
  // Bit i-1 of code_g1 and code_g2 is stage i. code_nco is the phase of
  // sample 2j while beat j is formed.
  reg                    code_run;
  reg  [CODE_BEAT_W-1:0] code_beat;
  reg  [    GA_G2_W-1:0] code_g1;
  reg  [    GA_G2_W-1:0] code_g2;
  reg  [ CODE_NCO_W-1:0] code_nco;

  wire [   CODE_NCO_W:0] code_sum_even;
  wire [   CODE_NCO_W:0] code_sum_odd;
  wire                   code_carry_even;
  wire                   code_step;
  wire                   code_chip_now;
  wire                   code_chip_next;
  wire                   code_g1_fb;
  wire                   code_g2_fb;
  wire [    GA_G2_W-1:0] code_g1_next;
  wire [    GA_G2_W-1:0] code_g2_next;

  // Two samples per beat
  assign code_sum_even   = {1'b0, code_nco} + CODE_NCO_STEP;
  assign code_sum_odd    = {1'b0, code_sum_even[CODE_NCO_W-1:0]} + CODE_NCO_STEP;
  assign code_carry_even = code_sum_even[CODE_NCO_W];
  assign code_step       = code_sum_even[CODE_NCO_W] | code_sum_odd[CODE_NCO_W];

  // Stage 9 is the chip after the next shift, so the odd sample needs no
  // second shift of the registers.
  assign code_chip_now   = code_g1[CODE_STAGE_10] ^ code_g2[CODE_STAGE_10];
  assign code_chip_next  = code_g1[CODE_STAGE_9] ^ code_g2[CODE_STAGE_9];

  // Feedback taps
  assign code_g1_fb      = ^(code_g1 & CODE_G1_TAPS);
  assign code_g2_fb      = ^(code_g2 & CODE_G2_TAPS);
  assign code_g1_next    = {code_g1[CODE_STAGE_9:0], code_g1_fb};
  assign code_g2_next    = {code_g2[CODE_STAGE_9:0], code_g2_fb};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_run  <= 1'b0;
      code_beat <= {CODE_BEAT_W{1'b0}};
      code_g1   <= CODE_G1_INIT;
      code_g2   <= {GA_G2_W{1'b0}};
      code_nco  <= {CODE_NCO_W{1'b0}};
    end else if (seq_abort) begin
      code_run  <= 1'b0;
      code_beat <= {CODE_BEAT_W{1'b0}};
    end else if (fft_code_start) begin
      code_run  <= 1'b1;
      code_beat <= {CODE_BEAT_W{1'b0}};
      code_g1   <= CODE_G1_INIT;
      code_g2   <= seq_g2_init;
      code_nco  <= {CODE_NCO_W{1'b0}};
    end else if (code_run) begin
      code_run  <= (code_beat != CODE_LAST_BEAT);
      code_beat <= code_beat + 1'b1;
      code_nco  <= code_sum_odd[CODE_NCO_W-1:0];
      if (code_step) begin
        code_g1 <= code_g1_next;
        code_g2 <= code_g2_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample stream register
  // ---------------------------------------------------------------------------
  reg       code_smp_valid_s1;
  reg [1:0] code_smp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_smp_valid_s1 <= 1'b0;
      code_smp_s1       <= 2'b00;
    end else begin
      code_smp_valid_s1 <= code_run & ~seq_abort & ~fft_code_start;
      code_smp_s1       <= {code_carry_even ? code_chip_next : code_chip_now, code_chip_now};
    end
  end

  assign code_smp_valid = code_smp_valid_s1;
  assign code_smp       = code_smp_s1;

  // ---------------------------------------------------------------------------
  // Spectrum RAM
  // ---------------------------------------------------------------------------
  // ga_fft never reads and writes in one program, so the write simply wins.
  wire                     code_ram_en;
  wire                     code_ram_we;
  wire [   GA_WORD_AW-1:0] code_ram_addr;
  wire [GA_CODE_ROW_W-1:0] code_ram_rdata;

  assign code_ram_en   = fft_code_wr_en | fft_code_rd_en;
  assign code_ram_we   = fft_code_wr_en;
  assign code_ram_addr = fft_code_wr_en ? fft_code_wr_addr : fft_code_rd_addr;

  ga_sram_1p #(
      .AW(GA_WORD_AW),
      .DW(GA_CODE_ROW_W)
  ) u_ram (
      .clk      (clk),
      .ram_en   (code_ram_en),
      .ram_we   (code_ram_we),
      .ram_addr (code_ram_addr),
      .ram_wdata(fft_code_wr_data),
      .ram_rdata(code_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read data register
  // ---------------------------------------------------------------------------
  reg                     code_rd_en_s1;
  reg [GA_CODE_ROW_W-1:0] code_rd_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_rd_en_s1 <= 1'b0;
    end else begin
      code_rd_en_s1 <= fft_code_rd_en & ~fft_code_wr_en;
    end
  end

  always @(posedge clk) begin
    if (code_rd_en_s1) begin
      code_rd_data_s2 <= code_ram_rdata;
    end
  end

  assign code_rd_data = code_rd_data_s2;

  // ---------------------------------------------------------------------------
  // Code exponent
  // ---------------------------------------------------------------------------
  reg [GA_EXP_W-1:0] code_exp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_exp_q <= {GA_EXP_W{1'b0}};
    end else if (fft_code_exp_valid) begin
      code_exp_q <= fft_code_exp;
    end
  end

  assign code_exp = code_exp_q;

endmodule
