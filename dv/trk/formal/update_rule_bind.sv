// =============================================================================
// update_rule_bind.sv : update rule checks on every channel in simulation
// =============================================================================

module update_rule_sva #(
    parameter integer CHANNELS = 48
) (
    input wire        clk,
    input wire        rst_n,
    input wire        regs_enable,
    input wire        corr_q_valid,
    input wire        loop_q_ready,
    input wire [ 2:0] corr_q_type,
    input wire [ 5:0] corr_q_chan,
    input wire        loop_busy,
    input wire        corr_ctl_req,
    input wire [ 7:0] corr_ctl_addr,
    input wire        loop_ctl_gnt,
    input wire        loop_ctl_ram_en,
    input wire        loop_ctl_ram_we,
    input wire [ 7:0] loop_ctl_ram_addr,
    input wire        loop_out_valid,
    input wire        regs_out_ready,
    input wire [ 1:0] loop_out_type,
    input wire [63:0] loop_out_data,
    input wire [ 5:0] regs_cmd_chan,
    input wire        cmd_start,
    input wire        eng_idle
);

  genvar chan;
  generate
    for (chan = 0; chan < CHANNELS; chan = chan + 1) begin : g_chan
      update_rule_prop u_prop (
          .clk              (clk),
          .rst_n            (rst_n),
          .track_chan       (chan[5:0]),
          .regs_enable      (regs_enable),
          .corr_q_valid     (corr_q_valid),
          .loop_q_ready     (loop_q_ready),
          .corr_q_type      (corr_q_type),
          .corr_q_chan      (corr_q_chan),
          .loop_busy        (loop_busy),
          .corr_ctl_req     (corr_ctl_req),
          .corr_ctl_addr    (corr_ctl_addr),
          .loop_ctl_gnt     (loop_ctl_gnt),
          .loop_ctl_ram_en  (loop_ctl_ram_en),
          .loop_ctl_ram_we  (loop_ctl_ram_we),
          .loop_ctl_ram_addr(loop_ctl_ram_addr),
          .loop_out_valid   (loop_out_valid),
          .regs_out_ready   (regs_out_ready),
          .loop_out_type    (loop_out_type),
          .loop_out_data    (loop_out_data),
          .regs_cmd_chan    (regs_cmd_chan),
          .cmd_start        (cmd_start),
          .eng_idle         (eng_idle)
      );
    end
  endgenerate

endmodule

bind ga_trk_loop update_rule_sva #(
    .CHANNELS(CHANNELS)
) u_update_rule (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_enable      (regs_enable),
    .corr_q_valid     (corr_q_valid),
    .loop_q_ready     (loop_q_ready),
    .corr_q_type      (corr_q_type),
    .corr_q_chan      (corr_q_chan),
    .loop_busy        (loop_busy),
    .corr_ctl_req     (corr_ctl_req),
    .corr_ctl_addr    (corr_ctl_addr),
    .loop_ctl_gnt     (loop_ctl_gnt),
    .loop_ctl_ram_en  (loop_ctl_ram_en),
    .loop_ctl_ram_we  (loop_ctl_ram_we),
    .loop_ctl_ram_addr(loop_ctl_ram_addr),
    .loop_out_valid   (loop_out_valid),
    .regs_out_ready   (regs_out_ready),
    .loop_out_type    (loop_out_type),
    .loop_out_data    (loop_out_data),
    .regs_cmd_chan    (regs_cmd_chan),
    .cmd_start        (cmd_start),
    .eng_idle         (eng_idle)
);
