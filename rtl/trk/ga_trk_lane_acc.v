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
    output wire [143:0] acc_now,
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
  // Accumulators
  // ---------------------------------------------------------------------------
  // A slot's sums are loaded straight from its state rows 2 to 4 (bits
  // 63:48, 63:0 and 63:0 of the rows hold bits 15:0, 79:16 and 143:80 of
  // the sums) and read back from here when the slot writes back.
  reg [ACCS*ACC_W-1:0] acc_q;

  genvar a;

  generate
    for (a = 0; a < ACCS; a = a + 1) begin : g_acc
      assign acc_new[ACC_W*a+:ACC_W] = acc_sat_add(
          acc_q[ACC_W*a+:ACC_W], acc_sum[SUM_W*a+:SUM_W], acc_carry[a]
      );
    end
  endgenerate

  assign acc_now     = acc_q;
  assign acc_rd_data = acc_q;

  // Each row is written as a whole, and a START writes zero to all three.
  wire [ACCS*ACC_W-1:0] acc_row_data;
  wire [ACCS*ACC_W-1:0] acc_row_sel;

  assign acc_row_data = {acc_wr_data, acc_wr_data, acc_wr_data[63:48]};
  assign acc_row_sel  = {{64{acc_wr_rows[2]}}, {64{acc_wr_rows[1]}}, {16{acc_wr_rows[0]}}};

  // Each bit takes its row, its sum or itself, as an AND-OR of decoded
  // enables. A row write wins over a sum, and a restart leaves the sum out,
  // which writes zero.
  wire [ACCS*ACC_W-1:0] keep_sum;
  wire [ACCS*ACC_W-1:0] take_sum;
  wire [ACCS*ACC_W-1:0] hold;

  assign keep_sum = {(ACCS * ACC_W) {!acc_restart}};
  assign take_sum = ~acc_row_sel & {(ACCS * ACC_W) {acc_valid}};
  assign hold     = ~acc_row_sel & ~take_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= {(ACCS * ACC_W) {1'b0}};
    end else begin
      acc_q <= (acc_row_sel & acc_row_data) | (take_sum & keep_sum & acc_new) | (hold & acc_q);
    end
  end

endmodule
