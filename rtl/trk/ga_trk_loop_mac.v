// =============================================================================
// ga_trk_loop_mac.v : shared signed 17x17 multiplier, three stages
// =============================================================================

module ga_trk_loop_mac (
    input  wire        clk,
    input  wire [16:0] mac_a_s0,
    input  wire [16:0] mac_b_s0,
    output wire [33:0] mac_p_s3
);

  localparam integer A_W = 17;
  localparam integer B_W = 17;
  localparam integer B0_W = 8;
  localparam integer B1_W = B_W - B0_W;
  localparam integer P_W = A_W + B_W;

  // ---------------------------------------------------------------------------
  // Operand registers
  // ---------------------------------------------------------------------------
  // Every stage runs on each cycle, so a pass issued at cycle n must be used
  // at cycle n + 3 exactly.
  reg signed [A_W-1:0] mac_a_s1_q;
  reg signed [B_W-1:0] mac_b_s1_q;

  always @(posedge clk) begin
    mac_a_s1_q <= mac_a_s0;
    mac_b_s1_q <= mac_b_s0;
  end

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  wire signed [      B0_W:0] b0_s1 = {1'b0, mac_b_s1_q[B0_W-1:0]};
  wire signed [    B1_W-1:0] b1_s1 = mac_b_s1_q[B_W-1:B0_W];

  reg signed  [  A_W+B0_W:0] mac_pp0_s2_q;
  reg signed  [A_W+B1_W-1:0] mac_pp1_s2_q;

  always @(posedge clk) begin
    mac_pp0_s2_q <= mac_a_s1_q * b0_s1;
    mac_pp1_s2_q <= mac_a_s1_q * b1_s1;
  end

  // ---------------------------------------------------------------------------
  // Sum
  // ---------------------------------------------------------------------------
  wire [P_W-1:0] pp0_ext = {{(P_W - A_W - B0_W - 1) {mac_pp0_s2_q[A_W+B0_W]}}, mac_pp0_s2_q};
  wire [P_W-1:0] pp1_ext = {mac_pp1_s2_q, {B0_W{1'b0}}};

  reg  [P_W-1:0] mac_p_s3_q;

  always @(posedge clk) begin
    mac_p_s3_q <= pp0_ext + pp1_ext;
  end

  assign mac_p_s3 = mac_p_s3_q;

endmodule
