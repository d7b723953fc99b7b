// =============================================================================
// ga_fe.v : front-end port, mixer and resampler
// =============================================================================

module ga_fe (
    input  wire        clk,
    input  wire        rst_n,
    // sample port
    input  wire        fe_valid,
    input  wire [ 1:0] fe_i,
    input  wire [ 1:0] fe_q,
    input  wire [47:0] fe_count,
    // configuration, latched at capture start
    input  wire [31:0] cfg_if_step,
    input  wire [31:0] cfg_osc_offset,
    input  wire [31:0] cfg_dec_step,
    input  wire [ 9:0] cfg_quant_thresh,
    // capture control
    input  wire        cap_fe_run,
    // captured samples
    output wire        fe_smp_valid,
    output wire [ 3:0] fe_smp,
    output wire [47:0] fe_tag
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer MIX_W   = 4;  // table value, +/-7
  localparam integer PROD_W  = 6;  // sample times table value, +/-21
  localparam integer MIXED_W = 7;  // mixed component, +/-42
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Mixer table and 2-bit products
  // ---------------------------------------------------------------------------
  function [MIX_W-1:0] fe_mix_cos;
    input [GA_MIX_IDX_W-1:0] index;
    begin
      case (index)
        4'd0:    fe_mix_cos = 4'sd7;
        4'd1:    fe_mix_cos = 4'sd6;
        4'd2:    fe_mix_cos = 4'sd5;
        4'd3:    fe_mix_cos = 4'sd3;
        4'd4:    fe_mix_cos = 4'sd0;
        4'd5:    fe_mix_cos = -4'sd3;
        4'd6:    fe_mix_cos = -4'sd5;
        4'd7:    fe_mix_cos = -4'sd6;
        4'd8:    fe_mix_cos = -4'sd7;
        4'd9:    fe_mix_cos = -4'sd6;
        4'd10:   fe_mix_cos = -4'sd5;
        4'd11:   fe_mix_cos = -4'sd3;
        4'd12:   fe_mix_cos = 4'sd0;
        4'd13:   fe_mix_cos = 4'sd3;
        4'd14:   fe_mix_cos = 4'sd5;
        default: fe_mix_cos = 4'sd6;
      endcase
    end
  endfunction

  // Port sample {sign, mag} times a table value, x3 as x + 2x
  function signed [PROD_W-1:0] fe_mul;
    input [1:0] sample;
    input signed [MIX_W-1:0] coef;
    reg signed [PROD_W-1:0] coef_ext;
    reg signed [PROD_W-1:0] scaled;
    begin
      coef_ext = {{(PROD_W - MIX_W) {coef[MIX_W-1]}}, coef};
      scaled   = sample[0] ? (coef_ext + (coef_ext <<< 1)) : coef_ext;
      fe_mul   = sample[1] ? -scaled : scaled;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Capture start and configuration
  // ---------------------------------------------------------------------------
  // The first accepted sample after cap_fe_run rises restarts every
  // accumulator, so the configuration is taken straight from the ports on
  // that sample.
  wire                 fe_accept = fe_valid & cap_fe_run;
  reg                  fe_first_q;
  wire                 fe_start = fe_accept & fe_first_q;
  wire [ GA_NCO_W-1:0] fe_cfg_step = cfg_if_step + cfg_osc_offset;

  reg  [ GA_NCO_W-1:0] fe_step_q;
  reg  [ GA_NCO_W-1:0] fe_dec_q;
  reg  [GA_QTHR_W-1:0] fe_thresh_q;
  reg  [ GA_TAG_W-1:0] fe_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_first_q  <= 1'b1;
      fe_step_q   <= {GA_NCO_W{1'b0}};
      fe_dec_q    <= {GA_NCO_W{1'b0}};
      fe_thresh_q <= {GA_QTHR_W{1'b0}};
      fe_tag_q    <= {GA_TAG_W{1'b0}};
    end else begin
      if (!cap_fe_run) begin
        fe_first_q <= 1'b1;
      end else if (fe_accept) begin
        fe_first_q <= 1'b0;
      end

      if (fe_start) begin
        fe_step_q   <= fe_cfg_step;
        fe_dec_q    <= cfg_dec_step;
        fe_thresh_q <= cfg_quant_thresh;
        fe_tag_q    <= fe_count;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: IF and decimation oscillators
  // ---------------------------------------------------------------------------
  reg  [    GA_NCO_W-1:0] fe_phase_q;
  reg  [    GA_NCO_W-1:0] fe_dec_acc_q;
  wire [      GA_NCO_W:0] fe_dec_sum = {1'b0, fe_dec_acc_q} + {1'b0, fe_dec_q};

  reg                     fe_valid_s0;
  reg                     fe_first_s0;
  reg                     fe_dump_s0;
  reg  [GA_MIX_IDX_W-1:0] fe_index_s0;
  reg  [             1:0] fe_i_s0;
  reg  [             1:0] fe_q_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_phase_q   <= {GA_NCO_W{1'b0}};
      fe_dec_acc_q <= {GA_NCO_W{1'b0}};
      fe_valid_s0  <= 1'b0;
      fe_first_s0  <= 1'b0;
      fe_dump_s0   <= 1'b0;
      fe_index_s0  <= {GA_MIX_IDX_W{1'b0}};
      fe_i_s0      <= 2'b00;
      fe_q_s0      <= 2'b00;
    end else begin
      fe_valid_s0 <= fe_accept;
      if (fe_accept) begin
        fe_first_s0 <= fe_first_q;
        fe_i_s0     <= fe_i;
        fe_q_s0     <= fe_q;
        if (fe_first_q) begin
          fe_phase_q   <= fe_cfg_step;
          fe_dec_acc_q <= cfg_dec_step;
          fe_index_s0  <= {GA_MIX_IDX_W{1'b0}};
          fe_dump_s0   <= 1'b0;
        end else begin
          fe_phase_q   <= fe_phase_q + fe_step_q;
          fe_dec_acc_q <= fe_dec_sum[GA_NCO_W-1:0];
          fe_index_s0  <= fe_phase_q[GA_NCO_W-1-:GA_MIX_IDX_W];
          fe_dump_s0   <= fe_dec_sum[GA_NCO_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: mixer
  // ---------------------------------------------------------------------------
  // MS[t] is MC[t - 4], a quarter turn behind.
  wire signed [  MIX_W-1:0] fe_mc = fe_mix_cos(fe_index_s0);
  wire signed [  MIX_W-1:0] fe_ms = fe_mix_cos(fe_index_s0 - 4'd4);

  wire signed [ PROD_W-1:0] fe_i_mc = fe_mul(fe_i_s0, fe_mc);
  wire signed [ PROD_W-1:0] fe_q_ms = fe_mul(fe_q_s0, fe_ms);
  wire signed [ PROD_W-1:0] fe_q_mc = fe_mul(fe_q_s0, fe_mc);
  wire signed [ PROD_W-1:0] fe_i_ms = fe_mul(fe_i_s0, fe_ms);

  reg                       fe_valid_s1;
  reg                       fe_first_s1;
  reg                       fe_dump_s1;
  reg signed  [MIXED_W-1:0] fe_mi_s1;
  reg signed  [MIXED_W-1:0] fe_mq_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s1 <= 1'b0;
      fe_first_s1 <= 1'b0;
      fe_dump_s1  <= 1'b0;
      fe_mi_s1    <= {MIXED_W{1'b0}};
      fe_mq_s1    <= {MIXED_W{1'b0}};
    end else begin
      fe_valid_s1 <= fe_valid_s0 & cap_fe_run;
      if (fe_valid_s0) begin
        fe_first_s1 <= fe_first_s0;
        fe_dump_s1  <= fe_dump_s0;
        fe_mi_s1    <= {fe_i_mc[PROD_W-1], fe_i_mc} + {fe_q_ms[PROD_W-1], fe_q_ms};
        fe_mq_s1    <= {fe_q_mc[PROD_W-1], fe_q_mc} - {fe_i_ms[PROD_W-1], fe_i_ms};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: window sums
  // ---------------------------------------------------------------------------
  reg signed [GA_FE_SUM_W-1:0] fe_sum_i_q;
  reg signed [GA_FE_SUM_W-1:0] fe_sum_q_q;

  wire signed [GA_FE_SUM_W-1:0] fe_base_i = fe_first_s1 ? {GA_FE_SUM_W{1'b0}} : fe_sum_i_q;
  wire signed [GA_FE_SUM_W-1:0] fe_base_q = fe_first_s1 ? {GA_FE_SUM_W{1'b0}} : fe_sum_q_q;
  wire signed [GA_FE_SUM_W-1:0] fe_next_i = fe_base_i
      + {{(GA_FE_SUM_W - MIXED_W) {fe_mi_s1[MIXED_W-1]}}, fe_mi_s1};
  wire signed [GA_FE_SUM_W-1:0] fe_next_q = fe_base_q
      + {{(GA_FE_SUM_W - MIXED_W) {fe_mq_s1[MIXED_W-1]}}, fe_mq_s1};

  reg fe_valid_s2;
  reg signed [GA_FE_SUM_W-1:0] fe_win_i_s2;
  reg signed [GA_FE_SUM_W-1:0] fe_win_q_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_sum_i_q  <= {GA_FE_SUM_W{1'b0}};
      fe_sum_q_q  <= {GA_FE_SUM_W{1'b0}};
      fe_valid_s2 <= 1'b0;
      fe_win_i_s2 <= {GA_FE_SUM_W{1'b0}};
      fe_win_q_s2 <= {GA_FE_SUM_W{1'b0}};
    end else begin
      fe_valid_s2 <= fe_valid_s1 & fe_dump_s1 & cap_fe_run;
      if (fe_valid_s1) begin
        if (fe_dump_s1) begin
          fe_sum_i_q  <= {GA_FE_SUM_W{1'b0}};
          fe_sum_q_q  <= {GA_FE_SUM_W{1'b0}};
          fe_win_i_s2 <= fe_next_i;
          fe_win_q_s2 <= fe_next_q;
        end else begin
          fe_sum_i_q <= fe_next_i;
          fe_sum_q_q <= fe_next_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: requantizer
  // ---------------------------------------------------------------------------
  // Magnitudes are one bit wider than the sum so that -1024 stays positive.
  wire [GA_FE_SUM_W:0] fe_abs_i = fe_win_i_s2[GA_FE_SUM_W-1]
      ? -{fe_win_i_s2[GA_FE_SUM_W-1], fe_win_i_s2}
      : {1'b0, fe_win_i_s2};
  wire [GA_FE_SUM_W:0] fe_abs_q = fe_win_q_s2[GA_FE_SUM_W-1]
      ? -{fe_win_q_s2[GA_FE_SUM_W-1], fe_win_q_s2}
      : {1'b0, fe_win_q_s2};
  wire [GA_FE_SUM_W:0] fe_thresh_ext = {{(GA_FE_SUM_W + 1 - GA_QTHR_W) {1'b0}}, fe_thresh_q};

  reg fe_valid_s3;
  reg [GA_SMP_W-1:0] fe_smp_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s3 <= 1'b0;
      fe_smp_s3   <= {GA_SMP_W{1'b0}};
    end else begin
      fe_valid_s3 <= fe_valid_s2 & cap_fe_run;
      if (fe_valid_s2) begin
        fe_smp_s3 <= {
          fe_win_i_s2[GA_FE_SUM_W-1],
          fe_abs_i >= fe_thresh_ext,
          fe_win_q_s2[GA_FE_SUM_W-1],
          fe_abs_q >= fe_thresh_ext
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The last stage is gated with cap_fe_run so that no sample is offered on
  // the cycle after the capture ends.
  assign fe_smp_valid = fe_valid_s3 & cap_fe_run;
  assign fe_smp       = fe_smp_s3;
  assign fe_tag       = fe_tag_q;

endmodule
