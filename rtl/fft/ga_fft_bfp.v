// =============================================================================
// ga_fft_bfp.v : block floating point maximum and shift choice
// =============================================================================

module ga_fft_bfp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        bf_clear,
    input  wire        bf_wr,
    input  wire [63:0] bf_wr_data,
    input  wire        bf_pass_end,
    input  wire [ 1:0] bf_rule,
    output wire [ 2:0] bf_shift
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Shift rules
  // ---------------------------------------------------------------------------
  localparam [1:0] RULE_NONE = 2'd0;
  localparam [1:0] RULE_PLAIN = 2'd1;
  localparam [1:0] RULE_P10 = 2'd2;
  localparam [1:0] RULE_CODE = 2'd3;

  localparam integer BITS_W = 5;
  localparam [BITS_W-1:0] PLAIN_BASE = 5'd13;
  localparam [BITS_W-1:0] P10_BASE = 5'd12;
  localparam [BITS_W-1:0] CODE_BASE = 5'd10;
  localparam [BITS_W-1:0] PLAIN_MAX = 5'd2;
  localparam [BITS_W-1:0] P10_MAX = 5'd3;
  localparam [BITS_W-1:0] CODE_MAX = 5'd6;

  // |v| of a 16-bit component, 32768 included
  function [GA_PT_W-1:0] comp_abs;
    input [GA_PT_W-1:0] value;
    begin
      comp_abs = value[GA_PT_W-1] ? -value : value;
    end
  endfunction

  // bits(m)
  function [BITS_W-1:0] bit_count;
    input [GA_PT_W-1:0] value;
    integer i;
    begin
      bit_count = {BITS_W{1'b0}};
      for (i = 0; i < GA_PT_W; i = i + 1) begin
        if (value[i]) begin
          bit_count = i[BITS_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // min(cap, max(0, bits - base))
  function [GA_SHIFT_W-1:0] clamp_shift;
    input [BITS_W-1:0] bits;
    input [BITS_W-1:0] base;
    input [BITS_W-1:0] cap;
    reg [BITS_W-1:0] over;
    begin
      over = bits - base;
      clamp_shift = (bits <= base) ? {GA_SHIFT_W{1'b0}}
                  : (over >= cap) ? cap[GA_SHIFT_W-1:0] : over[GA_SHIFT_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Maximum of the written components
  // ---------------------------------------------------------------------------
  // An OR of the magnitudes has the same bit count as their maximum.
  reg  [GA_PT_W-1:0] bf_or;
  reg  [ BITS_W-1:0] bf_bits;

  wire [GA_PT_W-1:0] bf_mag3 = comp_abs(bf_wr_data[63:48]);
  wire [GA_PT_W-1:0] bf_mag2 = comp_abs(bf_wr_data[47:32]);
  wire [GA_PT_W-1:0] bf_mag1 = comp_abs(bf_wr_data[31:16]);
  wire [GA_PT_W-1:0] bf_mag0 = comp_abs(bf_wr_data[15:0]);
  wire [GA_PT_W-1:0] bf_wr_mag = bf_mag3 | bf_mag2 | bf_mag1 | bf_mag0;
  wire [ BITS_W-1:0] bf_bits_next = bit_count(bf_or);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_or   <= {GA_PT_W{1'b0}};
      bf_bits <= {BITS_W{1'b0}};
    end else if (bf_clear) begin
      bf_or   <= {GA_PT_W{1'b0}};
      bf_bits <= {BITS_W{1'b0}};
    end else if (bf_pass_end) begin
      bf_or   <= {GA_PT_W{1'b0}};
      bf_bits <= bf_bits_next;
    end else if (bf_wr) begin
      bf_or <= bf_or | bf_wr_mag;
    end
  end

  // ---------------------------------------------------------------------------
  // Shift of the pass
  // ---------------------------------------------------------------------------
  reg [GA_SHIFT_W-1:0] bf_shift_next;
  reg [GA_SHIFT_W-1:0] bf_shift_r;

  always @(*) begin
    case (bf_rule)
      RULE_PLAIN: bf_shift_next = clamp_shift(bf_bits, PLAIN_BASE, PLAIN_MAX);
      RULE_P10:   bf_shift_next = clamp_shift(bf_bits, P10_BASE, P10_MAX);
      RULE_CODE:  bf_shift_next = clamp_shift(bf_bits, CODE_BASE, CODE_MAX);
      RULE_NONE:  bf_shift_next = {GA_SHIFT_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_shift_r <= {GA_SHIFT_W{1'b0}};
    end else begin
      bf_shift_r <= bf_shift_next;
    end
  end

  assign bf_shift = bf_shift_r;

endmodule
