// =============================================================================
// ga_trk_corr_queue_sva.sv : queue register handshake checks
// =============================================================================

module ga_trk_corr_queue_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         q_clear,
    input logic         q_int_load,
    input logic         q_cmd_push,
    input logic [  2:0] q_cmd_type,
    input logic [  1:0] q_cmd_op,
    input logic         q_snap_push,
    input logic         q_set_req,
    input logic         q_set_load,
    input logic         q_free,
    input logic         loop_q_ready,
    input logic         corr_q_valid,
    input logic [  2:0] corr_q_type,
    input logic [  5:0] corr_q_chan,
    input logic         corr_q_cfg,
    input logic [ 31:0] corr_q_epoch,
    input logic [169:0] corr_q_data
);

  localparam logic [2:0] Q_INT = 3'd0;
  localparam logic [2:0] Q_SET_DONE = 3'd5;
  localparam int QD_OP = 0;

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
  // Handshake
  // ---------------------------------------------------------------------------
  a_q_held :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_q_valid && !loop_q_ready && !q_clear |=> corr_q_valid || $past(
      q_clear
  ));

  a_q_stable :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_q_valid && !loop_q_ready && !q_clear |=>
      $stable(
      corr_q_type
  ) && $stable(
      corr_q_chan
  ) && $stable(
      corr_q_cfg
  ) && $stable(
      corr_q_epoch
  ) && $stable(
      corr_q_data
  ));

  a_q_type_known :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_q_valid |-> corr_q_type <= Q_SET_DONE);

  a_q_cfg_int_only :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_q_valid && corr_q_cfg |-> corr_q_type == Q_INT);

  // ---------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------
  // An entry is loaded only into a free register, and one at a time.
  a_load_one :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      $onehot0({q_int_load, q_cmd_push, q_snap_push, q_set_load}));

  a_int_queue_free :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      q_int_load && !q_clear |-> !corr_q_valid);

  a_push_free :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      q_cmd_push || q_snap_push || q_set_load |-> q_free);

  a_set_load_req :
  assert property (@(posedge clk) disable iff (!sva_rst_n) q_set_load |-> q_set_req);

  a_load_valid :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      (q_int_load || q_cmd_push || q_snap_push || q_set_load) && !q_clear |=> corr_q_valid);

  // A command entry carries the command's OP in its data.
  a_cmd_entry :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      q_cmd_push && !q_clear |=>
      corr_q_type == $past(
      q_cmd_type
  ) && corr_q_data[QD_OP+:2] == $past(
      q_cmd_op
  ));

endmodule

bind ga_trk_corr_queue ga_trk_corr_queue_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .q_clear     (q_clear),
    .q_int_load  (q_int_load),
    .q_cmd_push  (q_cmd_push),
    .q_cmd_type  (q_cmd_type),
    .q_cmd_op    (q_cmd_op),
    .q_snap_push (q_snap_push),
    .q_set_req   (q_set_req),
    .q_set_load  (q_set_load),
    .q_free      (q_free),
    .loop_q_ready(loop_q_ready),
    .corr_q_valid(corr_q_valid),
    .corr_q_type (corr_q_type),
    .corr_q_chan (corr_q_chan),
    .corr_q_cfg  (corr_q_cfg),
    .corr_q_epoch(corr_q_epoch),
    .corr_q_data (corr_q_data)
);
