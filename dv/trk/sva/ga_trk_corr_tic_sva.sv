// =============================================================================
// ga_trk_corr_tic_sva.sv : block sequence and TIC checks
// =============================================================================

module ga_trk_corr_tic_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        tic_clear,
    input logic        buf_blk_valid,
    input logic        tic_busy,
    input logic        tic_idle,
    input logic        tic_seek,
    input logic        tic_set_req,
    input logic        tic_set_load,
    input logic        tic_slots_done,
    input logic        tic_hit,
    input logic        regs_tic_arm,
    input logic [47:0] regs_tic,
    input logic [47:0] tic_value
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
  // Block sequence
  // ---------------------------------------------------------------------------
  a_handover_idle :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      buf_blk_valid |-> tic_idle && !tic_busy);

  a_idle_not_busy :
  assert property (@(posedge clk) disable iff (!sva_rst_n) tic_idle |-> !tic_busy);

  a_seek_once :
  assert property (@(posedge clk) disable iff (!sva_rst_n) tic_seek |=> !tic_seek);

  a_seek_busy :
  assert property (@(posedge clk) disable iff (!sva_rst_n) tic_seek |-> tic_busy);

  a_set_hit :
  assert property (@(posedge clk) disable iff (!sva_rst_n) tic_set_req |-> tic_hit);

  a_set_held :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      tic_set_req && !tic_set_load && !tic_clear |=> tic_set_req);

  // ---------------------------------------------------------------------------
  // TIC
  // ---------------------------------------------------------------------------
  a_arm_value :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      regs_tic_arm && !tic_clear |=> tic_value == $past(
      regs_tic
  ));

endmodule

bind ga_trk_corr_tic ga_trk_corr_tic_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .tic_clear     (tic_clear),
    .buf_blk_valid (buf_blk_valid),
    .tic_busy      (tic_busy),
    .tic_idle      (tic_idle),
    .tic_seek      (tic_seek),
    .tic_set_req   (tic_set_req),
    .tic_set_load  (tic_set_load),
    .tic_slots_done(tic_slots_done),
    .tic_hit       (tic_hit),
    .regs_tic_arm  (regs_tic_arm),
    .regs_tic      (regs_tic),
    .tic_value     (tic_value)
);
