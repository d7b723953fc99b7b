// =============================================================================
// ga_trk_lane_mix.v : carrier mixing of 16 samples
// =============================================================================

module ga_trk_lane_mix (
    input  wire [63:0] mix_data,
    input  wire [63:0] mix_index,
    input  wire [15:0] mix_mask,
    output wire [95:0] mix_i,
    output wire [95:0] mix_q,
    output wire [15:0] mix_neg_i,
    output wire [15:0] mix_neg_q
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer LANES = GA_TRK_LANES;
  localparam integer MIX_W = 6;

  // Brackets are returned offset by 2^(MIX_W-1), so that the lane sums add
  // unsigned terms, and a masked lane gives the offset alone.
  localparam [MIX_W-1:0] MIX_ZERO = 6'd32;

  // ---------------------------------------------------------------------------
  // Carrier table
  // ---------------------------------------------------------------------------
  // Index q x 4 + r of the 16-entry table is the quarter turn q applied to
  // the sample and row r of the first quadrant, cos 7, 6, 5, 3 and sin 0,
  // 3, 5, 6. After the turn, mi = a cos + b sin = sa (|a| cos + sa sb |b|
  // sin), so the table below gives the bracket from |a|, |b|, the row and
  // whether the signs differ, and the sign of a negates it. mq = b cos -
  // a sin is formed the same way with a and b swapped.

  // Bracket plus the offset, keyed {|c| is 3, |s| is 3, row, signs differ}
  function automatic [MIX_W-1:0] row_value;
    input [4:0] key;
    begin
      case (key)
        5'b00000: row_value = 6'd39;
        5'b00001: row_value = 6'd39;
        5'b00010: row_value = 6'd41;
        5'b00011: row_value = 6'd35;
        5'b00100: row_value = 6'd42;
        5'b00101: row_value = 6'd32;
        5'b00110: row_value = 6'd41;
        5'b00111: row_value = 6'd29;
        5'b01000: row_value = 6'd39;
        5'b01001: row_value = 6'd39;
        5'b01010: row_value = 6'd47;
        5'b01011: row_value = 6'd29;
        5'b01100: row_value = 6'd52;
        5'b01101: row_value = 6'd22;
        5'b01110: row_value = 6'd53;
        5'b01111: row_value = 6'd17;
        5'b10000: row_value = 6'd53;
        5'b10001: row_value = 6'd53;
        5'b10010: row_value = 6'd53;
        5'b10011: row_value = 6'd47;
        5'b10100: row_value = 6'd52;
        5'b10101: row_value = 6'd42;
        5'b10110: row_value = 6'd47;
        5'b10111: row_value = 6'd35;
        5'b11000: row_value = 6'd53;
        5'b11001: row_value = 6'd53;
        5'b11010: row_value = 6'd59;
        5'b11011: row_value = 6'd41;
        5'b11100: row_value = 6'd62;
        5'b11101: row_value = 6'd32;
        5'b11110: row_value = 6'd59;
        5'b11111: row_value = 6'd23;
        default:  row_value = MIX_ZERO;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // The bracket goes out with its sign and is negated in the sums, next to
  // the pair adders. A masked lane sends the offset and a positive sign.
  genvar g;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wire             sign_i;
      wire             mag_i;
      wire             sign_q;
      wire             mag_q;
      wire [      1:0] quarter;
      wire [      1:0] row;
      reg              sign_a;
      reg              mag_a;
      reg              sign_b;
      reg              mag_b;
      wire [MIX_W-1:0] value_i;
      wire [MIX_W-1:0] value_q;

      assign sign_i  = mix_data[4*g+3];
      assign mag_i   = mix_data[4*g+2];
      assign sign_q  = mix_data[4*g+1];
      assign mag_q   = mix_data[4*g];
      assign quarter = mix_index[4*g+3:4*g+2];
      assign row     = mix_index[4*g+1:4*g];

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

      assign value_i = row_value({mag_a, mag_b, row, sign_a ^ sign_b});
      assign value_q = row_value({mag_b, mag_a, row, ~(sign_a ^ sign_b)});

      assign mix_i[MIX_W*g+:MIX_W] = mix_mask[g] ? value_i : MIX_ZERO;
      assign mix_q[MIX_W*g+:MIX_W] = mix_mask[g] ? value_q : MIX_ZERO;
      assign mix_neg_i[g] = mix_mask[g] & sign_a;
      assign mix_neg_q[g] = mix_mask[g] & sign_b;
    end
  endgenerate

endmodule
