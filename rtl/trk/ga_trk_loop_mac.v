// =============================================================================
// ga_trk_loop_mac.v : shared signed 18x25 multiplier, three stages
// =============================================================================

module ga_trk_loop_mac (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        mac_clear,
    input  wire        mac_go_s0,
    input  wire [ 3:0] mac_tag_s0,
    input  wire [17:0] mac_a_s0,
    input  wire [24:0] mac_b_s0,
    output wire        mac_valid_s3,
    output wire [ 3:0] mac_tag_s3,
    output wire [42:0] mac_p_s3
);

  localparam integer A_W = 18;
  localparam integer B_W = 25;
  localparam integer B0_W = 7;
  localparam integer B1_W = 6;
  localparam integer B2_W = 6;
  localparam integer B1_LSB = B0_W;
  localparam integer B2_LSB = B1_LSB + B1_W;
  localparam integer B3_LSB = B2_LSB + B2_W;
  localparam integer B3_W = B_W - B3_LSB;
  localparam integer P_W = A_W + B_W;
  localparam integer TAG_W = 4;

  // ---------------------------------------------------------------------------
  // Valid and tag pipeline
  // ---------------------------------------------------------------------------
  reg [2:0] mac_valid_q;
  reg [TAG_W-1:0] mac_tag_s1_q;
  reg [TAG_W-1:0] mac_tag_s2_q;
  reg [TAG_W-1:0] mac_tag_s3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_valid_q <= 3'b000;
    end else if (mac_clear) begin
      mac_valid_q <= 3'b000;
    end else begin
      mac_valid_q <= {mac_valid_q[1:0], mac_go_s0};
    end
  end

  always @(posedge clk) begin
    mac_tag_s1_q <= mac_tag_s0;
    mac_tag_s2_q <= mac_tag_s1_q;
    mac_tag_s3_q <= mac_tag_s2_q;
  end

  // ---------------------------------------------------------------------------
  // Operand registers
  // ---------------------------------------------------------------------------
  reg signed [A_W-1:0] mac_a_s1_q;
  reg signed [B_W-1:0] mac_b_s1_q;

  always @(posedge clk) begin
    if (mac_go_s0) begin
      mac_a_s1_q <= mac_a_s0;
      mac_b_s1_q <= mac_b_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  // b is cut into four slices so that each product stage stays short. The
  // lower slices are unsigned and get a zero sign bit.
  wire signed [B0_W:0] b0_s1 = {1'b0, mac_b_s1_q[B0_W-1:0]};
  wire signed [B1_W:0] b1_s1 = {1'b0, mac_b_s1_q[B1_LSB+:B1_W]};
  wire signed [B2_W:0] b2_s1 = {1'b0, mac_b_s1_q[B2_LSB+:B2_W]};
  wire signed [B3_W-1:0] b3_s1 = mac_b_s1_q[B_W-1:B3_LSB];

  reg signed [A_W+B0_W:0] mac_pp0_s2_q;
  reg signed [A_W+B1_W:0] mac_pp1_s2_q;
  reg signed [A_W+B2_W:0] mac_pp2_s2_q;
  reg signed [A_W+B3_W-1:0] mac_pp3_s2_q;

  always @(posedge clk) begin
    mac_pp0_s2_q <= mac_a_s1_q * b0_s1;
    mac_pp1_s2_q <= mac_a_s1_q * b1_s1;
    mac_pp2_s2_q <= mac_a_s1_q * b2_s1;
    mac_pp3_s2_q <= mac_a_s1_q * b3_s1;
  end

  // ---------------------------------------------------------------------------
  // Sum
  // ---------------------------------------------------------------------------
  wire signed [P_W-1:0] pp0_ext = {{(P_W - A_W - B0_W - 1) {mac_pp0_s2_q[A_W+B0_W]}}, mac_pp0_s2_q};
  wire signed [P_W-1:0] pp1_ext = {
    {(P_W - A_W - B1_W - 1 - B1_LSB) {mac_pp1_s2_q[A_W+B1_W]}}, mac_pp1_s2_q, {B1_LSB{1'b0}}
  };
  wire signed [P_W-1:0] pp2_ext = {
    {(P_W - A_W - B2_W - 1 - B2_LSB) {mac_pp2_s2_q[A_W+B2_W]}}, mac_pp2_s2_q, {B2_LSB{1'b0}}
  };
  wire signed [P_W-1:0] pp3_ext = {mac_pp3_s2_q, {B3_LSB{1'b0}}};

  reg signed [P_W-1:0] mac_p_s3_q;

  always @(posedge clk) begin
    mac_p_s3_q <= pp0_ext + pp1_ext + pp2_ext + pp3_ext;
  end

  assign mac_valid_s3 = mac_valid_q[2];
  assign mac_tag_s3   = mac_tag_s3_q;
  assign mac_p_s3     = mac_p_s3_q;

endmodule
