// =============================================================================
// ga_trk_loop_div.v : shift-subtract divider of the DLL discriminator
// =============================================================================

module ga_trk_loop_div (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        div_clear,
    input  wire        div_start,
    input  wire [23:0] div_num,
    input  wire [23:0] div_den,
    output wire [15:0] div_quot,
    output wire        div_done
);

  `include "ga_trk_defs.vh"

  localparam integer NUM_W = 24;
  localparam integer REM_W = NUM_W + 1;
  localparam integer QUOT_W = GA_TRK_DIV_STEPS;
  localparam integer STEP_W = 4;
  localparam [QUOT_W-1:0] QUOT_MAX = 16'h7FFF;
  localparam integer LAST_STEP_I = GA_TRK_DIV_STEPS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_I[STEP_W-1:0];

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  // The numerator is the signed early-late difference and never exceeds the
  // sum in magnitude, so the quotient of |n| x 2^15 / s fits in 16 bits. Both
  // operands must hold from div_start until the quotient has been used, which
  // saves a copy of them here.
  wire [ NUM_W-1:0] num_abs = div_num[NUM_W-1] ? (~div_num + 1'b1) : div_num;

  reg  [ REM_W-1:0] div_rem_q;
  reg  [QUOT_W-1:0] div_part_q;
  reg  [STEP_W-1:0] div_step_q;
  reg               div_busy_q;
  reg               div_done_q;

  // ---------------------------------------------------------------------------
  // Restoring steps
  // ---------------------------------------------------------------------------
  wire [   REM_W:0] step_diff = {1'b0, div_rem_q} - {2'b00, div_den};
  wire              step_bit = ~step_diff[REM_W];
  wire [ REM_W-1:0] step_rem = step_bit ? step_diff[REM_W-1:0] : div_rem_q;
  // The remainder after a subtraction is below the divisor, so its top bit
  // is always clear and the shift drops it.
  wire              rem_unused = step_rem[REM_W-1];
  wire              last_step = (div_step_q == LAST_STEP);

  // ---------------------------------------------------------------------------
  // Sign and clamp
  // ---------------------------------------------------------------------------
  // With |n| at most s, the first step sets the top bit only for |n| = s,
  // and the remainder is then zero. A zero divisor keeps setting bits after
  // it, so the two top bits of the quotient flag s = 0 without a compare.
  wire [QUOT_W-1:0] quot_mag = div_part_q[QUOT_W-1] ? QUOT_MAX : div_part_q;
  wire [QUOT_W-1:0] quot_signed = div_num[NUM_W-1] ? (~quot_mag + 1'b1) : quot_mag;
  wire              den_zero = div_part_q[QUOT_W-1] & div_part_q[QUOT_W-2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy_q <= 1'b0;
      div_done_q <= 1'b0;
      div_step_q <= {STEP_W{1'b0}};
    end else if (div_clear) begin
      div_busy_q <= 1'b0;
      div_done_q <= 1'b0;
      div_step_q <= {STEP_W{1'b0}};
    end else if (div_start) begin
      div_busy_q <= 1'b1;
      div_done_q <= 1'b0;
      div_step_q <= {STEP_W{1'b0}};
    end else if (div_busy_q) begin
      div_busy_q <= !last_step;
      div_done_q <= last_step;
      div_step_q <= div_step_q + 1'b1;
    end else begin
      div_done_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (div_start) begin
      div_rem_q <= {1'b0, num_abs};
    end else if (div_busy_q) begin
      div_rem_q  <= {step_rem[REM_W-2:0], 1'b0};
      div_part_q <= {div_part_q[QUOT_W-2:0], step_bit};
    end
  end

  assign div_quot = den_zero ? {QUOT_W{1'b0}} : quot_signed;
  assign div_done = div_done_q;

endmodule
