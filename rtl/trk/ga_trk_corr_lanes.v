// =============================================================================
// ga_trk_corr_lanes.v : 16-lane early, prompt and late datapath
// =============================================================================

module ga_trk_corr_lanes (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lane_clear,
    // slot constants
    input  wire         lane_slot_load,
    input  wire [ 15:0] lane_carr_hi,
    input  wire [ 17:0] lane_early_ofs,
    input  wire [ 17:0] lane_prompt_ofs,
    input  wire [ 17:0] lane_late_ofs,
    // position stages
    input  wire         lane_adv,
    input  wire [ 15:0] lane_frac_hi,
    input  wire [ 16:0] lane_sum_hi,
    input  wire [ 15:0] lane_phase_hi,
    input  wire [  3:0] lane_window,
    output wire [ 31:0] lane_pos_chip,
    // word issue
    input  wire         lane_tok_valid,
    input  wire [ 15:0] lane_tok_mask,
    input  wire         lane_tok_bank,
    input  wire         lane_tok_last,
    input  wire         lane_tok_int,
    input  wire         lane_tok_restart,
    input  wire [ 63:0] lane_rd_data,
    // accumulator banks
    input  wire         lane_acc_load,
    input  wire         lane_acc_load_bank,
    input  wire [143:0] lane_acc_load_data,
    input  wire         lane_acc_rd_bank,
    output wire [143:0] lane_acc_rd_data,
    // results
    output wire         lane_int_valid,
    output wire [143:0] lane_int_data,
    output wire         lane_last_valid,
    output wire         lane_last_bank
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer LANES = GA_TRK_LANES;
  localparam integer POS_W = 18;
  localparam integer DELTA_W = 17;
  localparam integer MIX_W = 7;
  localparam integer SUM1_W = MIX_W + 1;
  localparam integer SUM2_W = MIX_W + 2;
  localparam integer SUM3_W = MIX_W + 3;
  localparam integer SUM_W = MIX_W + 4;
  localparam integer ACC_W = GA_TRK_ACC_W;
  localparam integer ACCS = 6;
  localparam integer QUARTERS = 4;

  localparam [15:0] CARR_HALF_BIN = 16'd2048;

  localparam signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Carrier table
  // ---------------------------------------------------------------------------
  // Index q x 4 + r of the 16-entry table is the quarter turn q applied to
  // the sample and row r of the first quadrant, cos 7, 6, 5, 3 and sin 0,
  // 3, 5, 6. Each product is a magnitude of sample 1 or 3 times a row.
  function automatic [4:0] cos_mag;
    input mag;
    input [1:0] row;
    begin
      case ({
        mag, row
      })
        3'b000:  cos_mag = 5'd7;
        3'b001:  cos_mag = 5'd6;
        3'b010:  cos_mag = 5'd5;
        3'b011:  cos_mag = 5'd3;
        3'b100:  cos_mag = 5'd21;
        3'b101:  cos_mag = 5'd18;
        3'b110:  cos_mag = 5'd15;
        default: cos_mag = 5'd9;
      endcase
    end
  endfunction

  function automatic [4:0] sin_mag;
    input mag;
    input [1:0] row;
    begin
      case ({
        mag, row
      })
        3'b000:  sin_mag = 5'd0;
        3'b001:  sin_mag = 5'd3;
        3'b010:  sin_mag = 5'd5;
        3'b011:  sin_mag = 5'd6;
        3'b100:  sin_mag = 5'd0;
        3'b101:  sin_mag = 5'd9;
        3'b110:  sin_mag = 5'd15;
        default: sin_mag = 5'd18;
      endcase
    end
  endfunction

  function automatic signed [MIX_W-1:0] signed_mag;
    input neg;
    input [4:0] mag;
    begin
      signed_mag = neg ? -$signed({2'b00, mag}) : $signed({2'b00, mag});
    end
  endfunction

  function automatic [4:0] chip_count;
    input [LANES-1:0] chips;
    integer i;
    begin
      chip_count = 5'd0;
      for (i = 0; i < LANES; i = i + 1) begin
        chip_count = chip_count + {4'd0, chips[i]};
      end
    end
  endfunction

  function automatic signed [ACC_W-1:0] acc_sat_add;
    input signed [ACC_W-1:0] acc;
    input signed [SUM_W-1:0] sum;
    reg signed [ACC_W:0] wide;
    begin
      wide = {acc[ACC_W-1], acc} + {{(ACC_W + 1 - SUM_W) {sum[SUM_W-1]}}, sum};
      if (wide[ACC_W] != wide[ACC_W-1]) begin
        acc_sat_add = wide[ACC_W] ? ACC_MIN : ACC_MAX;
      end else begin
        acc_sat_add = wide[ACC_W-1:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Carrier lane offsets
  // ---------------------------------------------------------------------------
  reg  [16*LANES-1:0] lane_carr_ofs;

  wire [        15:0] carr_odd      [      0:7];
  wire [        15:0] carr_mul      [0:LANES-1];

  assign carr_odd[0] = lane_carr_hi;
  assign carr_odd[1] = lane_carr_hi + (lane_carr_hi << 1);
  assign carr_odd[2] = lane_carr_hi + (lane_carr_hi << 2);
  assign carr_odd[3] = (lane_carr_hi << 3) - lane_carr_hi;
  assign carr_odd[4] = (lane_carr_hi << 3) + lane_carr_hi;
  assign carr_odd[5] = (lane_carr_hi << 3) + carr_odd[1];
  assign carr_odd[6] = (lane_carr_hi << 3) + carr_odd[2];
  assign carr_odd[7] = (lane_carr_hi << 4) - lane_carr_hi;

  genvar g;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_carr_mul
      if (g == 0) begin : g_zero
        assign carr_mul[g] = 16'd0;
      end else if (g % 8 == 0) begin : g_by8
        assign carr_mul[g] = lane_carr_hi << 3;
      end else if (g % 4 == 0) begin : g_by4
        assign carr_mul[g] = carr_odd[g/8] << 2;
      end else if (g % 2 == 0) begin : g_by2
        assign carr_mul[g] = carr_odd[g/4] << 1;
      end else begin : g_odd
        assign carr_mul[g] = carr_odd[g/2];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_carr_ofs[16*g+:16] <= 16'd0;
        end else if (lane_slot_load) begin
          lane_carr_ofs[16*g+:16] <= carr_mul[g] + CARR_HALF_BIN;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Position stage 1: code step of the word
  // ---------------------------------------------------------------------------
  reg  [       15:0] pos1_frac;
  reg  [DELTA_W-1:0] pos1_sum;
  reg  [       15:0] pos1_phase;

  // ---------------------------------------------------------------------------
  // Position stage 2: lane positions and carrier indices
  // ---------------------------------------------------------------------------
  reg  [       15:0] pos2_frac;
  reg  [DELTA_W-1:0] pos2_delta;
  reg  [    POS_W:0] pos2_early;
  reg  [    POS_W:0] pos2_prompt;
  reg  [    POS_W:0] pos2_late;
  reg  [DELTA_W+2:0] pos2_delta3;
  reg  [DELTA_W+2:0] pos2_delta5;
  reg  [       15:0] pos2_phase;

  // ---------------------------------------------------------------------------
  // Position stage 3: lane chips
  // ---------------------------------------------------------------------------
  reg  [        7:0] pos3_sel       [0:LANES-1];
  reg  [        3:0] pos3_carr      [0:LANES-1];

  wire [DELTA_W-1:0] pos1_delta;
  wire [    POS_W:0] pos1_early;
  wire [    POS_W:0] pos1_prompt;
  wire [    POS_W:0] pos1_late;
  wire [DELTA_W+2:0] pos1_delta3;
  wire [DELTA_W+2:0] pos1_delta5;
  wire [DELTA_W+3:0] pos2_prod      [0:LANES-1];
  wire [  POS_W-1:0] pos2_pos       [0:LANES-1];
  wire [    POS_W:0] pos2_early_pos [0:LANES-1];
  wire [    POS_W:0] pos2_prompt_pos[0:LANES-1];
  wire [    POS_W:0] pos2_late_pos  [0:LANES-1];
  wire [       15:0] pos2_carr      [0:LANES-1];

  assign pos1_delta  = pos1_sum - {1'b0, pos1_frac};
  assign pos1_early  = {3'd0, pos1_frac} + {1'b0, lane_early_ofs};
  assign pos1_prompt = {3'd0, pos1_frac} + {1'b0, lane_prompt_ofs};
  assign pos1_late   = {3'd0, pos1_frac} + {1'b0, lane_late_ofs};
  assign pos1_delta3 = {3'd0, pos1_delta} + {2'd0, pos1_delta, 1'b0};
  assign pos1_delta5 = {3'd0, pos1_delta} + {1'b0, pos1_delta, 2'd0};

  // Odd multiples of the lane step, shared by the lanes
  wire [DELTA_W+3:0] pos2_odd[0:7];
  wire [DELTA_W+3:0] pos2_d1;

  assign pos2_d1     = {4'd0, pos2_delta};
  assign pos2_odd[0] = pos2_d1;
  assign pos2_odd[1] = {1'b0, pos2_delta3};
  assign pos2_odd[2] = {1'b0, pos2_delta5};
  assign pos2_odd[3] = (pos2_d1 << 3) - pos2_d1;
  assign pos2_odd[4] = (pos2_d1 << 3) + pos2_d1;
  assign pos2_odd[5] = (pos2_d1 << 3) + pos2_odd[1];
  assign pos2_odd[6] = (pos2_d1 << 3) + pos2_odd[2];
  assign pos2_odd[7] = (pos2_d1 << 4) - pos2_d1;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_pos
      if (g == 0) begin : g_zero
        assign pos2_prod[g] = {(DELTA_W + 4) {1'b0}};
      end else if (g % 8 == 0) begin : g_by8
        assign pos2_prod[g] = pos2_d1 << 3;
      end else if (g % 4 == 0) begin : g_by4
        assign pos2_prod[g] = pos2_odd[g/8] << 2;
      end else if (g % 2 == 0) begin : g_by2
        assign pos2_prod[g] = pos2_odd[g/4] << 1;
      end else begin : g_odd
        assign pos2_prod[g] = pos2_odd[g/2];
      end
      assign pos2_pos[g] = {2'b00, pos2_frac} + {1'b0, pos2_prod[g][DELTA_W+3:4]};
      assign pos2_early_pos[g] = pos2_early + {2'b00, pos2_prod[g][DELTA_W+3:4]};
      assign pos2_prompt_pos[g] = pos2_prompt + {2'b00, pos2_prod[g][DELTA_W+3:4]};
      assign pos2_late_pos[g] = pos2_late + {2'b00, pos2_prod[g][DELTA_W+3:4]};
      assign pos2_carr[g] = pos2_phase + lane_carr_ofs[16*g+:16];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin : p_pos
    integer k;

    if (!rst_n) begin
      pos1_frac <= 16'd0;
      pos1_sum <= {DELTA_W{1'b0}};
      pos1_phase <= 16'd0;
      pos2_frac <= 16'd0;
      pos2_delta <= {DELTA_W{1'b0}};
      pos2_early <= {(POS_W + 1) {1'b0}};
      pos2_prompt <= {(POS_W + 1) {1'b0}};
      pos2_late <= {(POS_W + 1) {1'b0}};
      pos2_delta3 <= {(DELTA_W + 3) {1'b0}};
      pos2_delta5 <= {(DELTA_W + 3) {1'b0}};
      pos2_phase <= 16'd0;
      for (k = 0; k < LANES; k = k + 1) begin
        pos3_sel[k]  <= 8'd0;
        pos3_carr[k] <= 4'd0;
      end
    end else if (lane_adv) begin
      pos1_frac <= lane_frac_hi;
      pos1_sum <= lane_sum_hi;
      pos1_phase <= lane_phase_hi;
      pos2_frac <= pos1_frac;
      pos2_delta <= pos1_delta;
      pos2_early <= pos1_early;
      pos2_prompt <= pos1_prompt;
      pos2_late <= pos1_late;
      pos2_delta3 <= pos1_delta3;
      pos2_delta5 <= pos1_delta5;
      pos2_phase <= pos1_phase;
      for (k = 0; k < LANES; k = k + 1) begin
        pos3_sel[k] <= {
          pos2_pos[k][17:16],
          pos2_early_pos[k][17:16],
          pos2_prompt_pos[k][17:16],
          pos2_late_pos[k][17:16]
        };
        pos3_carr[k] <= pos2_carr[k][15:12];
      end
    end
  end

  // Chip offsets -1 to 2 index the window as 0 to 3, because every lane
  // offset carries an extra 2^16.
  wire [LANES-1:0] pos3_chip_e;
  wire [LANES-1:0] pos3_chip_p;
  wire [LANES-1:0] pos3_chip_l;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_chip
      assign pos3_chip_e[g] = lane_window[pos3_sel[g][5:4]];
      assign pos3_chip_p[g] = lane_window[pos3_sel[g][3:2]];
      assign pos3_chip_l[g] = lane_window[pos3_sel[g][1:0]];
      assign lane_pos_chip[2*g+:2] = pos3_sel[g][7:6];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Word stage 1: read in flight
  // ---------------------------------------------------------------------------
  reg             w1_valid;
  reg [LANES-1:0] w1_mask;
  reg             w1_bank;
  reg             w1_last;
  reg             w1_int;
  reg             w1_restart;
  reg [      3:0] w1_carr    [0:LANES-1];
  reg [LANES-1:0] w1_chip_e;
  reg [LANES-1:0] w1_chip_p;
  reg [LANES-1:0] w1_chip_l;

  // ---------------------------------------------------------------------------
  // Word stage 2: samples registered
  // ---------------------------------------------------------------------------
  reg             w2_valid;
  reg [LANES-1:0] w2_mask;
  reg             w2_bank;
  reg             w2_last;
  reg             w2_int;
  reg             w2_restart;
  reg [      3:0] w2_carr    [0:LANES-1];
  reg [LANES-1:0] w2_chip_e;
  reg [LANES-1:0] w2_chip_p;
  reg [LANES-1:0] w2_chip_l;
  reg [     63:0] w2_data;

  always @(posedge clk or negedge rst_n) begin : p_word_in
    integer k;

    if (!rst_n) begin
      w1_valid   <= 1'b0;
      w1_mask    <= {LANES{1'b0}};
      w1_bank    <= 1'b0;
      w1_last    <= 1'b0;
      w1_int     <= 1'b0;
      w1_restart <= 1'b0;
      w1_chip_e  <= {LANES{1'b0}};
      w1_chip_p  <= {LANES{1'b0}};
      w1_chip_l  <= {LANES{1'b0}};
      w2_valid   <= 1'b0;
      w2_mask    <= {LANES{1'b0}};
      w2_bank    <= 1'b0;
      w2_last    <= 1'b0;
      w2_int     <= 1'b0;
      w2_restart <= 1'b0;
      w2_chip_e  <= {LANES{1'b0}};
      w2_chip_p  <= {LANES{1'b0}};
      w2_chip_l  <= {LANES{1'b0}};
      w2_data    <= 64'd0;
      for (k = 0; k < LANES; k = k + 1) begin
        w1_carr[k] <= 4'd0;
        w2_carr[k] <= 4'd0;
      end
    end else begin
      w1_valid   <= lane_tok_valid & ~lane_clear;
      w2_valid   <= w1_valid & ~lane_clear;
      w1_mask    <= lane_tok_mask;
      w1_bank    <= lane_tok_bank;
      w1_last    <= lane_tok_last;
      w1_int     <= lane_tok_int;
      w1_restart <= lane_tok_restart;
      w1_chip_e  <= pos3_chip_e;
      w1_chip_p  <= pos3_chip_p;
      w1_chip_l  <= pos3_chip_l;
      for (k = 0; k < LANES; k = k + 1) begin
        w1_carr[k] <= pos3_carr[k];
      end
      w2_mask    <= w1_mask;
      w2_bank    <= w1_bank;
      w2_last    <= w1_last;
      w2_int     <= w1_int;
      w2_restart <= w1_restart;
      w2_chip_e  <= w1_chip_e;
      w2_chip_p  <= w1_chip_p;
      w2_chip_l  <= w1_chip_l;
      w2_data    <= lane_rd_data;
      for (k = 0; k < LANES; k = k + 1) begin
        w2_carr[k] <= w1_carr[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word stage 3: carrier mixing
  // ---------------------------------------------------------------------------
  wire signed [MIX_W-1:0] w2_mix_i[0:LANES-1];
  wire signed [MIX_W-1:0] w2_mix_q[0:LANES-1];

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_mix
      wire                    sign_i;
      wire                    mag_i;
      wire                    sign_q;
      wire                    mag_q;
      wire        [      1:0] quarter;
      wire        [      1:0] row;
      reg                     sign_a;
      reg                     mag_a;
      reg                     sign_b;
      reg                     mag_b;
      wire signed [MIX_W-1:0] mix_i;
      wire signed [MIX_W-1:0] mix_q;

      assign sign_i  = w2_data[4*g+3];
      assign mag_i   = w2_data[4*g+2];
      assign sign_q  = w2_data[4*g+1];
      assign mag_q   = w2_data[4*g];
      assign quarter = w2_carr[g][3:2];
      assign row     = w2_carr[g][1:0];

      // Sample times (-j)^quarter
      always @(*) begin
        case (quarter)
          2'd0: begin
            sign_a = sign_i;
            mag_a  = mag_i;
            sign_b = sign_q;
            mag_b  = mag_q;
          end
          2'd1: begin
            sign_a = sign_q;
            mag_a  = mag_q;
            sign_b = ~sign_i;
            mag_b  = mag_i;
          end
          2'd2: begin
            sign_a = ~sign_i;
            mag_a  = mag_i;
            sign_b = ~sign_q;
            mag_b  = mag_q;
          end
          default: begin
            sign_a = ~sign_q;
            mag_a  = mag_q;
            sign_b = sign_i;
            mag_b  = mag_i;
          end
        endcase
      end

      // mi = a cos + b sin, mq = b cos - a sin
      assign mix_i = signed_mag(
          sign_a, cos_mag(mag_a, row)
      ) + signed_mag(
          sign_b, sin_mag(mag_b, row)
      );
      assign mix_q = signed_mag(
          sign_b, cos_mag(mag_b, row)
      ) + signed_mag(
          ~sign_a, sin_mag(mag_a, row)
      );
      assign w2_mix_i[g] = w2_mask[g] ? mix_i : {MIX_W{1'b0}};
      assign w2_mix_q[g] = w2_mask[g] ? mix_q : {MIX_W{1'b0}};
    end
  endgenerate

  reg                    w3_valid;
  reg                    w3_bank;
  reg                    w3_last;
  reg                    w3_int;
  reg                    w3_restart;
  reg        [LANES-1:0] w3_chip_e;
  reg        [LANES-1:0] w3_chip_p;
  reg        [LANES-1:0] w3_chip_l;
  reg signed [MIX_W-1:0] w3_mix_i   [0:LANES-1];
  reg signed [MIX_W-1:0] w3_mix_q   [0:LANES-1];

  always @(posedge clk or negedge rst_n) begin : p_mix
    integer k;

    if (!rst_n) begin
      w3_valid   <= 1'b0;
      w3_bank    <= 1'b0;
      w3_last    <= 1'b0;
      w3_int     <= 1'b0;
      w3_restart <= 1'b0;
      w3_chip_e  <= {LANES{1'b0}};
      w3_chip_p  <= {LANES{1'b0}};
      w3_chip_l  <= {LANES{1'b0}};
      for (k = 0; k < LANES; k = k + 1) begin
        w3_mix_i[k] <= {MIX_W{1'b0}};
        w3_mix_q[k] <= {MIX_W{1'b0}};
      end
    end else begin
      w3_valid   <= w2_valid & ~lane_clear;
      w3_bank    <= w2_bank;
      w3_last    <= w2_last;
      w3_int     <= w2_int;
      w3_restart <= w2_restart;
      w3_chip_e  <= w2_chip_e;
      w3_chip_p  <= w2_chip_p;
      w3_chip_l  <= w2_chip_l;
      for (k = 0; k < LANES; k = k + 1) begin
        w3_mix_i[k] <= w2_mix_i[k];
        w3_mix_q[k] <= w2_mix_q[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word stage 4: chip products and first tree levels
  // ---------------------------------------------------------------------------
  // Accumulator order IE, QE, IP, QP, IL, QL. A term is negated as its
  // ones' complement, and the missing ones are added as a count per chip.
  wire signed [MIX_W-1:0] w3_term [0:ACCS-1] [0:LANES-1];
  wire        [      4:0] w3_count[     0:2];

  assign w3_count[0] = chip_count(w3_chip_e);
  assign w3_count[1] = chip_count(w3_chip_p);
  assign w3_count[2] = chip_count(w3_chip_l);
  wire signed [SUM2_W-1:0] w3_quarter[0:ACCS-1][0:QUARTERS-1];

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_term
      assign w3_term[0][g] = w3_mix_i[g] ^ {MIX_W{w3_chip_e[g]}};
      assign w3_term[1][g] = w3_mix_q[g] ^ {MIX_W{w3_chip_e[g]}};
      assign w3_term[2][g] = w3_mix_i[g] ^ {MIX_W{w3_chip_p[g]}};
      assign w3_term[3][g] = w3_mix_q[g] ^ {MIX_W{w3_chip_p[g]}};
      assign w3_term[4][g] = w3_mix_i[g] ^ {MIX_W{w3_chip_l[g]}};
      assign w3_term[5][g] = w3_mix_q[g] ^ {MIX_W{w3_chip_l[g]}};
    end
  endgenerate

  genvar a;
  genvar q;

  generate
    for (a = 0; a < ACCS; a = a + 1) begin : g_tree_lo
      for (q = 0; q < QUARTERS; q = q + 1) begin : g_quarter
        wire signed [SUM1_W-1:0] pair_lo;
        wire signed [SUM1_W-1:0] pair_hi;

        assign pair_lo = {w3_term[a][4*q][MIX_W-1], w3_term[a][4*q]} +
            {w3_term[a][4*q+1][MIX_W-1], w3_term[a][4*q+1]};
        assign pair_hi = {w3_term[a][4*q+2][MIX_W-1], w3_term[a][4*q+2]} +
            {w3_term[a][4*q+3][MIX_W-1], w3_term[a][4*q+3]};
        assign w3_quarter[a][q] = {pair_lo[SUM1_W-1], pair_lo} + {pair_hi[SUM1_W-1], pair_hi};
      end
    end
  endgenerate

  reg                     w4_valid;
  reg                     w4_bank;
  reg                     w4_last;
  reg                     w4_int;
  reg                     w4_restart;
  reg signed [SUM2_W-1:0] w4_quarter [0:ACCS-1] [0:QUARTERS-1];
  reg        [       4:0] w4_count   [     0:2];

  always @(posedge clk or negedge rst_n) begin : p_quarter
    integer k;
    integer m;

    if (!rst_n) begin
      w4_valid   <= 1'b0;
      w4_bank    <= 1'b0;
      w4_last    <= 1'b0;
      w4_int     <= 1'b0;
      w4_restart <= 1'b0;
      for (m = 0; m < ACCS; m = m + 1) begin
        for (k = 0; k < QUARTERS; k = k + 1) begin
          w4_quarter[m][k] <= {SUM2_W{1'b0}};
        end
      end
      for (k = 0; k < 3; k = k + 1) begin
        w4_count[k] <= 5'd0;
      end
    end else begin
      w4_valid   <= w3_valid & ~lane_clear;
      w4_bank    <= w3_bank;
      w4_last    <= w3_last;
      w4_int     <= w3_int;
      w4_restart <= w3_restart;
      for (m = 0; m < ACCS; m = m + 1) begin
        for (k = 0; k < QUARTERS; k = k + 1) begin
          w4_quarter[m][k] <= w3_quarter[m][k];
        end
      end
      for (k = 0; k < 3; k = k + 1) begin
        w4_count[k] <= w3_count[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word stage 5: last tree levels
  // ---------------------------------------------------------------------------
  wire signed [SUM_W-1:0] w4_sum[0:ACCS-1];

  generate
    for (a = 0; a < ACCS; a = a + 1) begin : g_tree_hi
      wire signed [SUM3_W-1:0] half_lo;
      wire signed [SUM3_W-1:0] half_hi;

      assign half_lo = {w4_quarter[a][0][SUM2_W-1], w4_quarter[a][0]} +
          {w4_quarter[a][1][SUM2_W-1], w4_quarter[a][1]};
      assign half_hi = {w4_quarter[a][2][SUM2_W-1], w4_quarter[a][2]} +
          {w4_quarter[a][3][SUM2_W-1], w4_quarter[a][3]};
      assign w4_sum[a] = {half_lo[SUM3_W-1], half_lo} + {half_hi[SUM3_W-1], half_hi} +
          {{(SUM_W - 5) {1'b0}}, w4_count[a/2]};
    end
  endgenerate

  reg                    w5_valid;
  reg                    w5_bank;
  reg                    w5_last;
  reg                    w5_int;
  reg                    w5_restart;
  reg signed [SUM_W-1:0] w5_sum     [0:ACCS-1];

  always @(posedge clk or negedge rst_n) begin : p_sum
    integer m;

    if (!rst_n) begin
      w5_valid   <= 1'b0;
      w5_bank    <= 1'b0;
      w5_last    <= 1'b0;
      w5_int     <= 1'b0;
      w5_restart <= 1'b0;
      for (m = 0; m < ACCS; m = m + 1) begin
        w5_sum[m] <= {SUM_W{1'b0}};
      end
    end else begin
      w5_valid   <= w4_valid & ~lane_clear;
      w5_bank    <= w4_bank;
      w5_last    <= w4_last;
      w5_int     <= w4_int;
      w5_restart <= w4_restart;
      for (m = 0; m < ACCS; m = m + 1) begin
        w5_sum[m] <= w4_sum[m];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulator banks
  // ---------------------------------------------------------------------------
  // Slots alternate between the banks, so one bank can be written back while
  // the next slot runs on the other.
  reg signed  [ACC_W-1:0] acc_bank0[0:ACCS-1];
  reg signed  [ACC_W-1:0] acc_bank1[0:ACCS-1];

  wire signed [ACC_W-1:0] acc_now  [0:ACCS-1];
  wire signed [ACC_W-1:0] acc_new  [0:ACCS-1];

  generate
    for (a = 0; a < ACCS; a = a + 1) begin : g_acc
      assign acc_now[a] = w5_bank ? acc_bank1[a] : acc_bank0[a];
      assign acc_new[a] = acc_sat_add(acc_now[a], w5_sum[a]);
      assign lane_int_data[ACC_W*a+:ACC_W] = acc_new[a];
      assign lane_acc_rd_data[ACC_W*a+:ACC_W] = lane_acc_rd_bank ? acc_bank1[a] : acc_bank0[a];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin : p_acc
    integer m;

    if (!rst_n) begin
      for (m = 0; m < ACCS; m = m + 1) begin
        acc_bank0[m] <= {ACC_W{1'b0}};
        acc_bank1[m] <= {ACC_W{1'b0}};
      end
    end else begin
      for (m = 0; m < ACCS; m = m + 1) begin
        if (lane_acc_load && !lane_acc_load_bank) begin
          acc_bank0[m] <= lane_acc_load_data[ACC_W*m+:ACC_W];
        end else if (w5_valid && !w5_bank) begin
          acc_bank0[m] <= w5_restart ? {ACC_W{1'b0}} : acc_new[m];
        end
        if (lane_acc_load && lane_acc_load_bank) begin
          acc_bank1[m] <= lane_acc_load_data[ACC_W*m+:ACC_W];
        end else if (w5_valid && w5_bank) begin
          acc_bank1[m] <= w5_restart ? {ACC_W{1'b0}} : acc_new[m];
        end
      end
    end
  end

  assign lane_int_valid  = w5_valid & w5_int;
  assign lane_last_valid = w5_valid & w5_last;
  assign lane_last_bank  = w5_bank;

endmodule
