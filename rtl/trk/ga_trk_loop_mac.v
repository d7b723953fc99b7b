// =============================================================================
// ga_trk_loop_mac.v : shared signed 17x17 multiplier over four cycles
// =============================================================================

module ga_trk_loop_mac (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        mac_go,
    input  wire [16:0] mac_a_s0,
    input  wire [16:0] mac_b_s0,
    output wire [33:0] mac_p
);

  localparam integer A_W = 17;
  localparam integer B_W = 17;
  localparam integer P_W = A_W + B_W;
  localparam integer DIGIT_W = 4;
  localparam integer CYCLES = 4;
  localparam integer SUM_W = A_W + DIGIT_W + 1;
  localparam integer LOW_W = P_W - SUM_W;

  // ---------------------------------------------------------------------------
  // Operand registers
  // ---------------------------------------------------------------------------
  // The operands are held for all four cycles, so passes must be issued at
  // least four cycles apart. A pass issued at cycle n is ready at cycle n + 5
  // and holds until the first cycle of the next pass has been written.
  reg signed [   A_W-1:0] mac_a_q;
  reg        [   B_W-1:0] mac_b_q;
  reg        [CYCLES-1:0] mac_run_q;

  always @(posedge clk) begin
    if (mac_go) begin
      mac_a_q <= mac_a_s0;
      mac_b_q <= mac_b_s0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_run_q <= {CYCLES{1'b0}};
    end else begin
      mac_run_q <= {mac_run_q[CYCLES-2:0], mac_go};
    end
  end

  // ---------------------------------------------------------------------------
  // Digits
  // ---------------------------------------------------------------------------
  // B goes in four-bit digits from the bottom, the last one signed. Each
  // cycle adds A times its digit to the previous sum shifted down four bits,
  // and the four bits shifted out drop into the low part of the product.
  reg signed [DIGIT_W:0] digit;
  reg        [  P_W-1:0] mac_p_q;

  always @(*) begin
    digit = {1'b0, mac_b_q[DIGIT_W-1:0]};
    if (mac_run_q[1]) digit = {1'b0, mac_b_q[2*DIGIT_W-1:DIGIT_W]};
    if (mac_run_q[2]) digit = {1'b0, mac_b_q[3*DIGIT_W-1:2*DIGIT_W]};
    if (mac_run_q[3]) digit = mac_b_q[B_W-1:3*DIGIT_W];
  end

  wire signed [SUM_W-1:0] carry_in = mac_run_q[0] ? {SUM_W{1'b0}} :
      {{DIGIT_W{mac_p_q[P_W-1]}}, mac_p_q[P_W-1:LOW_W+DIGIT_W]};
  wire signed [SUM_W-1:0] digit_sum = mac_a_q * digit + carry_in;

  always @(posedge clk) begin
    if (|mac_run_q) mac_p_q <= {digit_sum, mac_p_q[LOW_W+DIGIT_W-1:DIGIT_W]};
  end

  assign mac_p = mac_p_q;

endmodule
