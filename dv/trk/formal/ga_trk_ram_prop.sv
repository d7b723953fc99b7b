// =============================================================================
// ga_trk_ram_prop.sv : one user of each RAM port in a cycle
// =============================================================================

module ga_trk_ram_prop (
    input wire       clk,
    input wire       rst_n,
    // block buffer
    input wire       buf_ram_we,
    input wire       corr_rd_req,
    input wire       buf_rd_gnt,
    // channel state
    input wire       slot_read,
    input wire       slot_write,
    input wire       snap_read,
    input wire       snap_write,
    // control rows
    input wire       corr_ctl_req,
    input wire [7:0] corr_ctl_addr,
    input wire       loop_ctl_gnt,
    input wire       eng_ctl_req,
    input wire       eng_ctl_we,
    input wire       loop_ctl_ram_en,
    input wire       loop_ctl_ram_we,
    input wire [7:0] loop_ctl_ram_addr,
    // loop state
    input wire       path_ram_en,
    input wire       coef_gnt,
    input wire       coef_clear,
    // reports and measurements
    input wire       regs_read,
    input wire       regs_push,
    input wire       regs_meas
);

  wire       buf_read = corr_rd_req && buf_rd_gnt;
  wire       ctl_read = corr_ctl_req && loop_ctl_gnt;
  wire       ctl_eng = eng_ctl_req && !loop_ctl_gnt;
  wire [3:0] state_users = {slot_read, slot_write, snap_read, snap_write};
  wire [2:0] loop_users = {path_ram_en, coef_gnt, coef_clear};
  wire [2:0] rpt_users = {regs_read, regs_push, regs_meas};

  // ---------------------------------------------------------------------------
  // Block buffer
  // ---------------------------------------------------------------------------
  a_buf_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(buf_ram_we && buf_read));

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  a_state_one_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_users & (state_users - 1'b1)) == 4'd0);

  // ---------------------------------------------------------------------------
  // Control rows
  // ---------------------------------------------------------------------------
  // The correlator's read wins the port, and the engine's access waits.
  a_ctl_read_owns :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctl_read || (loop_ctl_ram_en && !loop_ctl_ram_we && (loop_ctl_ram_addr == corr_ctl_addr)));

  a_ctl_write_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      !loop_ctl_ram_we || (ctl_eng && eng_ctl_we && loop_ctl_ram_en));

  // ---------------------------------------------------------------------------
  // Loop state
  // ---------------------------------------------------------------------------
  a_loop_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) (loop_users & (loop_users - 1'b1)) == 3'd0);

  // ---------------------------------------------------------------------------
  // Reports and measurements
  // ---------------------------------------------------------------------------
  a_rpt_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) (rpt_users & (rpt_users - 1'b1)) == 3'd0);

endmodule

bind ga_trk ga_trk_ram_prop u_ram_prop (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .buf_ram_we       (buf_ram_we),
    .corr_rd_req      (corr_rd_req),
    .buf_rd_gnt       (buf_rd_gnt),
    .slot_read        (u_corr.u_slot.ram_read),
    .slot_write       (u_corr.u_slot.ram_write),
    .snap_read        (u_corr.u_slot.snap_rd),
    .snap_write       (u_corr.u_slot.slot_snap_wr),
    .corr_ctl_req     (corr_ctl_req),
    .corr_ctl_addr    (corr_ctl_addr),
    .loop_ctl_gnt     (loop_ctl_gnt),
    .eng_ctl_req      (u_loop.u_ctl.eng_ctl_req),
    .eng_ctl_we       (u_loop.u_ctl.eng_ctl_we),
    .loop_ctl_ram_en  (loop_ctl_ram_en),
    .loop_ctl_ram_we  (loop_ctl_ram_we),
    .loop_ctl_ram_addr(loop_ctl_ram_addr),
    .path_ram_en      (u_loop.path_ram_en),
    .coef_gnt         (loop_cf_gnt),
    .coef_clear       (u_loop.u_coef.clear_q),
    .regs_read        (u_regs.regs_rd_s2),
    .regs_push        (u_regs.regs_push),
    .regs_meas        (u_regs.regs_out_meas)
);
