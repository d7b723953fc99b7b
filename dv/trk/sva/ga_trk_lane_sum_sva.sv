// =============================================================================
// ga_trk_lane_sum_sva.sv : six word sums against a lane by lane sum
// =============================================================================

module ga_trk_lane_sum_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [95:0] sum_mix_i,
    input logic [95:0] sum_mix_q,
    input logic [15:0] sum_neg_i,
    input logic [15:0] sum_neg_q,
    input logic [ 3:0] sum_edge_e,
    input logic [ 3:0] sum_edge_p,
    input logic [ 3:0] sum_edge_l,
    input logic [ 2:0] sum_next,
    input logic [65:0] sum_total,
    input logic [ 5:0] sum_carry
);

  localparam int LANES = 16;
  localparam int ACCS = 6;

  // ---------------------------------------------------------------------------
  // Reference sums
  // ---------------------------------------------------------------------------
  // Lanes up to the edge of a position take the opposite of its next chip
  // and the rest the next chip, a chip bit of 1 being -1. The sums of word stage 2 are due
  // two cycles later as a value plus a carry.
  typedef int sums_t[ACCS];

  function automatic int lane_term(input logic [5:0] value, input logic carry);
    return int'(((value ^ {6{carry}}) + 6'(carry)) & 6'h3f) - 32;
  endfunction

  function automatic int chip_sum(input logic [95:0] value, input logic [15:0] neg,
                                  input logic [3:0] edge_lane, input logic first,
                                  input logic next);
    int total;
    total = 0;
    for (int k = 0; k < LANES; k++) begin
      logic chip;
      chip = (k <= int'(edge_lane)) ? first : next;
      total += chip ? -lane_term(value[6*k+:6], neg[k]) : lane_term(value[6*k+:6], neg[k]);
    end
    return total;
  endfunction

  function automatic int stage_sum(input logic [10:0] value, input logic carry);
    logic [10:0] total;
    total = value + 11'(carry);
    return int'($signed(total));
  endfunction

  sums_t sva_expect[2];
  logic [1:0] sva_filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_expect <= '{default: '{default: 0}};
      sva_filled <= '0;
    end else begin
      sva_expect[0][0] <= chip_sum(sum_mix_i, sum_neg_i, sum_edge_e, !sum_next[0], sum_next[0]);
      sva_expect[0][1] <= chip_sum(sum_mix_q, sum_neg_q, sum_edge_e, !sum_next[0], sum_next[0]);
      sva_expect[0][2] <= chip_sum(sum_mix_i, sum_neg_i, sum_edge_p, !sum_next[1], sum_next[1]);
      sva_expect[0][3] <= chip_sum(sum_mix_q, sum_neg_q, sum_edge_p, !sum_next[1], sum_next[1]);
      sva_expect[0][4] <= chip_sum(sum_mix_i, sum_neg_i, sum_edge_l, !sum_next[2], sum_next[2]);
      sva_expect[0][5] <= chip_sum(sum_mix_q, sum_neg_q, sum_edge_l, !sum_next[2], sum_next[2]);
      sva_expect[1]    <= sva_expect[0];
      sva_filled       <= {sva_filled[0], 1'b1};
    end
  end

  for (genvar a = 0; a < ACCS; a++) begin : g_sum
    a_sum_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
        sva_filled[1] |-> stage_sum(sum_total[11*a+:11], sum_carry[a]) == sva_expect[1][a]);
  end

endmodule

bind ga_trk_lane_sum ga_trk_lane_sum_sva u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .sum_mix_i (sum_mix_i),
    .sum_mix_q (sum_mix_q),
    .sum_neg_i (sum_neg_i),
    .sum_neg_q (sum_neg_q),
    .sum_edge_e(sum_edge_e),
    .sum_edge_p(sum_edge_p),
    .sum_edge_l(sum_edge_l),
    .sum_next  (sum_next),
    .sum_total (sum_total),
    .sum_carry (sum_carry)
);
