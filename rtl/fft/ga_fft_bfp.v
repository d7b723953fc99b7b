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

  // Flag i is set when M >= 2^(LOW_EXP + i), which is bits(M) > LOW_EXP + i.
  // A rule's shift min(cap, max(0, bits(M) - base)) is then the number of
  // set flags from base - LOW_EXP up, at most cap of them.
  localparam integer LOW_EXP = 10;
  localparam integer FLAG_W = GA_PT_W - LOW_EXP;

  localparam integer PLAIN_FIRST = 3;
  localparam integer P10_FIRST = 2;
  localparam integer CODE_FIRST = 0;
  localparam integer PLAIN_CAP = 2;
  localparam integer P10_CAP = 3;
  localparam integer CODE_CAP = 6;

  // |v| >= 2^e for each flag. A negative v has ~v = |v| - 1, so its
  // magnitude also reaches 2^e when the bits of ~v below e are all ones.
  function [FLAG_W-1:0] comp_flags;
    input [GA_PT_W-1:0] value;
    reg [GA_PT_W-1:0] mag_m1;
    reg upper;
    reg lower_ones;
    integer i;
    begin
      mag_m1 = value ^ {GA_PT_W{value[GA_PT_W-1]}};
      for (i = 0; i < FLAG_W; i = i + 1) begin
        upper         = |(mag_m1 >> (LOW_EXP + i));
        lower_ones    = &(mag_m1 | ({GA_PT_W{1'b1}} << (LOW_EXP + i)));
        comp_flags[i] = upper | (value[GA_PT_W-1] & lower_ones);
      end
    end
  endfunction

  // Set flags among first to first + cap - 1. A set flag implies every
  // lower flag, so the highest one gives the count.
  function [GA_SHIFT_W-1:0] rule_shift;
    input [FLAG_W-1:0] flags;
    input integer first;
    input integer cap;
    integer i;
    begin
      rule_shift = {GA_SHIFT_W{1'b0}};
      for (i = 0; i < cap; i = i + 1) begin
        if (flags[first+i]) begin
          rule_shift = i[GA_SHIFT_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Maximum of the written components
  // ---------------------------------------------------------------------------
  reg [FLAG_W-1:0] bf_acc;
  reg [FLAG_W-1:0] bf_flags;

  wire [FLAG_W-1:0] bf_wr_flags = comp_flags(
      bf_wr_data[63:48]
  ) | comp_flags(
      bf_wr_data[47:32]
  ) | comp_flags(
      bf_wr_data[31:16]
  ) | comp_flags(
      bf_wr_data[15:0]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_acc   <= {FLAG_W{1'b0}};
      bf_flags <= {FLAG_W{1'b0}};
    end else if (bf_clear) begin
      bf_acc   <= {FLAG_W{1'b0}};
      bf_flags <= {FLAG_W{1'b0}};
    end else if (bf_pass_end) begin
      bf_acc   <= {FLAG_W{1'b0}};
      bf_flags <= bf_acc;
    end else if (bf_wr) begin
      bf_acc <= bf_acc | bf_wr_flags;
    end
  end

  // ---------------------------------------------------------------------------
  // Shift of the pass
  // ---------------------------------------------------------------------------
  reg [GA_SHIFT_W-1:0] bf_shift_next;
  reg [GA_SHIFT_W-1:0] bf_shift_r;

  always @(*) begin
    case (bf_rule)
      RULE_PLAIN: bf_shift_next = rule_shift(bf_flags, PLAIN_FIRST, PLAIN_CAP);
      RULE_P10:   bf_shift_next = rule_shift(bf_flags, P10_FIRST, P10_CAP);
      RULE_CODE:  bf_shift_next = rule_shift(bf_flags, CODE_FIRST, CODE_CAP);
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
