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
  // Product
  // ---------------------------------------------------------------------------
  // One Booth array in a whole cycle. The third stage only delays the
  // product, to keep the step offset of the microcode.
  reg signed [P_W-1:0] mac_p_s2_q;
  reg signed [P_W-1:0] mac_p_s3_q;

  always @(posedge clk) begin
    mac_p_s2_q <= mac_a_s1_q * mac_b_s1_q;
    mac_p_s3_q <= mac_p_s2_q;
  end

  assign mac_p_s3 = mac_p_s3_q;

endmodule
