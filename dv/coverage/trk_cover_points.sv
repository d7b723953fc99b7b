// =============================================================================
// trk_cover_points.sv : test plan cover points of ga_trk
// =============================================================================

module trk_cover_points #(
    parameter integer CHANNELS = 48
) (
    input logic                  clk,
    input logic                  rst_sync_n,
    input logic [          13:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic                  pready,
    input logic                  pslverr,
    input logic [          31:0] prdata,
    input logic                  regs_enable,
    input logic                  buf_ovr,
    input logic                  buf_halted,
    input logic                  buf_blk_valid,
    input logic                  regs_cmd_valid,
    input logic                  regs_cf_req,
    input logic                  regs_cf_we,
    input logic                  loop_cf_gnt,
    input logic                  corr_q_valid,
    input logic                  loop_q_ready,
    input logic [           2:0] corr_q_type,
    input logic                  corr_q_cfg,
    input logic                  loop_err_valid,
    input logic [           1:0] loop_err_code,
    input logic                  loop_out_valid,
    input logic                  regs_out_ready,
    input logic [           1:0] loop_out_type,
    input logic [          63:0] loop_out_data,
    input logic [CHANNELS-1:0]   loop_live,
    input logic [3*CHANNELS-1:0] ch_rest
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // APB events
  // ---------------------------------------------------------------------------
  // verilog_format: off
  wire       done       = psel && penable && pready;
  wire       cmd_write  = done && pwrite && paddr == GA_TRK_R_CMD;
  wire       cmd_refuse = cmd_write && pslverr;
  wire       coef_addr  = paddr >= GA_TRK_R_COEF && paddr < GA_TRK_R_COEF + 14'h080;
  wire       coef_wait  = psel && penable && pwrite && coef_addr && !pready;
  wire       seq_read   = done && !pwrite && paddr == GA_TRK_R_SEQ;

  // ---------------------------------------------------------------------------
  // Queue entries and reports
  // ---------------------------------------------------------------------------
  wire       entry      = corr_q_valid && loop_q_ready;
  wire       report     = loop_out_valid && regs_out_ready && loop_out_type == GA_TRK_O_REPORT;
  wire       change     = loop_out_data[GA_TRK_RPT_CHANGE];
  wire       prompt     = loop_out_data[GA_TRK_RPT_PROMPT];
  wire [2:0] state      = loop_out_data[GA_TRK_RPT_STATE+:GA_TRK_STATE_W];
  wire [1:0] reason     = loop_out_data[GA_TRK_RPT_REASON+:GA_TRK_REASON_W];
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Running channels
  // ---------------------------------------------------------------------------
  // The loop engine's status code is {1, state[1:0], outstanding} for a live
  // channel, so PULL_IN and TRACK are the live codes with bit 2 set. Bit 3
  // of each code is loop_live and bits 2:0 are held in rest_q.
  logic [CHANNELS-1:0] running;

  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      running[chan] = loop_live[chan] && ch_rest[3*chan+2];
    end
  end

  // The flop has no reset, because it must remember the cycle before a
  // reset. It starts clear, so the first cycle records nothing.
  bit was_running = 1'b0;

  always @(posedge clk) was_running <= rst_sync_n && |running;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  c_cmd_busy :
  cover property (@(posedge clk) rst_sync_n && cmd_refuse && regs_cmd_valid);
  c_cmd_disabled :
  cover property (@(posedge clk) rst_sync_n && cmd_refuse && !regs_cmd_valid &&
                  (!regs_enable || buf_halted));
  c_cmd_outstanding :
  cover property (@(posedge clk) rst_sync_n && loop_err_valid &&
                  loop_err_code == GA_TRK_ERR_OUTSTANDING);
  c_cmd_state :
  cover property (@(posedge clk) rst_sync_n && loop_err_valid &&
                  loop_err_code == GA_TRK_ERR_STATE);
  c_cmd_late :
  cover property (@(posedge clk) rst_sync_n && loop_err_valid &&
                  loop_err_code == GA_TRK_ERR_LATE);
  c_config_acts :
  cover property (@(posedge clk) rst_sync_n && entry && corr_q_type == GA_TRK_Q_INT && corr_q_cfg);
  c_stop_acts :
  cover property (@(posedge clk) rst_sync_n && entry && corr_q_type == GA_TRK_Q_STOP_DONE);

  // ---------------------------------------------------------------------------
  // Channel states
  // ---------------------------------------------------------------------------
  c_enter_pull_in :
  cover property (@(posedge clk) rst_sync_n && report && !prompt && state == GA_TRK_ST_PULL_IN);
  c_enter_track :
  cover property (@(posedge clk) rst_sync_n && report && change && state == GA_TRK_ST_TRACK);
  c_back_to_pull_in :
  cover property (@(posedge clk) rst_sync_n && report && prompt && change &&
                  state == GA_TRK_ST_PULL_IN);
  c_lost_weak :
  cover property (@(posedge clk) rst_sync_n && report && change && state == GA_TRK_ST_LOST &&
                  reason == GA_TRK_RS_WEAK);
  c_lost_late :
  cover property (@(posedge clk) rst_sync_n && report && state == GA_TRK_ST_LOST &&
                  reason == GA_TRK_RS_LATE);
  c_wait_late :
  cover property (@(posedge clk) rst_sync_n && report && state == GA_TRK_ST_IDLE &&
                  reason == GA_TRK_RS_LATE);
  c_lost_overrun :
  cover property (@(posedge clk) rst_sync_n && report && state == GA_TRK_ST_LOST &&
                  reason == GA_TRK_RS_OVERRUN);
  c_stop_idle :
  cover property (@(posedge clk) rst_sync_n && report && !prompt && state == GA_TRK_ST_IDLE &&
                  reason == GA_TRK_RS_NONE);

  // ---------------------------------------------------------------------------
  // Bank load, limits and meetings
  // ---------------------------------------------------------------------------
  c_overrun :
  cover property (@(posedge clk) rst_sync_n && buf_ovr && |loop_live);
  c_all_running_block :
  cover property (@(posedge clk) rst_sync_n && buf_blk_valid && &running);
  c_coef_write_running :
  cover property (@(posedge clk) rst_sync_n && regs_cf_req && regs_cf_we && loop_cf_gnt &&
                  |running);
  c_coef_write_waits :
  cover property (@(posedge clk) rst_sync_n && coef_wait);
  c_seq_read_odd :
  cover property (@(posedge clk) rst_sync_n && seq_read && prdata[0]);
  c_reset_running :
  cover property (@(posedge clk) !rst_sync_n && was_running);

endmodule

// -----------------------------------------------------------------------------
// Report FIFO and measurement reads, bound into ga_trk_regs
// -----------------------------------------------------------------------------
module trk_cover_points_store (
    input logic        clk,
    input logic        rst_n,
    input logic        regs_drop,
    input logic        regs_push,
    input logic        regs_pop,
    input logic        regs_rpt_drop_off,
    input logic        regs_set_empty,
    input logic        regs_rd_s3,
    input logic        regs_sel_meas,
    input logic        regs_meas_written,
    input logic [31:0] regs_seq_q
);

  c_fifo_drop :
  cover property (@(posedge clk) rst_n && regs_drop);
  c_push_meets_pop :
  cover property (@(posedge clk) rst_n && regs_push && regs_pop);
  c_report_disabled :
  cover property (@(posedge clk) rst_n && regs_rpt_drop_off);
  c_set_empty :
  cover property (@(posedge clk) rst_n && regs_set_empty);
  c_meas_read_seq_odd :
  cover property (@(posedge clk) rst_n && regs_rd_s3 && regs_sel_meas && regs_seq_q[0]);
  c_meas_read_unwritten :
  cover property (@(posedge clk) rst_n && regs_rd_s3 && regs_sel_meas && !regs_meas_written);

endmodule

// -----------------------------------------------------------------------------
// Epochs and integration lengths, bound into ga_trk_corr_front
// -----------------------------------------------------------------------------
module trk_cover_points_front (
    input logic        clk,
    input logic        rst_n,
    input logic        f3_fire,
    input logic        f3_event,
    input logic        f3_tok_int,
    input logic [ 2:0] f3_len,
    input logic [15:0] f3_hit,
    input logic [15:0] f3_allow
);

  // verilog_format: off
  wire        epoch = f3_fire && f3_event;
  wire        ends  = f3_fire && f3_tok_int;
  wire [15:0] lanes = f3_hit & f3_allow;
  // verilog_format: on

  c_epoch_lane_0 :
  cover property (@(posedge clk) rst_n && epoch && lanes[0]);
  c_epoch_lane_15 :
  cover property (@(posedge clk) rst_n && epoch && lanes == 16'h8000);
  c_len_1ms :
  cover property (@(posedge clk) rst_n && ends && f3_len == 3'd0);
  c_len_2ms :
  cover property (@(posedge clk) rst_n && ends && f3_len == 3'd1);
  c_len_4ms :
  cover property (@(posedge clk) rst_n && ends && f3_len == 3'd2);
  c_len_5ms :
  cover property (@(posedge clk) rst_n && ends && f3_len == 3'd3);
  c_len_10ms :
  cover property (@(posedge clk) rst_n && ends && f3_len == 3'd4);
  c_len_20ms :
  cover property (@(posedge clk) rst_n && ends && f3_len == 3'd5);

endmodule

// -----------------------------------------------------------------------------
// TIC snapshots, bound into ga_trk_corr
// -----------------------------------------------------------------------------
module trk_cover_points_corr (
    input logic         clk,
    input logic         rst_n,
    input logic         corr_q_valid,
    input logic         loop_q_ready,
    input logic [  2:0] corr_q_type,
    input logic [169:0] corr_q_data,
    input logic         tic_hit,
    input logic [ 10:0] tic_pos
);

  `include "ga_trk_defs.vh"

  wire snap = corr_q_valid && loop_q_ready && corr_q_type == GA_TRK_Q_SNAP && tic_hit;

  c_tic_lane_0 :
  cover property (@(posedge clk) rst_n && snap && tic_pos[3:0] == 4'd0);
  c_tic_lane_15 :
  cover property (@(posedge clk) rst_n && snap && tic_pos[3:0] == 4'd15);
  c_snap_chip_0 :
  cover property (@(posedge clk) rst_n && snap && corr_q_data[GA_TRK_QD_CHIP+:10] == 10'd0);

endmodule

// -----------------------------------------------------------------------------
// TIC steps, bound into ga_trk_corr_tic
// -----------------------------------------------------------------------------
module trk_cover_points_tic (
    input logic clk,
    input logic rst_n,
    input logic tic_step_now,
    input logic tic_copy_now,
    input logic regs_tic_arm
);

  c_tic_skipped :
  cover property (@(posedge clk) rst_n && tic_step_now);
  c_tic_arm_at_copy :
  cover property (@(posedge clk) rst_n && tic_copy_now && regs_tic_arm);

endmodule

// -----------------------------------------------------------------------------
// Accumulator saturation, bound into ga_trk_lane_acc
// -----------------------------------------------------------------------------
module trk_cover_points_acc (
    input logic         clk,
    input logic         rst_n,
    input logic         acc_valid,
    input logic         acc_restart,
    input logic [143:0] acc_now,
    input logic [ 65:0] acc_sum,
    input logic [  5:0] acc_carry
);

  // The exact sum of each accumulator and its word sum, one bit wider
  function automatic bit beyond(logic [23:0] acc, logic [10:0] sum, logic carry);
    int total = int'($signed(acc)) + int'($signed(sum)) + int'(carry);
    return total > 8388607 || total < -8388608;
  endfunction

  logic saturated;

  always_comb begin
    saturated = 1'b0;
    for (int index = 0; index < 6; index++) begin
      saturated |= beyond(acc_now[24*index+:24], acc_sum[11*index+:11], acc_carry[index]);
    end
  end

  c_acc_saturated :
  cover property (@(posedge clk) rst_n && acc_valid && !acc_restart && saturated);

endmodule

// -----------------------------------------------------------------------------
// FLL discriminator modes, bound into ga_trk_loop_path
// -----------------------------------------------------------------------------
module trk_cover_points_path (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] uc_mac,
    input logic       first_q,
    input logic       cf_fll_2q_q
);

  c_fll_4q :
  cover property (@(posedge clk) rst_n && uc_mac[1] && !first_q && !cf_fll_2q_q);
  c_fll_2q :
  cover property (@(posedge clk) rst_n && uc_mac[1] && !first_q && cf_fll_2q_q);

endmodule

// -----------------------------------------------------------------------------
// Commands against control row reads, bound into ga_trk_loop
// -----------------------------------------------------------------------------
module trk_cover_points_loop (
    input logic       clk,
    input logic       rst_n,
    input logic       cmd_ask,
    input logic       cmd_hold,
    input logic       cmd_start,
    input logic       corr_ctl_req,
    input logic [7:0] corr_ctl_addr,
    input logic [5:0] regs_cmd_chan
);

  c_cmd_held :
  cover property (@(posedge clk) rst_n && cmd_ask && cmd_hold);
  c_cmd_take_at_row0 :
  cover property (@(posedge clk) rst_n && cmd_start && corr_ctl_req &&
                  corr_ctl_addr == {regs_cmd_chan, 2'd0});

endmodule

// -----------------------------------------------------------------------------
// Slot ended at row 0, bound into ga_trk_corr_slot
// -----------------------------------------------------------------------------
module trk_cover_points_slot (
    input logic clk,
    input logic rst_n,
    input logic slot_stopped
);

  c_slot_stopped_held :
  cover property (@(posedge clk) rst_n && slot_stopped);

endmodule

bind ga_trk trk_cover_points #(
    .CHANNELS(CHANNELS)
) u_cover_points (
    .clk           (clk),
    .rst_sync_n    (rst_sync_n),
    .paddr         (paddr),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pready        (pready),
    .pslverr       (pslverr),
    .prdata        (prdata),
    .regs_enable   (regs_enable),
    .buf_ovr       (buf_ovr),
    .buf_halted    (buf_halted),
    .buf_blk_valid (buf_blk_valid),
    .regs_cmd_valid(regs_cmd_valid),
    .regs_cf_req   (regs_cf_req),
    .regs_cf_we    (regs_cf_we),
    .loop_cf_gnt   (loop_cf_gnt),
    .corr_q_valid  (corr_q_valid),
    .loop_q_ready  (loop_q_ready),
    .corr_q_type   (corr_q_type),
    .corr_q_cfg    (corr_q_cfg),
    .loop_err_valid(loop_err_valid),
    .loop_err_code (loop_err_code),
    .loop_out_valid(loop_out_valid),
    .regs_out_ready(regs_out_ready),
    .loop_out_type (loop_out_type),
    .loop_out_data (loop_out_data),
    .loop_live     (loop_live),
    .ch_rest       (u_loop.u_status.rest_q)
);

bind ga_trk_regs trk_cover_points_store u_cover_points (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_drop        (regs_drop),
    .regs_push        (regs_push),
    .regs_pop         (regs_pop),
    .regs_rpt_drop_off(regs_out_rpt && !regs_rpt_keep),
    .regs_set_empty   (regs_set_empty),
    .regs_rd_s3       (regs_rd_s3),
    .regs_sel_meas    (regs_sel_meas),
    .regs_meas_written(regs_meas_written),
    .regs_seq_q       (regs_seq_q)
);

bind ga_trk_corr_front trk_cover_points_front u_cover_points (
    .clk       (clk),
    .rst_n     (rst_n),
    .f3_fire   (f3_fire),
    .f3_event  (f3_event),
    .f3_tok_int(f3_tok_int),
    .f3_len    (f3_len),
    .f3_hit    (f3_hit),
    .f3_allow  (f3_allow)
);

bind ga_trk_corr trk_cover_points_corr u_cover_points (
    .clk         (clk),
    .rst_n       (rst_n),
    .corr_q_valid(corr_q_valid),
    .loop_q_ready(loop_q_ready),
    .corr_q_type (corr_q_type),
    .corr_q_data (corr_q_data),
    .tic_hit     (tic_hit),
    .tic_pos     (tic_pos)
);

bind ga_trk_corr_tic trk_cover_points_tic u_cover_points (
    .clk         (clk),
    .rst_n       (rst_n),
    .tic_step_now(tic_step_now),
    .tic_copy_now(bk_state == BK_TIC_COPY),
    .regs_tic_arm(regs_tic_arm)
);

bind ga_trk_lane_acc trk_cover_points_acc u_cover_points (
    .clk        (clk),
    .rst_n      (rst_n),
    .acc_valid  (acc_valid),
    .acc_restart(acc_restart),
    .acc_now    (acc_rd_data),
    .acc_sum    (acc_sum),
    .acc_carry  (acc_carry)
);

bind ga_trk_loop_path trk_cover_points_path u_cover_points (
    .clk        (clk),
    .rst_n      (rst_n),
    .uc_mac     (uc_mac[1:0]),
    .first_q    (first_q),
    .cf_fll_2q_q(cf_fll_2q_q)
);

bind ga_trk_loop trk_cover_points_loop u_cover_points (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_ask      (u_seq.cmd_ask),
    .cmd_hold     (cmd_hold),
    .cmd_start    (cmd_start),
    .corr_ctl_req (corr_ctl_req),
    .corr_ctl_addr(corr_ctl_addr),
    .regs_cmd_chan(regs_cmd_chan)
);

bind ga_trk_corr_slot trk_cover_points_slot u_cover_points (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_stopped((sl_state == SL_CTL) && (ctl_row == 2'd0) && !live[chan] && !slot_clear)
);
