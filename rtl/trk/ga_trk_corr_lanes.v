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
    input  wire         lane_tok_bank,
    input  wire         lane_tok_last,
    input  wire         lane_tok_int,
    input  wire         lane_tok_restart,
    input  wire [ 63:0] lane_rd_data,
    // accumulator banks
    input  wire [  2:0] lane_acc_wr_rows,
    input  wire         lane_acc_wr_bank,
    input  wire [ 63:0] lane_acc_wr_data,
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
  localparam integer OFS_W = 16;
  localparam integer BASE_W = 18;
  localparam integer LOW_W = 11;
  localparam integer HIGH_W = BASE_W - LOW_W;
  localparam integer MIX_W = 7;
  localparam integer SUM_W = MIX_W + 4;
  localparam integer ACC_W = GA_TRK_ACC_W;
  localparam integer ACCS = 6;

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
  // Lane offsets k x W and k x C
  // ---------------------------------------------------------------------------
  // One network of odd multiples serves both words, the code word in the
  // load cycle and the carrier word in the cycle after. Both are in place
  // before the first word of the slot reaches them.
  reg              load_carr;
  reg  [OFS_W-1:0] code_ofs  [0:LANES-1];
  reg  [OFS_W-1:0] carr_ofs  [0:LANES-1];

  wire [OFS_W-1:0] mul_in;
  wire [OFS_W-1:0] mul_odd   [      0:7];
  wire [OFS_W-1:0] mul_lane  [0:LANES-1];

  assign mul_in = load_carr ? lane_carr_hi : lane_code_hi;
  assign mul_odd[0] = mul_in;
  assign mul_odd[1] = mul_in + (mul_in << 1);
  assign mul_odd[2] = mul_in + (mul_in << 2);
  assign mul_odd[3] = (mul_in << 3) - mul_in;
  assign mul_odd[4] = (mul_in << 3) + mul_in;
  assign mul_odd[5] = (mul_in << 3) + mul_odd[1];
  assign mul_odd[6] = (mul_in << 3) + mul_odd[2];
  assign mul_odd[7] = (mul_in << 4) - mul_in;

  genvar g;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_mul
      if (g == 0) begin : g_zero
        assign mul_lane[g] = {OFS_W{1'b0}};
      end else if (g % 8 == 0) begin : g_by8
        assign mul_lane[g] = mul_in << 3;
      end else if (g % 4 == 0) begin : g_by4
        assign mul_lane[g] = mul_odd[g/8] << 2;
      end else if (g % 2 == 0) begin : g_by2
        assign mul_lane[g] = mul_odd[g/4] << 1;
      end else begin : g_odd
        assign mul_lane[g] = mul_odd[g/2];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin : p_ofs
    integer k;

    if (!rst_n) begin
      load_carr <= 1'b0;
      for (k = 0; k < LANES; k = k + 1) begin
        code_ofs[k] <= {OFS_W{1'b0}};
        carr_ofs[k] <= {OFS_W{1'b0}};
      end
    end else begin
      load_carr <= lane_slot_load;
      for (k = 0; k < LANES; k = k + 1) begin
        if (lane_slot_load) begin
          code_ofs[k] <= mul_lane[k];
        end
        if (load_carr) begin
          carr_ofs[k] <= mul_lane[k];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Position stages
  // ---------------------------------------------------------------------------
  // The base is F + d + 2^16, so that the early, prompt and late offsets of
  // lane k are bits 17:16 of base + h, base and base - h plus k x W, and
  // index the chips -1 to 2 of the window as 0 to 3.
  reg  [      15:0] pos1_frac;
  reg  [BASE_W-1:0] pos1_base;
  reg  [      15:0] pos1_phase;
  reg  [ LANES-1:0] pos2_hit;
  reg  [BASE_W-1:0] pos2_base;
  reg  [      15:0] pos2_phase;

  wire [ LANES-1:0] pos1_hit;

  // Lane k reaches the next chip if F + k x W >= 2^16.
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_hit
      // Only the carry is used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [16:0] sum;
      /* verilator lint_on UNUSEDSIGNAL */

      assign sum = {1'b0, pos1_frac} + {1'b0, code_ofs[g]};
      assign pos1_hit[g] = sum[16];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos1_frac  <= 16'd0;
      pos1_base  <= {BASE_W{1'b0}};
      pos1_phase <= 16'd0;
      pos2_hit   <= {LANES{1'b0}};
      pos2_base  <= {BASE_W{1'b0}};
      pos2_phase <= 16'd0;
    end else if (lane_adv) begin
      pos1_frac  <= lane_frac_hi;
      pos1_base  <= {2'b00, lane_frac_hi} + lane_dither_ofs;
      pos1_phase <= lane_phase_hi + CARR_HALF_BIN;
      pos2_hit   <= pos1_hit;
      pos2_base  <= pos1_base;
      pos2_phase <= pos1_phase;
    end
  end

  assign lane_hit = pos2_hit;

  // ---------------------------------------------------------------------------
  // Word stage 1: read in flight
  // ---------------------------------------------------------------------------
  reg               w1_valid;
  reg  [ LANES-1:0] w1_mask;
  reg               w1_bank;
  reg               w1_last;
  reg               w1_int;
  reg               w1_restart;
  reg  [BASE_W-1:0] w1_base;
  reg  [      15:0] w1_phase;
  reg  [       3:0] w1_window;

  // ---------------------------------------------------------------------------
  // Word stage 2: samples registered
  // ---------------------------------------------------------------------------
  reg               w2_valid;
  reg  [ LANES-1:0] w2_mask;
  reg               w2_bank;
  reg               w2_last;
  reg               w2_int;
  reg               w2_restart;
  reg  [ LOW_W-1:0] w2_low;
  reg  [HIGH_W-1:0] w2_high_e;
  reg  [HIGH_W-1:0] w2_high_p;
  reg  [HIGH_W-1:0] w2_high_l;
  reg  [      15:0] w2_phase;
  reg  [       3:0] w2_window;
  reg  [      63:0] w2_data;

  wire [HIGH_W-1:0] w1_high;

  // h = SPACING x 2048 leaves the low 11 bits of the base alone.
  assign w1_high = w1_base[BASE_W-1:LOW_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid   <= 1'b0;
      w1_mask    <= {LANES{1'b0}};
      w1_bank    <= 1'b0;
      w1_last    <= 1'b0;
      w1_int     <= 1'b0;
      w1_restart <= 1'b0;
      w1_base    <= {BASE_W{1'b0}};
      w1_phase   <= 16'd0;
      w1_window  <= 4'd0;
      w2_valid   <= 1'b0;
      w2_mask    <= {LANES{1'b0}};
      w2_bank    <= 1'b0;
      w2_last    <= 1'b0;
      w2_int     <= 1'b0;
      w2_restart <= 1'b0;
      w2_low     <= {LOW_W{1'b0}};
      w2_high_e  <= {HIGH_W{1'b0}};
      w2_high_p  <= {HIGH_W{1'b0}};
      w2_high_l  <= {HIGH_W{1'b0}};
      w2_phase   <= 16'd0;
      w2_window  <= 4'd0;
      w2_data    <= 64'd0;
    end else begin
      w1_valid   <= lane_tok_valid & ~lane_clear;
      w2_valid   <= w1_valid & ~lane_clear;
      w1_mask    <= lane_tok_mask;
      w1_bank    <= lane_tok_bank;
      w1_last    <= lane_tok_last;
      w1_int     <= lane_tok_int;
      w1_restart <= lane_tok_restart;
      w1_base    <= pos2_base;
      w1_phase   <= pos2_phase;
      w1_window  <= lane_window;
      w2_mask    <= w1_mask;
      w2_bank    <= w1_bank;
      w2_last    <= w1_last;
      w2_int     <= w1_int;
      w2_restart <= w1_restart;
      w2_low     <= w1_base[LOW_W-1:0];
      w2_high_e  <= w1_high + {2'b00, lane_spacing};
      w2_high_p  <= w1_high;
      w2_high_l  <= w1_high - {2'b00, lane_spacing};
      w2_phase   <= w1_phase;
      w2_window  <= w1_window;
      w2_data    <= lane_rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Word stage 3: lane chips and carrier mixing
  // ---------------------------------------------------------------------------
  wire signed [MIX_W-1:0] w2_mix_i  [0:LANES-1];
  wire signed [MIX_W-1:0] w2_mix_q  [0:LANES-1];
  wire        [LANES-1:0] w2_chip_e;
  wire        [LANES-1:0] w2_chip_p;
  wire        [LANES-1:0] w2_chip_l;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wire        [      11:0] low;
      // Only the top bits of these sums are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire        [HIGH_W-1:0] high_e;
      wire        [HIGH_W-1:0] high_p;
      wire        [HIGH_W-1:0] high_l;
      wire        [      15:0] carr;
      /* verilator lint_on UNUSEDSIGNAL */
      wire                     sign_i;
      wire                     mag_i;
      wire                     sign_q;
      wire                     mag_q;
      wire        [       1:0] quarter;
      wire        [       1:0] row;
      reg                      sign_a;
      reg                      mag_a;
      reg                      sign_b;
      reg                      mag_b;
      wire signed [ MIX_W-1:0] mix_i;
      wire signed [ MIX_W-1:0] mix_q;

      // Shared carry out of the low bits, then the three chip indices
      assign low          = {1'b0, w2_low} + {1'b0, code_ofs[g][LOW_W-1:0]};
      assign high_e       = w2_high_e + {2'b00, code_ofs[g][OFS_W-1:LOW_W]} + {6'd0, low[LOW_W]};
      assign high_p       = w2_high_p + {2'b00, code_ofs[g][OFS_W-1:LOW_W]} + {6'd0, low[LOW_W]};
      assign high_l       = w2_high_l + {2'b00, code_ofs[g][OFS_W-1:LOW_W]} + {6'd0, low[LOW_W]};
      assign w2_chip_e[g] = w2_window[high_e[HIGH_W-1:HIGH_W-2]];
      assign w2_chip_p[g] = w2_window[high_p[HIGH_W-1:HIGH_W-2]];
      assign w2_chip_l[g] = w2_window[high_l[HIGH_W-1:HIGH_W-2]];

      assign carr         = w2_phase + carr_ofs[g];
      assign sign_i       = w2_data[4*g+3];
      assign mag_i        = w2_data[4*g+2];
      assign sign_q       = w2_data[4*g+1];
      assign mag_q        = w2_data[4*g];
      assign quarter      = carr[15:14];
      assign row          = carr[13:12];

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
  // Word stage 4: chip products and lane sums
  // ---------------------------------------------------------------------------
  // Accumulator order IE, QE, IP, QP, IL, QL. A term is negated as its
  // ones' complement plus one, and each sum is a single carry-save tree.
  function automatic signed [SUM_W-1:0] lane_sum;
    input [MIX_W*LANES-1:0] mix;
    input [LANES-1:0] chip;
    integer i;
    reg signed [SUM_W-1:0] total;
    reg [MIX_W-1:0] term;
    begin
      total = {SUM_W{1'b0}};
      for (i = 0; i < LANES; i = i + 1) begin
        term = mix[MIX_W*i+:MIX_W] ^ {MIX_W{chip[i]}};
        total = total + {{(SUM_W - MIX_W) {term[MIX_W-1]}}, term} + {{(SUM_W - 1) {1'b0}}, chip[i]};
      end
      lane_sum = total;
    end
  endfunction

  wire        [MIX_W*LANES-1:0] w3_mix_i_all;
  wire        [MIX_W*LANES-1:0] w3_mix_q_all;
  wire signed [      SUM_W-1:0] w3_sum       [0:ACCS-1];

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_flat
      assign w3_mix_i_all[MIX_W*g+:MIX_W] = w3_mix_i[g];
      assign w3_mix_q_all[MIX_W*g+:MIX_W] = w3_mix_q[g];
    end
  endgenerate

  assign w3_sum[0] = lane_sum(w3_mix_i_all, w3_chip_e);
  assign w3_sum[1] = lane_sum(w3_mix_q_all, w3_chip_e);
  assign w3_sum[2] = lane_sum(w3_mix_i_all, w3_chip_p);
  assign w3_sum[3] = lane_sum(w3_mix_q_all, w3_chip_p);
  assign w3_sum[4] = lane_sum(w3_mix_i_all, w3_chip_l);
  assign w3_sum[5] = lane_sum(w3_mix_q_all, w3_chip_l);

  reg                    w4_valid;
  reg                    w4_bank;
  reg                    w4_last;
  reg                    w4_int;
  reg                    w4_restart;
  reg signed [SUM_W-1:0] w4_sum     [0:ACCS-1];

  always @(posedge clk or negedge rst_n) begin : p_sum
    integer m;

    if (!rst_n) begin
      w4_valid   <= 1'b0;
      w4_bank    <= 1'b0;
      w4_last    <= 1'b0;
      w4_int     <= 1'b0;
      w4_restart <= 1'b0;
      for (m = 0; m < ACCS; m = m + 1) begin
        w4_sum[m] <= {SUM_W{1'b0}};
      end
    end else begin
      w4_valid   <= w3_valid & ~lane_clear;
      w4_bank    <= w3_bank;
      w4_last    <= w3_last;
      w4_int     <= w3_int;
      w4_restart <= w3_restart;
      for (m = 0; m < ACCS; m = m + 1) begin
        w4_sum[m] <= w3_sum[m];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulator banks
  // ---------------------------------------------------------------------------
  // Slots alternate between the banks, so one bank can be written back while
  // the next slot runs on the other. The next slot's sums are loaded into
  // the free bank straight from its state rows 2 to 4 (bits 63:48, 63:0 and
  // 63:0 of the rows hold bits 15:0, 79:16 and 143:80 of the sums).
  reg         [ACCS*ACC_W-1:0] acc_bank0;
  reg         [ACCS*ACC_W-1:0] acc_bank1;

  wire        [ACCS*ACC_W-1:0] acc_next;
  wire signed [     ACC_W-1:0] acc_now   [0:ACCS-1];
  wire signed [     ACC_W-1:0] acc_new   [0:ACCS-1];

  genvar a;

  generate
    for (a = 0; a < ACCS; a = a + 1) begin : g_acc
      assign acc_now[a] = w4_bank ? acc_bank1[ACC_W*a+:ACC_W] : acc_bank0[ACC_W*a+:ACC_W];
      assign acc_new[a] = acc_sat_add(acc_now[a], w4_sum[a]);
      assign acc_next[ACC_W*a+:ACC_W] = w4_restart ? {ACC_W{1'b0}} : acc_new[a];
      assign lane_int_data[ACC_W*a+:ACC_W] = acc_new[a];
    end
  endgenerate

  assign lane_acc_rd_data = lane_acc_rd_bank ? acc_bank1 : acc_bank0;

  // Each row is written as a whole, and a START writes zero to all three.
  wire [ACCS*ACC_W-1:0] acc_row_data;
  wire [ACCS*ACC_W-1:0] acc_row_sel;

  assign acc_row_data = {lane_acc_wr_data, lane_acc_wr_data, lane_acc_wr_data[63:48]};
  assign acc_row_sel = {
    {64{lane_acc_wr_rows[2]}}, {64{lane_acc_wr_rows[1]}}, {16{lane_acc_wr_rows[0]}}
  };

  generate
    for (a = 0; a < ACCS * ACC_W; a = a + 1) begin : g_bank
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_bank0[a] <= 1'b0;
          acc_bank1[a] <= 1'b0;
        end else begin
          if (acc_row_sel[a] && !lane_acc_wr_bank) begin
            acc_bank0[a] <= acc_row_data[a];
          end else if (w4_valid && !w4_bank) begin
            acc_bank0[a] <= acc_next[a];
          end
          if (acc_row_sel[a] && lane_acc_wr_bank) begin
            acc_bank1[a] <= acc_row_data[a];
          end else if (w4_valid && w4_bank) begin
            acc_bank1[a] <= acc_next[a];
          end
        end
      end
    end
  endgenerate

  assign lane_int_valid  = w4_valid & w4_int;
  assign lane_last_valid = w4_valid & w4_last;
  assign lane_last_bank  = w4_bank;

endmodule
