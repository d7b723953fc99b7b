// =============================================================================
// ga_trk_corr_code_sva.sv : C/A generator load and step checks
// =============================================================================

module ga_trk_corr_code_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       code_load,
    input logic       code_start,
    input logic       code_adv,
    input logic [1:0] code_step,
    input logic [9:0] code_g1,
    input logic [9:0] code_g2
);

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  logic sva_reset_seen = 1'b0;
  logic sva_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_reset_seen <= 1'b1;
    end
  end

  assign sva_rst_n = rst_n & sva_reset_seen;

  // ---------------------------------------------------------------------------
  // Loads and steps
  // ---------------------------------------------------------------------------
  a_load_alone :
  assert property (@(posedge clk) disable iff (!sva_rst_n) !(code_load && code_start));

  a_step_range :
  assert property (@(posedge clk) disable iff (!sva_rst_n) code_adv |-> code_step <= 2'd2);

  // G1 starts from all ones and never reaches zero.
  a_g1_nonzero :
  assert property (@(posedge clk) disable iff (!sva_rst_n) code_adv |-> code_g1 != 10'd0);

  a_hold :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      !code_load && !code_start && !code_adv |=> $stable(
      code_g1
  ) && $stable(
      code_g2
  ));

endmodule

bind ga_trk_corr_code ga_trk_corr_code_sva u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .code_load (code_load),
    .code_start(code_start),
    .code_adv  (code_adv),
    .code_step (code_step),
    .code_g1   (code_g1),
    .code_g2   (code_g2)
);
