// =============================================================================
// report_flow_bind.sv : report flow checks in simulation
// =============================================================================

bind ga_trk report_flow_prop #(
    .CHANNELS  (CHANNELS),
    .FIFO_DEPTH(GA_TRK_FIFO_DEPTH)
) u_report_flow (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .regs_enable   (regs_enable),
    .buf_ovr       (buf_ovr),
    .corr_q_valid  (corr_q_valid),
    .loop_q_ready  (loop_q_ready),
    .corr_q_type   (corr_q_type),
    .corr_q_chan   (corr_q_chan),
    .corr_q_epoch  (corr_q_epoch),
    .loop_live     (loop_live),
    .loop_busy     (loop_busy),
    .eng_idle      (u_loop.u_seq.eng_idle),
    .loop_out_valid(loop_out_valid),
    .regs_out_ready(regs_out_ready),
    .loop_out_type (loop_out_type),
    .loop_out_data (loop_out_data),
    .paddr         (paddr),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pwdata        (pwdata),
    .prdata        (prdata),
    .pready        (pready),
    .regs_ram_en   (regs_ram_en),
    .regs_ram_we   (regs_ram_we),
    .regs_ram_addr (regs_ram_addr),
    .regs_ram_wdata(regs_ram_wdata)
);
