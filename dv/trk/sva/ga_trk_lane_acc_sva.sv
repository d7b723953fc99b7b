// =============================================================================
// ga_trk_lane_acc_sva.sv : accumulator saturation, restart and row writes
// =============================================================================

module ga_trk_lane_acc_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         acc_valid,
    input logic         acc_restart,
    input logic [ 65:0] acc_sum,
    input logic [  5:0] acc_carry,
    input logic [143:0] acc_now,
    input logic [143:0] acc_new,
    input logic [  2:0] acc_wr_rows,
    input logic [ 63:0] acc_wr_data,
    input logic [143:0] acc_q
);

  localparam int ACCS = 6;
  localparam longint ACC_MAX = 64'sd8388607;
  localparam longint ACC_MIN = -64'sd8388608;

  // ---------------------------------------------------------------------------
  // Reference sum
  // ---------------------------------------------------------------------------
  function automatic logic [23:0] sat_sum(input logic [23:0] now, input logic [10:0] value,
                                          input logic carry);
    longint total;
    total = longint'($signed(now)) + longint'($signed(value)) + longint'(carry);
    if (total > ACC_MAX) total = ACC_MAX;
    if (total < ACC_MIN) total = ACC_MIN;
    return 24'(total);
  endfunction

  for (genvar a = 0; a < ACCS; a++) begin : g_acc
    a_acc_saturate :
    assert property (@(posedge clk) disable iff (!rst_n)
        acc_new[24*a+:24] == sat_sum(acc_now[24*a+:24], acc_sum[11*a+:11], acc_carry[a]));
  end

  // ---------------------------------------------------------------------------
  // Accumulator writes
  // ---------------------------------------------------------------------------
  // Rows 2 to 4 hold bits 15:0, 79:16 and 143:80. A row write wins over a
  // sum, a restart leaves zero and every other bit holds.
  logic [143:0] row_sel;
  logic [143:0] row_data;
  logic [143:0] sum_next;

  assign row_sel  = {{64{acc_wr_rows[2]}}, {64{acc_wr_rows[1]}}, {16{acc_wr_rows[0]}}};
  assign row_data = {acc_wr_data, acc_wr_data, acc_wr_data[63:48]};
  assign sum_next = acc_restart ? 144'd0 : acc_new;

  logic [143:0] sva_acc;
  logic         sva_started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_acc     <= '0;
      sva_started <= 1'b0;
    end else begin
      sva_acc     <= (row_sel & row_data) | (~row_sel & (acc_valid ? sum_next : acc_q));
      sva_started <= 1'b1;
    end
  end

  // Rows are loaded before a slot's first word and after the previous
  // slot has drained, and the accumulators merge the two on that basis.
  a_rows_alone :
  assert property (@(posedge clk) disable iff (!rst_n) acc_wr_rows != 3'd0 |-> !acc_valid);

  a_acc_next :
  assert property (@(posedge clk) disable iff (!rst_n) sva_started |-> acc_q == sva_acc);

  a_now_acc :
  assert property (@(posedge clk) disable iff (!rst_n) acc_now == acc_q);

  c_saturate :
  cover property (@(posedge clk) disable iff (!rst_n)
      acc_valid && (acc_new[23:0] == 24'h7fffff || acc_new[23:0] == 24'h800000));

endmodule

bind ga_trk_lane_acc ga_trk_lane_acc_sva u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .acc_valid  (acc_valid),
    .acc_restart(acc_restart),
    .acc_sum    (acc_sum),
    .acc_carry  (acc_carry),
    .acc_now    (acc_rd_data),
    .acc_new    (acc_new),
    .acc_wr_rows(acc_wr_rows),
    .acc_wr_data(acc_wr_data),
    .acc_q      (acc_q)
);
