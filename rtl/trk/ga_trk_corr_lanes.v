// =============================================================================
// ga_trk_corr_lanes.v : 16-lane early, prompt and late datapath
// =============================================================================

module ga_trk_corr_lanes (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lane_clear,
    // slot constants
    input  wire         lane_slot_load,
    input  wire [ 15:0] lane_code_hi,
    input  wire [ 15:0] lane_carr_hi,
    input  wire [ 17:0] lane_dither_ofs,
    input  wire [  4:0] lane_spacing,
    // position stages
    input  wire         lane_adv,
    input  wire [ 15:0] lane_frac_hi,
    input  wire [ 15:0] lane_phase_hi,
    input  wire [  3:0] lane_window,
    output wire [ 15:0] lane_hit,
    // word issue
    input  wire         lane_tok_valid,
    input  wire [ 15:0] lane_tok_mask,
    input  wire         lane_tok_last,
    input  wire         lane_tok_int,
    input  wire         lane_tok_restart,
    input  wire [ 63:0] lane_rd_data,
    // accumulators
    input  wire [  2:0] lane_acc_wr_rows,
    input  wire [ 63:0] lane_acc_wr_data,
    output wire [143:0] lane_acc_rd_data,
    // results
    output wire         lane_int_valid,
    output wire [143:0] lane_int_data,
    output wire         lane_last_valid
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer LANES = GA_TRK_LANES;
  localparam integer MIX_W = 6;
  localparam integer SUM_W = 11;
  localparam integer ACC_W = GA_TRK_ACC_W;
  localparam integer ACCS = 6;

  // ---------------------------------------------------------------------------
  // Word control stages
  // ---------------------------------------------------------------------------
  // Stage 1 has the read in flight, stage 2 the samples, stage 3 the head
  // sums and stage 4 the six sums for the accumulators. load_carr marks the
  // cycle after the slot load for the checkers, and synthesis drops it.
  /* verilator lint_off UNUSEDSIGNAL */
  reg             load_carr;
  /* verilator lint_on UNUSEDSIGNAL */
  reg             w1_valid;
  reg [LANES-1:0] w1_mask;
  reg             w1_last;
  reg             w1_int;
  reg             w1_restart;
  reg             w2_valid;
  reg [LANES-1:0] w2_mask;
  reg             w2_last;
  reg             w2_int;
  reg             w2_restart;
  reg [     63:0] w2_data;
  reg             w3_valid;
  reg             w3_last;
  reg             w3_int;
  reg             w3_restart;
  reg             w4_valid;
  reg             w4_last;
  reg             w4_int;
  reg             w4_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_carr  <= 1'b0;
      w1_valid   <= 1'b0;
      w1_mask    <= {LANES{1'b0}};
      w1_last    <= 1'b0;
      w1_int     <= 1'b0;
      w1_restart <= 1'b0;
      w2_valid   <= 1'b0;
      w2_mask    <= {LANES{1'b0}};
      w2_last    <= 1'b0;
      w2_int     <= 1'b0;
      w2_restart <= 1'b0;
      w2_data    <= 64'd0;
      w3_valid   <= 1'b0;
      w3_last    <= 1'b0;
      w3_int     <= 1'b0;
      w3_restart <= 1'b0;
      w4_valid   <= 1'b0;
      w4_last    <= 1'b0;
      w4_int     <= 1'b0;
      w4_restart <= 1'b0;
    end else begin
      load_carr  <= lane_slot_load;
      w1_valid   <= lane_tok_valid & ~lane_clear;
      w1_mask    <= lane_tok_mask;
      w1_last    <= lane_tok_last;
      w1_int     <= lane_tok_int;
      w1_restart <= lane_tok_restart;
      w2_valid   <= w1_valid & ~lane_clear;
      w2_mask    <= w1_mask;
      w2_last    <= w1_last;
      w2_int     <= w1_int;
      w2_restart <= w1_restart;
      w2_data    <= lane_rd_data;
      w3_valid   <= w2_valid & ~lane_clear;
      w3_last    <= w2_last;
      w3_int     <= w2_int;
      w3_restart <= w2_restart;
      w4_valid   <= w3_valid & ~lane_clear;
      w4_last    <= w3_last;
      w4_int     <= w3_int;
      w4_restart <= w3_restart;
    end
  end

  // ---------------------------------------------------------------------------
  // Chip selection
  // ---------------------------------------------------------------------------
  wire [3:0] w2_edge_e;
  wire [3:0] w2_edge_p;
  wire [3:0] w2_edge_l;
  wire [2:0] w2_next;

  ga_trk_lane_chip u_chip (
      .clk            (clk),
      .rst_n          (rst_n),
      .chip_code_hi   (lane_code_hi),
      .chip_dither_ofs(lane_dither_ofs),
      .chip_spacing   (lane_spacing),
      .chip_adv       (lane_adv),
      .chip_frac_hi   (lane_frac_hi),
      .chip_hit       (lane_hit),
      .chip_window    (lane_window),
      .chip_edge_e    (w2_edge_e),
      .chip_edge_p    (w2_edge_p),
      .chip_edge_l    (w2_edge_l),
      .chip_next      (w2_next)
  );

  // ---------------------------------------------------------------------------
  // Carrier mixing
  // ---------------------------------------------------------------------------
  wire [    LANES*4-1:0] w2_index;
  wire [LANES*MIX_W-1:0] w2_mix_i;
  wire [LANES*MIX_W-1:0] w2_mix_q;
  wire [      LANES-1:0] w2_neg_i;
  wire [      LANES-1:0] w2_neg_q;

  ga_trk_lane_carrier u_carrier (
      .clk          (clk),
      .rst_n        (rst_n),
      .carr_word_hi (lane_carr_hi),
      .carr_adv     (lane_adv),
      .carr_phase_hi(lane_phase_hi),
      .carr_index   (w2_index)
  );

  ga_trk_lane_mix u_mix (
      .mix_data (w2_data),
      .mix_index(w2_index),
      .mix_mask (w2_mask),
      .mix_i    (w2_mix_i),
      .mix_q    (w2_mix_q),
      .mix_neg_i(w2_neg_i),
      .mix_neg_q(w2_neg_q)
  );

  // ---------------------------------------------------------------------------
  // Sums
  // ---------------------------------------------------------------------------
  wire [ACCS*SUM_W-1:0] w4_sum_all;
  wire [      ACCS-1:0] w4_carry;

  ga_trk_lane_sum u_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .sum_mix_i (w2_mix_i),
      .sum_mix_q (w2_mix_q),
      .sum_neg_i (w2_neg_i),
      .sum_neg_q (w2_neg_q),
      .sum_edge_e(w2_edge_e),
      .sum_edge_p(w2_edge_p),
      .sum_edge_l(w2_edge_l),
      .sum_next  (w2_next),
      .sum_total (w4_sum_all),
      .sum_carry (w4_carry)
  );

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  ga_trk_lane_acc u_acc (
      .clk        (clk),
      .rst_n      (rst_n),
      .acc_valid  (w4_valid),
      .acc_restart(w4_restart),
      .acc_sum    (w4_sum_all),
      .acc_carry  (w4_carry),
      .acc_new    (lane_int_data),
      .acc_wr_rows(lane_acc_wr_rows),
      .acc_wr_data(lane_acc_wr_data),
      .acc_rd_data(lane_acc_rd_data)
  );

  // Per-accumulator views of stage 4, read by the correlator's checker. The
  // accumulators are taken from the state row port, which carries their
  // registers. A
  // stage 4 sum is a value plus its carry, and the value has the sign of
  // the sum except for a zero sent as -1 and a carry, which moves nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] w4_sum [0:ACCS-1];
  wire signed [ACC_W-1:0] acc_now[0:ACCS-1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar a;

  generate
    for (a = 0; a < ACCS; a = a + 1) begin : g_view
      assign w4_sum[a]  = w4_sum_all[SUM_W*a+:SUM_W];
      assign acc_now[a] = lane_acc_rd_data[ACC_W*a+:ACC_W];
    end
  endgenerate

  assign lane_int_valid  = w4_valid & w4_int;
  assign lane_last_valid = w4_valid & w4_last;

endmodule
