// =============================================================================
// ga_trk_lane_acc.v : six saturating accumulators
// =============================================================================

module ga_trk_lane_acc (
    input  wire         clk,
    input  wire         rst_n,
    // word stage 4
    input  wire         acc_valid,
    input  wire         acc_restart,
    input  wire [ 65:0] acc_sum,
    input  wire [  5:0] acc_carry,
    output wire [143:0] acc_new,
    // state rows
    input  wire [  2:0] acc_wr_rows,
    input  wire [ 63:0] acc_wr_data,
    output wire [143:0] acc_rd_data
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam integer ACC_W = GA_TRK_ACC_W;
  localparam integer SUM_W = 11;
  localparam integer ACCS = 6;
  localparam integer ROW_W = 64;
  localparam integer ROW0_W = 16;
  localparam integer ALL_W = ACCS * ACC_W;

  localparam [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // Ripple sum with saturation. A word sum arrives as a value and a carry
  // in, so that a negated sum is completed here. The sum only overflows
  // when the accumulator and the value have the same sign and the result's
  // sign differs.
  function automatic [ACC_W-1:0] acc_sat_add;
    input [ACC_W-1:0] acc;
    input [SUM_W-1:0] sum;
    input carry_in;
    integer i;
    reg carry;
    reg bit_b;
    reg [ACC_W-1:0] total;
    begin
      carry = carry_in;
      for (i = 0; i < ACC_W; i = i + 1) begin
        bit_b = (i < SUM_W) ? sum[i] : sum[SUM_W-1];
        total[i] = acc[i] ^ bit_b ^ carry;
        carry = (acc[i] & bit_b) | (carry & (acc[i] ^ bit_b));
      end
      if ((acc[ACC_W-1] == sum[SUM_W-1]) && (total[ACC_W-1] != acc[ACC_W-1])) begin
        acc_sat_add = acc[ACC_W-1] ? ACC_MIN : ACC_MAX;
      end else begin
        acc_sat_add = total;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Saturating sums
  // ---------------------------------------------------------------------------
  wire [ALL_W-1:0] acc_q;
  wire [ALL_W-1:0] acc_sat;

  genvar g;

  generate
    for (g = 0; g < ACCS; g = g + 1) begin : g_sat
      assign acc_sat[ACC_W*g+:ACC_W] = acc_sat_add(
          acc_q[ACC_W*g+:ACC_W], acc_sum[SUM_W*g+:SUM_W], acc_carry[g]
      );
    end
  endgenerate

  assign acc_new = acc_sat;

  assign acc_rd_data = acc_q;

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  // A slot's sums are loaded straight from its state rows 2 to 4 (bits
  // 63:48, 63:0 and 63:0 of the rows hold bits 15:0, 79:16 and 143:80 of
  // the sums) and read back from here when the slot writes back. Each row
  // is written as a whole, a START writes zero to all three, and a restart
  // writes zero in place of the sum.
  //
  // Rows are loaded before a slot's first word and after the previous slot
  // has drained, so a row write never meets a word in stage 4. The row data
  // and the sums are each gated once and merged by OR, and the group enables
  // pick the bits that load.
  wire             take_sum;
  wire [ROW_W-1:0] row_data;
  wire [ALL_W-1:0] row_all;
  wire [ALL_W-1:0] sum_all;

  assign take_sum = acc_valid && !acc_restart;
  assign row_data = acc_wr_data & {ROW_W{|acc_wr_rows}};
  assign row_all  = {row_data, row_data, row_data[ROW_W-1-:ROW0_W]};

  assign sum_all  = acc_sat & {ALL_W{take_sum}};

  // Row groups
  reg [ROW0_W-1:0] group0_q;
  reg [ ROW_W-1:0] group1_q;
  reg [ ROW_W-1:0] group2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group0_q <= {ROW0_W{1'b0}};
    end else if (acc_wr_rows[0] || acc_valid) begin
      group0_q <= row_all[0+:ROW0_W] | sum_all[0+:ROW0_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group1_q <= {ROW_W{1'b0}};
    end else if (acc_wr_rows[1] || acc_valid) begin
      group1_q <= row_all[ROW0_W+:ROW_W] | sum_all[ROW0_W+:ROW_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group2_q <= {ROW_W{1'b0}};
    end else if (acc_wr_rows[2] || acc_valid) begin
      group2_q <= row_all[ROW0_W+ROW_W+:ROW_W] | sum_all[ROW0_W+ROW_W+:ROW_W];
    end
  end

  assign acc_q = {group2_q, group1_q, group0_q};

endmodule
