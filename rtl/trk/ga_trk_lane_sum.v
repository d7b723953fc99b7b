// =============================================================================
// ga_trk_lane_sum.v : early, prompt and late sums of the 16 lane terms
// =============================================================================

module ga_trk_lane_sum (
    input  wire        clk,
    input  wire        rst_n,
    // word stage 2
    input  wire [95:0] sum_mix_i,
    input  wire [95:0] sum_mix_q,
    input  wire [15:0] sum_neg_i,
    input  wire [15:0] sum_neg_q,
    input  wire [ 3:0] sum_edge_e,
    input  wire [ 3:0] sum_edge_p,
    input  wire [ 3:0] sum_edge_l,
    input  wire [ 2:0] sum_next,
    // word stage 4
    output wire [65:0] sum_total,
    output wire [ 5:0] sum_carry
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer LANES = GA_TRK_LANES;
  localparam integer MIX_W = 6;
  localparam integer PRE_W = 10;
  localparam integer SUM_W = 11;
  localparam integer EDGE_W = 4;
  localparam integer ACCS = 6;

  localparam integer PAIRS = LANES / 2;

  // Offset sum of count lanes less its offsets
  function automatic signed [SUM_W-1:0] less_offset;
    input [PRE_W-1:0] value;
    input [EDGE_W:0] count;
    begin
      less_offset = $signed({1'b0, value}) - $signed({1'b0, count, 5'd0});
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Word stage 2: head sums
  // ---------------------------------------------------------------------------
  // The chip of a word changes sign after the edge lane of each position,
  // so each of the six sums is c_next x (total - 2 head), with head the sum
  // of lanes 0 to the edge.
  // Lanes are summed in pairs, and the pair sums run up the word. A head
  // of n lanes is the run of n / 2 pairs plus lane n - 1 when n is odd,
  // which keeps the selection to 9 runs and 8 lanes.
  wire [PRE_W-1:0] pair_i[0:PAIRS-1];
  wire [PRE_W-1:0] pair_q[0:PAIRS-1];
  wire [PRE_W-1:0] run_i [  0:PAIRS];
  wire [PRE_W-1:0] run_q [  0:PAIRS];
  wire [MIX_W-1:0] even_i[0:PAIRS-1];
  wire [MIX_W-1:0] even_q[0:PAIRS-1];

  genvar g;

  assign run_i[0] = {PRE_W{1'b0}};
  assign run_q[0] = {PRE_W{1'b0}};

  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_pair
      wire [MIX_W-1:0] lo_i;
      wire [MIX_W-1:0] hi_i;
      wire [MIX_W-1:0] lo_q;
      wire [MIX_W-1:0] hi_q;

      assign lo_i = sum_mix_i[MIX_W*2*g+:MIX_W];
      assign hi_i = sum_mix_i[MIX_W*(2*g+1)+:MIX_W];
      assign lo_q = sum_mix_q[MIX_W*2*g+:MIX_W];
      assign hi_q = sum_mix_q[MIX_W*(2*g+1)+:MIX_W];

      assign even_i[g] = lo_i;
      assign even_q[g] = lo_q;
      assign pair_i[g] = {{(PRE_W - MIX_W) {1'b0}}, lo_i} + {{(PRE_W - MIX_W) {1'b0}}, hi_i} +
          {{(PRE_W - 1) {1'b0}}, sum_neg_i[2*g]} + {{(PRE_W - 1) {1'b0}}, sum_neg_i[2*g+1]};
      assign pair_q[g] = {{(PRE_W - MIX_W) {1'b0}}, lo_q} + {{(PRE_W - MIX_W) {1'b0}}, hi_q} +
          {{(PRE_W - 1) {1'b0}}, sum_neg_q[2*g]} + {{(PRE_W - 1) {1'b0}}, sum_neg_q[2*g+1]};
      assign run_i[g+1] = run_i[g] + pair_i[g];
      assign run_q[g+1] = run_q[g] + pair_q[g];
    end
  endgenerate

  // Accumulator order IE, QE, IP, QP, IL, QL
  wire        [EDGE_W-1:0] edge_lane[     0:2];
  wire signed [ SUM_W-1:0] w2_head  [0:ACCS-1];
  wire signed [ SUM_W-1:0] w2_total [     0:1];

  assign edge_lane[0] = sum_edge_e;
  assign edge_lane[1] = sum_edge_p;
  assign edge_lane[2] = sum_edge_l;

  generate
    for (g = 0; g < 3; g = g + 1) begin : g_head
      wire [ EDGE_W:0] count;
      wire [      2:0] last_pair;
      wire             odd;
      wire [PRE_W-1:0] head_i;
      wire [PRE_W-1:0] head_q;

      assign count = {1'b0, edge_lane[g]} + 1'b1;
      assign last_pair = count[3:1];
      assign odd = count[0];
      assign head_i = run_i[count[4:1]] +
          ({{(PRE_W - MIX_W) {1'b0}}, even_i[last_pair]} & {PRE_W{odd}}) +
          {{(PRE_W - 1) {1'b0}}, odd & sum_neg_i[2*last_pair]};
      assign head_q = run_q[count[4:1]] +
          ({{(PRE_W - MIX_W) {1'b0}}, even_q[last_pair]} & {PRE_W{odd}}) +
          {{(PRE_W - 1) {1'b0}}, odd & sum_neg_q[2*last_pair]};
      assign w2_head[2*g] = less_offset(head_i, count);
      assign w2_head[2*g+1] = less_offset(head_q, count);
    end
  endgenerate

  assign w2_total[0] = less_offset(run_i[PAIRS], 5'd16);
  assign w2_total[1] = less_offset(run_q[PAIRS], 5'd16);

  // ---------------------------------------------------------------------------
  // Word stage 3: chip signs
  // ---------------------------------------------------------------------------
  reg signed [PRE_W-1:0] w3_head [0:ACCS-1];
  reg signed [PRE_W-1:0] w3_total[     0:1];
  reg        [      2:0] w3_next;

  always @(posedge clk or negedge rst_n) begin : p_head
    integer m;

    if (!rst_n) begin
      for (m = 0; m < ACCS; m = m + 1) begin
        w3_head[m] <= {PRE_W{1'b0}};
      end
      w3_total[0] <= {PRE_W{1'b0}};
      w3_total[1] <= {PRE_W{1'b0}};
      w3_next     <= 3'd0;
    end else begin
      for (m = 0; m < ACCS; m = m + 1) begin
        w3_head[m] <= w2_head[m][PRE_W-1:0];
      end
      w3_total[0] <= w2_total[0][PRE_W-1:0];
      w3_total[1] <= w2_total[1][PRE_W-1:0];
      w3_next     <= sum_next;
    end
  end

  // A chip bit of 1 is the value -1. A negative sum is passed on as its
  // ones' complement and a carry for the accumulator's adder.
  wire signed [SUM_W-1:0] w3_diff[0:ACCS-1];

  genvar a;

  generate
    for (a = 0; a < ACCS; a = a + 1) begin : g_sign
      wire signed [SUM_W-1:0] total;
      wire signed [SUM_W-1:0] head;

      assign total = {w3_total[a%2][PRE_W-1], w3_total[a%2]};
      assign head = {w3_head[a][PRE_W-1], w3_head[a]};
      assign w3_diff[a] = total - (head <<< 1);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Word stage 4: sums
  // ---------------------------------------------------------------------------
  reg [SUM_W-1:0] w4_sum[0:ACCS-1];
  reg [ACCS-1:0] w4_carry;

  always @(posedge clk or negedge rst_n) begin : p_sum
    integer m;

    if (!rst_n) begin
      for (m = 0; m < ACCS; m = m + 1) begin
        w4_sum[m] <= {SUM_W{1'b0}};
      end
      w4_carry <= {ACCS{1'b0}};
    end else begin
      for (m = 0; m < ACCS; m = m + 1) begin
        w4_sum[m]   <= w3_diff[m] ^ {SUM_W{w3_next[m/2]}};
        w4_carry[m] <= w3_next[m/2];
      end
    end
  end

  generate
    for (a = 0; a < ACCS; a = a + 1) begin : g_out
      assign sum_total[SUM_W*a+:SUM_W] = w4_sum[a];
    end
  endgenerate

  assign sum_carry = w4_carry;

endmodule
