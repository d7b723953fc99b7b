// =============================================================================
// ga_trk_corr_snap_sva.sv : snapshot capture and step checks
// =============================================================================

module ga_trk_corr_snap_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       snap_clear,
    input logic       snap_go,
    input logic       snap_on,
    input logic       take_f0,
    input logic       take_f3,
    input logic       taken,
    input logic       second,
    input logic       snap_stall,
    input logic       snap_wr,
    input logic       snap_loaded,
    input logic       stepping,
    input logic [3:0] left,
    input logic       snap_ready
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
  // Capture
  // ---------------------------------------------------------------------------
  // Stage 0 passes the TIC word before stage 3, and the phases are written
  // once per slot, in two cycles with the front held.
  a_take_on :
  assert property (@(posedge clk) disable iff (!sva_rst_n) take_f0 || take_f3 |-> snap_on);

  a_take_once :
  assert property (@(posedge clk) disable iff (!sva_rst_n) take_f0 |-> !taken);

  a_f3_after_f0 :
  assert property (@(posedge clk) disable iff (!sva_rst_n) take_f3 |-> taken && !second);

  a_write_pair :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      take_f0 && !snap_go && !snap_clear |=> second);

  a_stall_write :
  assert property (@(posedge clk) disable iff (!sva_rst_n) snap_stall == snap_wr);

  a_loaded_taken :
  assert property (@(posedge clk) disable iff (!sva_rst_n) snap_loaded |-> taken);

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  a_steps_down :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      stepping && left != 4'd0 && !snap_loaded && !snap_go && !snap_clear |=> left < $past(
      left
  ));

  a_ready_held :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      snap_ready && !snap_loaded && !snap_go && !snap_clear |=> snap_ready);

endmodule

bind ga_trk_corr_snap ga_trk_corr_snap_sva u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .snap_clear (snap_clear),
    .snap_go    (snap_go),
    .snap_on    (snap_on),
    .take_f0    (take_f0),
    .take_f3    (take_f3),
    .taken      (taken),
    .second     (second),
    .snap_stall (snap_stall),
    .snap_wr    (snap_wr),
    .snap_loaded(snap_loaded),
    .stepping   (stepping),
    .left       (left),
    .snap_ready (snap_ready)
);
