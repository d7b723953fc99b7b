// =============================================================================
// ga_trk_corr_front_sva.sv : front stage and word issue checks
// =============================================================================

module ga_trk_corr_front_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        front_clear,
    input logic        front_row_load,
    input logic [ 2:0] front_row,
    input logic        front_words_load,
    input logic        front_frac_load,
    input logic        front_start_setup,
    input logic        front_start_step,
    input logic        front_go,
    input logic        front_empty,
    input logic        buf_rd_gnt,
    input logic        corr_rd_req,
    input logic [ 7:0] corr_rd_addr,
    input logic        front_tok_valid,
    input logic        front_tok_int,
    input logic        front_tok_restart,
    input logic        front_int_pend,
    input logic        front_q_busy,
    input logic        lane_int_valid,
    input logic        f3_valid,
    input logic        f3_pass,
    input logic [10:0] f3_chip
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
  // Loads
  // ---------------------------------------------------------------------------
  // The state is streamed in, set up and stepped only while no word of the
  // previous slot is in the stages.
  a_load_empty :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      front_row_load || front_words_load || front_frac_load || front_start_setup ||
      front_start_step || front_go |-> front_empty);

  // The last sum row may arrive with the start, as it goes to the lanes only.
  a_go_alone :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      front_go |-> !(front_row_load && front_row <= 3'd2) && !front_start_setup &&
      !front_start_step);

  a_go_fills :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      front_go && !front_clear |=> !front_empty);

  // ---------------------------------------------------------------------------
  // Word issue
  // ---------------------------------------------------------------------------
  a_rd_valid :
  assert property (@(posedge clk) disable iff (!sva_rst_n) corr_rd_req |-> f3_valid);

  a_rd_retry :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      corr_rd_req && !buf_rd_gnt && !front_clear |=>
      corr_rd_req && $stable(
      corr_rd_addr
  ) || front_clear);

  a_tok_granted :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      front_tok_valid |-> corr_rd_req && buf_rd_gnt);

  a_pass_valid :
  assert property (@(posedge clk) disable iff (!sva_rst_n) f3_pass |-> f3_valid);

  a_restart_int :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      front_tok_valid && front_tok_int |-> front_tok_restart);

  a_chip_range :
  assert property (@(posedge clk) disable iff (!sva_rst_n) f3_valid |-> f3_chip <= 11'd1024);

  // ---------------------------------------------------------------------------
  // Integrations in flight
  // ---------------------------------------------------------------------------
  a_int_single :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
      front_tok_valid && front_tok_int |-> !front_int_pend && !front_q_busy);

  a_int_expected :
  assert property (@(posedge clk) disable iff (!sva_rst_n) lane_int_valid |-> front_int_pend);

endmodule

bind ga_trk_corr_front ga_trk_corr_front_sva u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .front_clear      (front_clear),
    .front_row_load   (front_row_load),
    .front_row        (front_row),
    .front_words_load (front_words_load),
    .front_frac_load  (front_frac_load),
    .front_start_setup(front_start_setup),
    .front_start_step (front_start_step),
    .front_go         (front_go),
    .front_empty      (front_empty),
    .buf_rd_gnt       (buf_rd_gnt),
    .corr_rd_req      (corr_rd_req),
    .corr_rd_addr     (corr_rd_addr),
    .front_tok_valid  (front_tok_valid),
    .front_tok_int    (front_tok_int),
    .front_tok_restart(front_tok_restart),
    .front_int_pend   (front_int_pend),
    .front_q_busy     (front_q_busy),
    .lane_int_valid   (lane_int_valid),
    .f3_valid         (f3_valid),
    .f3_pass          (f3_pass),
    .f3_chip          (f3_chip)
);
