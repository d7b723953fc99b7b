// =============================================================================
// ga_trk_loop_seq_equiv.sv : miter of the loop sequencer against a mutated copy
// =============================================================================

`define GA_SAME(name) (gold.name == gate.name)

module ga_trk_loop_seq_equiv (
    input wire         clk,
    input wire         regs_enable,
    input wire         buf_ovr,
    input wire         seq_go,
    input wire         corr_q_valid,
    input wire [  2:0] corr_q_type,
    input wire [  5:0] corr_q_chan,
    input wire         corr_q_cfg,
    input wire [ 31:0] corr_q_epoch,
    input wire [169:0] corr_q_data,
    input wire         regs_cmd_valid,
    input wire [  1:0] regs_cmd_op,
    input wire [  5:0] regs_cmd_chan,
    input wire         cmd_hold,
    input wire         regs_out_ready,
    input wire [  2:0] sel_state,
    input wire [  1:0] sel_reason,
    input wire         sel_outst,
    input wire         write_end,
    input wire         ctl1_got,
    input wire         path_wait,
    input wire         path_last,
    input wire         arith_done,
    input wire         lost,
    input wire         flip,
    input wire [ 15:0] int_ps,
    input wire [ 15:0] int_qs
);

  // Reset in the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // ---------------------------------------------------------------------------
  // Product and mutated copy
  // ---------------------------------------------------------------------------
  // The status lookup, queue, command and path inputs are free and shared.
  // A real environment answers both copies alike as long as their outputs
  // agree, which the assertion holds. Outputs are compared by name below.
  ga_trk_loop_seq gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_enable   (regs_enable),
      .buf_ovr       (buf_ovr),
      .seq_go        (seq_go),
      .corr_q_valid  (corr_q_valid),
      .corr_q_type   (corr_q_type),
      .corr_q_chan   (corr_q_chan),
      .corr_q_cfg    (corr_q_cfg),
      .corr_q_epoch  (corr_q_epoch),
      .corr_q_data   (corr_q_data),
      .regs_cmd_valid(regs_cmd_valid),
      .regs_cmd_op   (regs_cmd_op),
      .regs_cmd_chan (regs_cmd_chan),
      .cmd_hold      (cmd_hold),
      .regs_out_ready(regs_out_ready),
      .sel_state     (sel_state),
      .sel_reason    (sel_reason),
      .sel_outst     (sel_outst),
      .write_end     (write_end),
      .ctl1_got      (ctl1_got),
      .path_wait     (path_wait),
      .path_last     (path_last),
      .arith_done    (arith_done),
      .lost          (lost),
      .flip          (flip),
      .int_ps        (int_ps),
      .int_qs        (int_qs)
  );

  ga_trk_loop_seq_gate gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_enable   (regs_enable),
      .buf_ovr       (buf_ovr),
      .seq_go        (seq_go),
      .corr_q_valid  (corr_q_valid),
      .corr_q_type   (corr_q_type),
      .corr_q_chan   (corr_q_chan),
      .corr_q_cfg    (corr_q_cfg),
      .corr_q_epoch  (corr_q_epoch),
      .corr_q_data   (corr_q_data),
      .regs_cmd_valid(regs_cmd_valid),
      .regs_cmd_op   (regs_cmd_op),
      .regs_cmd_chan (regs_cmd_chan),
      .cmd_hold      (cmd_hold),
      .regs_out_ready(regs_out_ready),
      .sel_state     (sel_state),
      .sel_reason    (sel_reason),
      .sel_outst     (sel_outst),
      .write_end     (write_end),
      .ctl1_got      (ctl1_got),
      .path_wait     (path_wait),
      .path_last     (path_last),
      .arith_done    (arith_done),
      .lost          (lost),
      .flip          (flip),
      .int_ps        (int_ps),
      .int_qs        (int_qs)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire same_queue =
      `GA_SAME(loop_q_ready) && `GA_SAME(loop_cmd_ready) && `GA_SAME(loop_err_valid) &&
      `GA_SAME(loop_err_code) && `GA_SAME(loop_err_chan) && `GA_SAME(loop_busy);

  wire same_output =
      `GA_SAME(loop_out_valid) && `GA_SAME(loop_out_type) && `GA_SAME(loop_out_chan) &&
      `GA_SAME(loop_out_row) && `GA_SAME(loop_out_data);

  wire same_status =
      `GA_SAME(st_we) && `GA_SAME(st_chan) && `GA_SAME(st_state) && `GA_SAME(st_reason) &&
      `GA_SAME(st_outst) && `GA_SAME(sel_chan);

  wire same_engine =
      `GA_SAME(eng_idle) && `GA_SAME(eng_chan) && `GA_SAME(eng_cfg) && `GA_SAME(eng_step) &&
      `GA_SAME(micro_start) && `GA_SAME(micro_int) && `GA_SAME(int_take) &&
      `GA_SAME(int_ready) && `GA_SAME(space_read) && `GA_SAME(nx_track) &&
      `GA_SAME(cmd_start) && `GA_SAME(eng_kind) && `GA_SAME(eng_cmd) && `GA_SAME(int_hold);

  wire same_write =
      `GA_SAME(write_go) && `GA_SAME(write_run) && `GA_SAME(ctl_first) &&
      `GA_SAME(ctl_last) && `GA_SAME(ctl_skip);

  wire same_outputs = same_queue && same_output && same_status && same_engine && same_write;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Every register of the module, so that equal state is inductive
  wire same_state =
      `GA_SAME(eng_state_q) && `GA_SAME(eng_kind_q) && `GA_SAME(eng_entry_q) &&
      `GA_SAME(eng_cmd_q) && `GA_SAME(eng_chan_q) && `GA_SAME(eng_cfg_q) &&
      `GA_SAME(eng_step_q) && `GA_SAME(ovr_chan_q) && `GA_SAME(ovr_req_q) &&
      `GA_SAME(ovr_halt_q) && `GA_SAME(loop_busy_q) && `GA_SAME(nx_state_q) &&
      `GA_SAME(nx_reason_q) && `GA_SAME(nx_outst_q) && `GA_SAME(nx_prompt_q) &&
      `GA_SAME(int_epoch_q) && `GA_SAME(err_valid_q) && `GA_SAME(err_code_q) &&
      `GA_SAME(err_chan_q) && `GA_SAME(entry_popped_q);

  // ---------------------------------------------------------------------------
  // Proof
  // ---------------------------------------------------------------------------
  // Both copies start from one state, which reset then clears in part.
  always @(*) begin
    if (!rst_n) begin
      start_same : assume (same_state);
    end
  end

  always @(posedge clk) begin
    copies_agree : assert (same_outputs && same_state);
  end

endmodule

`undef GA_SAME
