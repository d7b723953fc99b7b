// =============================================================================
// ga_peak.v : peak search, best bin and ratio test
// =============================================================================

module ga_peak (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_abort,
    // scan control
    input  wire        seq_scan_start,
    input  wire        seq_scan_first,
    input  wire [ 5:0] seq_scan_bin,
    input  wire [ 7:0] seq_thresh,
    input  wire [ 6:0] acc_exp,
    output wire        peak_busy,
    output wire        peak_done,
    // accumulator read
    output wire        peak_rd_en,
    output wire [ 8:0] peak_rd_addr,
    input  wire [71:0] acc_rd_data,
    // best bin of the job
    output wire [ 5:0] peak_best_bin,
    output wire [10:0] peak_best_phase,
    output wire [17:0] peak_best_p1,
    output wire [17:0] peak_best_p2,
    output wire [ 6:0] peak_best_exp,
    output wire        peak_detect
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes and states
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer LANES     = GA_ACC_ROW_W / GA_ACC_W;
  localparam integer LANE_W    = GA_IDX_W - GA_ACC_AW;
  localparam integer WIDE_W    = 2 * GA_ACC_W;
  localparam integer SHIFT_W   = $clog2(GA_ACC_W + 1);
  localparam integer THR_FRAC  = 4;
  localparam integer PROD_W    = GA_THR_W + GA_ACC_W;
  localparam integer STATE_W   = 3;
  localparam integer EXCL_WRAP = GA_N - GA_EXCL;

  localparam [GA_ACC_AW-1:0] LAST_ROW   = {GA_ACC_AW{1'b1}};
  localparam [ GA_IDX_W-1:0] EXCL_BELOW = GA_EXCL[GA_IDX_W-1:0];
  localparam [ GA_IDX_W-1:0] EXCL_ABOVE = EXCL_WRAP[GA_IDX_W-1:0];
  localparam [ GA_EXP_W-1:0] EXP_CLAMP  = GA_ACC_W[GA_EXP_W-1:0];
  localparam [  SHIFT_W-1:0] SHIFT_MAX  = GA_ACC_W[SHIFT_W-1:0];

  localparam [STATE_W-1:0] ST_IDLE   = 3'd0;
  localparam [STATE_W-1:0] ST_READ1  = 3'd1;
  localparam [STATE_W-1:0] ST_DRAIN1 = 3'd2;
  localparam [STATE_W-1:0] ST_READ2  = 3'd3;
  localparam [STATE_W-1:0] ST_DRAIN2 = 3'd4;
  localparam [STATE_W-1:0] ST_DONE   = 3'd5;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // verilog_format: off
  reg  [     STATE_W-1:0] peak_state;
  reg                     peak_busy_q;
  reg                     peak_done_q;
  reg                     peak_rd_en_s0;
  reg  [   GA_ACC_AW-1:0] peak_rd_addr_s0;

  reg  [    GA_EXP_W-1:0] peak_exp_q;
  reg  [    GA_BIN_W-1:0] peak_bin_q;
  reg                     peak_first_q;

  reg                     peak_vld_s1;
  reg                     peak_vld_s2;
  reg                     peak_vld_s3;
  reg                     peak_vld_s4;
  reg  [   GA_ACC_AW-1:0] peak_row_s1;
  reg  [   GA_ACC_AW-1:0] peak_row_s2;
  reg  [   GA_ACC_AW-1:0] peak_row_s3;
  reg  [   GA_ACC_AW-1:0] peak_row_s4;

  wire [       LANES-1:0] peak_excl_s1;
  reg  [       LANES-1:0] peak_excl_s2;
  wire [GA_ACC_ROW_W-1:0] peak_kept_s2;
  wire [    GA_ACC_W-1:0] peak_lane0_s2;
  wire [    GA_ACC_W-1:0] peak_lane1_s2;
  wire [    GA_ACC_W-1:0] peak_lane2_s2;
  wire [    GA_ACC_W-1:0] peak_lane3_s2;
  wire                    peak_pair_lo_up_s2;
  wire                    peak_pair_hi_up_s2;
  reg  [    GA_ACC_W-1:0] peak_pair_lo_s3;
  reg  [    GA_ACC_W-1:0] peak_pair_hi_s3;
  reg                     peak_pair_lo_sel_s3;
  reg                     peak_pair_hi_sel_s3;
  wire                    peak_row_up_s3;
  wire                    peak_row_sel_s3;
  reg  [    GA_ACC_W-1:0] peak_row_max_s4;
  reg  [      LANE_W-1:0] peak_row_lane_s4;

  reg  [    GA_ACC_W-1:0] peak_scan_p1;
  reg  [    GA_IDX_W-1:0] peak_scan_phase;
  reg  [    GA_ACC_W-1:0] peak_scan_p2;

  wire                    peak_exp_ge;
  wire [    GA_EXP_W-1:0] peak_exp_diff;
  wire [     SHIFT_W-1:0] peak_exp_shift;
  reg                     peak_cmp_ge_s1;
  reg  [     SHIFT_W-1:0] peak_cmp_shift_s1;
  wire [    GA_ACC_W-1:0] peak_cmp_lead_s1;
  wire [    GA_ACC_W-1:0] peak_cmp_other_s1;
  wire [      WIDE_W-1:0] peak_cmp_scaled_s1;
  wire [      WIDE_W-1:0] peak_cmp_plain_s1;
  wire                    peak_cmp_win_s1;
  reg                     peak_cmp_win_s2;

  reg  [    GA_BIN_W-1:0] peak_best_bin_q;
  reg  [    GA_IDX_W-1:0] peak_best_phase_q;
  reg  [    GA_ACC_W-1:0] peak_best_p1_q;
  reg  [    GA_ACC_W-1:0] peak_best_p2_q;
  reg  [    GA_EXP_W-1:0] peak_best_exp_q;

  reg  [      PROD_W-1:0] peak_det_prod_s1;
  reg  [    GA_ACC_W-1:0] peak_det_p1_s1;
  wire [      PROD_W-1:0] peak_det_p1x16_s1;
  wire                    peak_det_pass_s1;
  reg                     peak_detect_s2;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Scan control
  // ---------------------------------------------------------------------------
  wire peak_start     = seq_scan_start && (peak_state == ST_IDLE);
  wire peak_pass2     = (peak_state == ST_READ2) || (peak_state == ST_DRAIN2);
  wire peak_pipe_busy = peak_vld_s1 || peak_vld_s2 || peak_vld_s3 || peak_vld_s4;
  wire peak_last_row  = (peak_rd_addr_s0 == LAST_ROW);
  wire peak_best_load = (peak_state == ST_DRAIN2) && !peak_pipe_busy && !seq_abort;

  // Pass 2 starts only once pass 1 has left the pipeline, because its
  // exclusion window needs the final phase1.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_state      <= ST_IDLE;
      peak_busy_q     <= 1'b0;
      peak_done_q     <= 1'b0;
      peak_rd_en_s0   <= 1'b0;
      peak_rd_addr_s0 <= {GA_ACC_AW{1'b0}};
    end else if (seq_abort) begin
      peak_state      <= ST_IDLE;
      peak_busy_q     <= 1'b0;
      peak_done_q     <= 1'b0;
      peak_rd_en_s0   <= 1'b0;
      peak_rd_addr_s0 <= {GA_ACC_AW{1'b0}};
    end else begin
      peak_done_q <= 1'b0;
      case (peak_state)
        ST_IDLE: begin
          if (seq_scan_start) begin
            peak_state      <= ST_READ1;
            peak_busy_q     <= 1'b1;
            peak_rd_en_s0   <= 1'b1;
            peak_rd_addr_s0 <= {GA_ACC_AW{1'b0}};
          end
        end
        ST_READ1, ST_READ2: begin
          peak_rd_addr_s0 <= peak_rd_addr_s0 + 1'b1;
          if (peak_last_row) begin
            peak_rd_en_s0 <= 1'b0;
            peak_state    <= peak_pass2 ? ST_DRAIN2 : ST_DRAIN1;
          end
        end
        ST_DRAIN1: begin
          if (!peak_pipe_busy) begin
            peak_state    <= ST_READ2;
            peak_rd_en_s0 <= 1'b1;
          end
        end
        ST_DRAIN2: begin
          if (!peak_pipe_busy) begin
            peak_state  <= ST_DONE;
            peak_done_q <= 1'b1;
          end
        end
        ST_DONE: begin
          peak_state  <= ST_IDLE;
          peak_busy_q <= 1'b0;
        end
        default: begin
          peak_state    <= ST_IDLE;
          peak_busy_q   <= 1'b0;
          peak_rd_en_s0 <= 1'b0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Scan parameters
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_exp_q   <= {GA_EXP_W{1'b0}};
      peak_bin_q   <= {GA_BIN_W{1'b0}};
      peak_first_q <= 1'b0;
    end else if (peak_start) begin
      peak_exp_q   <= acc_exp;
      peak_bin_q   <= seq_scan_bin;
      peak_first_q <= seq_scan_first;
    end
  end

  // ---------------------------------------------------------------------------
  // Exclusion window, s1
  // ---------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_excl
      localparam [LANE_W-1:0] LANE_ID = lane;
      wire [GA_IDX_W-1:0] peak_dist_s1 = {peak_row_s1, LANE_ID} - peak_scan_phase;
      assign peak_excl_s1[lane] = peak_pass2 &&
          ((peak_dist_s1 <= EXCL_BELOW) || (peak_dist_s1 >= EXCL_ABOVE));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read tracking, s1 and s2
  // ---------------------------------------------------------------------------
  // acc_rd_data is the registered RAM output of ga_corr_acc, valid in s2.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_vld_s1  <= 1'b0;
      peak_vld_s2  <= 1'b0;
      peak_row_s1  <= {GA_ACC_AW{1'b0}};
      peak_row_s2  <= {GA_ACC_AW{1'b0}};
      peak_excl_s2 <= {LANES{1'b0}};
    end else begin
      peak_vld_s1  <= peak_rd_en_s0 && !seq_abort;
      peak_vld_s2  <= peak_vld_s1 && !seq_abort;
      peak_row_s1  <= peak_rd_addr_s0;
      peak_row_s2  <= peak_row_s1;
      peak_excl_s2 <= peak_excl_s1;
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign peak_kept_s2[lane*GA_ACC_W+:GA_ACC_W] =
          peak_excl_s2[lane] ? {GA_ACC_W{1'b0}} : acc_rd_data[lane*GA_ACC_W+:GA_ACC_W];
    end
  endgenerate

  assign peak_lane0_s2      = peak_kept_s2[0*GA_ACC_W+:GA_ACC_W];
  assign peak_lane1_s2      = peak_kept_s2[1*GA_ACC_W+:GA_ACC_W];
  assign peak_lane2_s2      = peak_kept_s2[2*GA_ACC_W+:GA_ACC_W];
  assign peak_lane3_s2      = peak_kept_s2[3*GA_ACC_W+:GA_ACC_W];

  // ---------------------------------------------------------------------------
  // Compare tree, s3 and s4
  // ---------------------------------------------------------------------------
  // Every compare is strict, so the lower lane and the earlier row win a tie.
  assign peak_pair_lo_up_s2 = peak_lane1_s2 > peak_lane0_s2;
  assign peak_pair_hi_up_s2 = peak_lane3_s2 > peak_lane2_s2;
  assign peak_row_up_s3     = peak_pair_hi_s3 > peak_pair_lo_s3;
  assign peak_row_sel_s3    = peak_row_up_s3 ? peak_pair_hi_sel_s3 : peak_pair_lo_sel_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_vld_s3         <= 1'b0;
      peak_row_s3         <= {GA_ACC_AW{1'b0}};
      peak_pair_lo_s3     <= {GA_ACC_W{1'b0}};
      peak_pair_hi_s3     <= {GA_ACC_W{1'b0}};
      peak_pair_lo_sel_s3 <= 1'b0;
      peak_pair_hi_sel_s3 <= 1'b0;
      peak_vld_s4         <= 1'b0;
      peak_row_s4         <= {GA_ACC_AW{1'b0}};
      peak_row_max_s4     <= {GA_ACC_W{1'b0}};
      peak_row_lane_s4    <= {LANE_W{1'b0}};
    end else begin
      peak_vld_s3         <= peak_vld_s2 && !seq_abort;
      peak_row_s3         <= peak_row_s2;
      peak_pair_lo_s3     <= peak_pair_lo_up_s2 ? peak_lane1_s2 : peak_lane0_s2;
      peak_pair_hi_s3     <= peak_pair_hi_up_s2 ? peak_lane3_s2 : peak_lane2_s2;
      peak_pair_lo_sel_s3 <= peak_pair_lo_up_s2;
      peak_pair_hi_sel_s3 <= peak_pair_hi_up_s2;

      peak_vld_s4         <= peak_vld_s3 && !seq_abort;
      peak_row_s4         <= peak_row_s3;
      peak_row_max_s4     <= peak_row_up_s3 ? peak_pair_hi_s3 : peak_pair_lo_s3;
      peak_row_lane_s4    <= {peak_row_up_s3, peak_row_sel_s3};
    end
  end

  // ---------------------------------------------------------------------------
  // Running maxima
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_scan_p1    <= {GA_ACC_W{1'b0}};
      peak_scan_phase <= {GA_IDX_W{1'b0}};
      peak_scan_p2    <= {GA_ACC_W{1'b0}};
    end else if (peak_start) begin
      peak_scan_p1    <= {GA_ACC_W{1'b0}};
      peak_scan_phase <= {GA_IDX_W{1'b0}};
      peak_scan_p2    <= {GA_ACC_W{1'b0}};
    end else if (peak_vld_s4) begin
      if (!peak_pass2 && (peak_row_max_s4 > peak_scan_p1)) begin
        peak_scan_p1    <= peak_row_max_s4;
        peak_scan_phase <= {peak_row_s4, peak_row_lane_s4};
      end
      if (peak_pass2 && (peak_row_max_s4 > peak_scan_p2)) begin
        peak_scan_p2 <= peak_row_max_s4;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bin order, peak1 * 2^exp against the held best
  // ---------------------------------------------------------------------------
  // The word with the larger exponent is shifted left by the exponent
  // difference, clamped to GA_ACC_W. The clamp is exact because a nonzero
  // word shifted by GA_ACC_W exceeds every word. The two stages run freely on
  // registers that settle at the end of pass 1, so the verdict is ready long
  // before pass 2 ends.
  assign peak_exp_ge = peak_exp_q >= peak_best_exp_q;
  assign peak_exp_diff = peak_exp_ge ? peak_exp_q - peak_best_exp_q : peak_best_exp_q - peak_exp_q;
  assign peak_exp_shift = (peak_exp_diff > EXP_CLAMP) ? SHIFT_MAX : peak_exp_diff[SHIFT_W-1:0];

  assign peak_cmp_lead_s1 = peak_cmp_ge_s1 ? peak_scan_p1 : peak_best_p1_q;
  assign peak_cmp_other_s1 = peak_cmp_ge_s1 ? peak_best_p1_q : peak_scan_p1;
  assign peak_cmp_scaled_s1 = {{GA_ACC_W{1'b0}}, peak_cmp_lead_s1} << peak_cmp_shift_s1;
  assign peak_cmp_plain_s1 = {{GA_ACC_W{1'b0}}, peak_cmp_other_s1};
  assign peak_cmp_win_s1 = peak_cmp_ge_s1 ? (peak_cmp_scaled_s1 > peak_cmp_plain_s1) :
                                            (peak_cmp_plain_s1 > peak_cmp_scaled_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_cmp_ge_s1    <= 1'b0;
      peak_cmp_shift_s1 <= {SHIFT_W{1'b0}};
      peak_cmp_win_s2   <= 1'b0;
    end else begin
      peak_cmp_ge_s1    <= peak_exp_ge;
      peak_cmp_shift_s1 <= peak_exp_shift;
      peak_cmp_win_s2   <= peak_cmp_win_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Best bin
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_best_bin_q   <= {GA_BIN_W{1'b0}};
      peak_best_phase_q <= {GA_IDX_W{1'b0}};
      peak_best_p1_q    <= {GA_ACC_W{1'b0}};
      peak_best_p2_q    <= {GA_ACC_W{1'b0}};
      peak_best_exp_q   <= {GA_EXP_W{1'b0}};
    end else if (peak_best_load && (peak_first_q || peak_cmp_win_s2)) begin
      peak_best_bin_q   <= peak_bin_q;
      peak_best_phase_q <= peak_scan_phase;
      peak_best_p1_q    <= peak_scan_p1;
      peak_best_p2_q    <= peak_scan_p2;
      peak_best_exp_q   <= peak_exp_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Ratio test, 16 * peak1 >= THRESH * peak2
  // ---------------------------------------------------------------------------
  // peak1 is delayed with the product, so peak_detect always belongs to one
  // best bin. It follows the best registers and seq_thresh by two cycles.
  assign peak_det_p1x16_s1 = {
    {(PROD_W - GA_ACC_W - THR_FRAC) {1'b0}}, peak_det_p1_s1, {THR_FRAC{1'b0}}
  };
  assign peak_det_pass_s1 = (peak_det_p1_s1 != {GA_ACC_W{1'b0}}) &&
      (peak_det_p1x16_s1 >= peak_det_prod_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_det_prod_s1 <= {PROD_W{1'b0}};
      peak_det_p1_s1   <= {GA_ACC_W{1'b0}};
      peak_detect_s2   <= 1'b0;
    end else begin
      peak_det_prod_s1 <= {{GA_ACC_W{1'b0}}, seq_thresh} * {{GA_THR_W{1'b0}}, peak_best_p2_q};
      peak_det_p1_s1   <= peak_best_p1_q;
      peak_detect_s2   <= peak_det_pass_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign peak_busy       = peak_busy_q;
  assign peak_done       = peak_done_q;
  assign peak_rd_en      = peak_rd_en_s0;
  assign peak_rd_addr    = peak_rd_addr_s0;
  assign peak_best_bin   = peak_best_bin_q;
  assign peak_best_phase = peak_best_phase_q;
  assign peak_best_p1    = peak_best_p1_q;
  assign peak_best_p2    = peak_best_p2_q;
  assign peak_best_exp   = peak_best_exp_q;
  assign peak_detect     = peak_detect_s2;

endmodule
