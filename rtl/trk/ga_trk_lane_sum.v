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
  localparam integer RUN_W = 10;
  localparam integer SUM_W = 11;
  localparam integer EDGE_W = 4;
  localparam integer ACCS = 6;

  localparam integer PAIRS = LANES / 2;

  // ---------------------------------------------------------------------------
  // Word stage 2: runs and heads
  // ---------------------------------------------------------------------------
  // The chip of a word changes sign after the edge lane of each position,
  // so each of the six sums is c_next x (total - 2 head), with head the sum
  // of lanes 0 to the edge. Lane terms are offset by 32, so the pair sums
  // and the runs of pairs up the word are unsigned, and the offsets are
  // taken out in stage 3. A head of n lanes is the run of n / 2 pairs plus
  // lane n - 1 when n is odd.
  wire [MIX_W-1:0] term_i[0:LANES-1];
  wire [MIX_W-1:0] term_q[0:LANES-1];
  wire [RUN_W-1:0] run_i [  0:PAIRS];
  wire [RUN_W-1:0] run_q [  0:PAIRS];

  genvar g;

  // Brackets negated modulo 64, which turns 32 + b into 32 - b
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_term
      assign term_i[g] = sum_neg_i[g] ? 6'd0 - sum_mix_i[MIX_W*g+:MIX_W] : sum_mix_i[MIX_W*g+:MIX_W];
      assign term_q[g] = sum_neg_q[g] ? 6'd0 - sum_mix_q[MIX_W*g+:MIX_W] : sum_mix_q[MIX_W*g+:MIX_W];
    end
  endgenerate

  assign run_i[0] = {RUN_W{1'b0}};
  assign run_q[0] = {RUN_W{1'b0}};

  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_pair
      wire [RUN_W-1:0] pair_i;
      wire [RUN_W-1:0] pair_q;

      assign pair_i = {{(RUN_W - MIX_W) {1'b0}}, term_i[2*g]} +
          {{(RUN_W - MIX_W) {1'b0}}, term_i[2*g+1]};
      assign pair_q = {{(RUN_W - MIX_W) {1'b0}}, term_q[2*g]} +
          {{(RUN_W - MIX_W) {1'b0}}, term_q[2*g+1]};
      assign run_i[g+1] = run_i[g] + pair_i;
      assign run_q[g+1] = run_q[g] + pair_q;
    end
  endgenerate

  // Accumulator order IE, QE, IP, QP, IL, QL
  wire [EDGE_W-1:0] edge_lane[     0:2];
  wire [  EDGE_W:0] w2_count [     0:2];
  wire [ RUN_W-2:0] w2_run   [0:ACCS-1];
  wire [ MIX_W-1:0] w2_lane  [0:ACCS-1];

  assign edge_lane[0] = sum_edge_e;
  assign edge_lane[1] = sum_edge_p;
  assign edge_lane[2] = sum_edge_l;

  // Heads are picked as an AND-OR of the candidates under decoded edges,
  // which maps smaller than a multiplexer tree here.
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_head
      wire [      2:0] last_pair;
      wire             odd;
      reg  [RUN_W-2:0] run_pick_i;
      reg  [RUN_W-2:0] run_pick_q;
      reg  [MIX_W-1:0] lane_pick_i;
      reg  [MIX_W-1:0] lane_pick_q;

      assign w2_count[g] = {1'b0, edge_lane[g]} + 1'b1;
      assign last_pair   = w2_count[g][3:1];
      assign odd         = w2_count[g][0];

      always @(*) begin : p_pick
        integer k;

        run_pick_i  = {(RUN_W - 1) {1'b0}};
        run_pick_q  = {(RUN_W - 1) {1'b0}};
        lane_pick_i = {MIX_W{1'b0}};
        lane_pick_q = {MIX_W{1'b0}};
        for (k = 1; k <= PAIRS; k = k + 1) begin
          run_pick_i = run_pick_i |
              (run_i[k][RUN_W-2:0] & {(RUN_W - 1) {w2_count[g][EDGE_W:1] == k[EDGE_W-1:0]}});
          run_pick_q = run_pick_q |
              (run_q[k][RUN_W-2:0] & {(RUN_W - 1) {w2_count[g][EDGE_W:1] == k[EDGE_W-1:0]}});
        end
        for (k = 0; k < PAIRS; k = k + 1) begin
          lane_pick_i = lane_pick_i | (term_i[2*k] & {MIX_W{odd && last_pair == k[2:0]}});
          lane_pick_q = lane_pick_q | (term_q[2*k] & {MIX_W{odd && last_pair == k[2:0]}});
        end
      end

      assign w2_run[2*g]    = run_pick_i;
      assign w2_run[2*g+1]  = run_pick_q;
      assign w2_lane[2*g]   = lane_pick_i;
      assign w2_lane[2*g+1] = lane_pick_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Word stage 3: chip signs
  // ---------------------------------------------------------------------------
  reg [ RUN_W-2:0] w3_run  [0:ACCS-1];
  reg [ MIX_W-1:0] w3_lane [0:ACCS-1];
  reg [EDGE_W-1:0] w3_count[     0:2];
  reg [ RUN_W-1:0] w3_total[     0:1];
  reg [       2:0] w3_next;

  always @(posedge clk or negedge rst_n) begin : p_head
    integer m;

    if (!rst_n) begin
      for (m = 0; m < ACCS; m = m + 1) begin
        w3_run[m]  <= {(RUN_W - 1) {1'b0}};
        w3_lane[m] <= {MIX_W{1'b0}};
      end
      for (m = 0; m < 3; m = m + 1) begin
        w3_count[m] <= {EDGE_W{1'b0}};
      end
      w3_total[0] <= {RUN_W{1'b0}};
      w3_total[1] <= {RUN_W{1'b0}};
      w3_next     <= 3'd0;
    end else begin
      for (m = 0; m < ACCS; m = m + 1) begin
        w3_run[m]  <= w2_run[m];
        w3_lane[m] <= w2_lane[m];
      end
      for (m = 0; m < 3; m = m + 1) begin
        w3_count[m] <= w2_count[m][EDGE_W-1:0];
      end
      w3_total[0] <= run_i[PAIRS];
      w3_total[1] <= run_q[PAIRS];
      w3_next     <= sum_next;
    end
  end

  // The total carries an offset of 512 and a head of n lanes one of 32 n,
  // so total - 2 head is corrected by 64 n + 512, whose top four bits are n
  // with its top bit inverted. A sum of 16 lanes is within plus or minus
  // 480 and is formed modulo 1024, which leaves the top bit of a head
  // unused.
  wire [RUN_W-1:0] w3_diff[0:ACCS-1];

  genvar a;

  generate
    for (a = 0; a < ACCS; a = a + 1) begin : g_sign
      wire [RUN_W-2:0] head;

      assign head = w3_run[a] + {{(RUN_W - MIX_W - 1) {1'b0}}, w3_lane[a]};
      assign w3_diff[a] = w3_total[a%2] + {~w3_count[a/2][EDGE_W-1], w3_count[a/2][EDGE_W-2:0], 6'd0} -
          {head, 1'b0};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Word stage 4: sums
  // ---------------------------------------------------------------------------
  // A chip bit of 1 is the value -1. A negative sum is passed on as its
  // ones' complement and a carry for the accumulator's adder.
  reg [RUN_W-1:0] w4_sum  [0:ACCS-1];
  reg [      2:0] w4_next;

  always @(posedge clk or negedge rst_n) begin : p_sum
    integer m;

    if (!rst_n) begin
      for (m = 0; m < ACCS; m = m + 1) begin
        w4_sum[m] <= {RUN_W{1'b0}};
      end
      w4_next <= 3'd0;
    end else begin
      for (m = 0; m < ACCS; m = m + 1) begin
        w4_sum[m] <= w3_diff[m] ^ {RUN_W{w3_next[m/2]}};
      end
      w4_next <= w3_next;
    end
  end

  generate
    for (a = 0; a < ACCS; a = a + 1) begin : g_out
      assign sum_total[SUM_W*a+:SUM_W] = {w4_sum[a][RUN_W-1], w4_sum[a]};
      assign sum_carry[a]              = w4_next[a/2];
    end
  endgenerate

endmodule
