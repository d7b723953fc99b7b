// =============================================================================
// ga_seq_formal.sv : registers and sequencer with free APB and units
// =============================================================================

module ga_seq_formal #(
    parameter integer QUEUE_DEPTH  = 2,
    parameter integer RESULT_DEPTH = 4,
    parameter integer CREDIT       = 4
) (
    input wire        clk,
    // APB3
    input wire [11:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    // units
    input wire        cap_done,
    input wire        cap_valid,
    input wire [ 3:0] cap_len,
    input wire [47:0] fe_tag,
    input wire        fft_done,
    input wire        fft_busy,
    input wire        acc_p20_done,
    input wire        peak_busy,
    input wire        peak_done,
    input wire [ 5:0] peak_best_bin,
    input wire [10:0] peak_best_phase,
    input wire [17:0] peak_best_p1,
    input wire [17:0] peak_best_p2,
    input wire [ 6:0] peak_best_exp,
    input wire        peak_detect
);

  `include "ga_defs.vh"

  // Reset in the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Label of the tracked job. The register has no initial value and holds
  // it, so the solver picks one label for the whole trace.
  reg [GA_PRN_W-1:0] track_label;
  always @(posedge clk) track_label <= track_label;

  // ---------------------------------------------------------------------------
  // Registers and sequencer
  // ---------------------------------------------------------------------------
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        irq;
  wire [31:0] cfg_if_step;
  wire [31:0] cfg_osc_offset;
  wire [31:0] cfg_dec_step;
  wire [ 9:0] cfg_quant_thresh;

  wire        job_valid;
  wire [ 7:0] job_prn;
  wire [ 9:0] job_g2_init;
  wire [31:0] job_dopp;
  wire [ 5:0] job_bins;
  wire [ 3:0] job_len;
  wire [ 7:0] job_thresh;
  wire        job_capture;
  wire        seq_job_pop;

  wire        seq_res_valid;
  wire [ 1:0] seq_res_status;
  wire        seq_res_detect;
  wire [ 7:0] seq_res_prn;
  wire [ 5:0] seq_res_bin;
  wire [ 6:0] seq_res_exp;
  wire [10:0] seq_res_phase;
  wire [17:0] seq_res_peak1;
  wire [17:0] seq_res_peak2;
  wire [47:0] seq_res_tag;
  wire        regs_res_ready;

  wire        reg_abort;
  wire        seq_abort;
  wire        seq_abort_busy;
  wire        seq_abort_done;
  wire        seq_busy;

  wire        seq_cap_start;
  wire [ 3:0] seq_cap_len;
  wire [ 2:0] seq_cell_ms;
  wire [31:0] seq_cell_freq;
  wire [ 9:0] seq_g2_init;
  wire        seq_fft_start;
  wire        seq_fft_code;
  wire        seq_p20_grant;
  wire        seq_acc_first;
  wire        seq_peak_grant;
  wire        seq_scan_start;
  wire        seq_scan_first;
  wire [ 5:0] seq_scan_bin;
  wire [ 7:0] seq_thresh;

  ga_regs #(
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH),
      .CREDIT      (CREDIT)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .cfg_if_step     (cfg_if_step),
      .cfg_osc_offset  (cfg_osc_offset),
      .cfg_dec_step    (cfg_dec_step),
      .cfg_quant_thresh(cfg_quant_thresh),
      .job_valid       (job_valid),
      .job_prn         (job_prn),
      .job_g2_init     (job_g2_init),
      .job_dopp        (job_dopp),
      .job_bins        (job_bins),
      .job_len         (job_len),
      .job_thresh      (job_thresh),
      .job_capture     (job_capture),
      .seq_job_pop     (seq_job_pop),
      .seq_res_valid   (seq_res_valid),
      .seq_res_status  (seq_res_status),
      .seq_res_detect  (seq_res_detect),
      .seq_res_prn     (seq_res_prn),
      .seq_res_bin     (seq_res_bin),
      .seq_res_exp     (seq_res_exp),
      .seq_res_phase   (seq_res_phase),
      .seq_res_peak1   (seq_res_peak1),
      .seq_res_peak2   (seq_res_peak2),
      .seq_res_tag     (seq_res_tag),
      .regs_res_ready  (regs_res_ready),
      .reg_abort       (reg_abort),
      .seq_abort_busy  (seq_abort_busy),
      .seq_abort_done  (seq_abort_done),
      .seq_busy        (seq_busy),
      .cap_valid       (cap_valid),
      .cap_len         (cap_len)
  );

  ga_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (job_valid),
      .job_prn        (job_prn),
      .job_g2_init    (job_g2_init),
      .job_dopp       (job_dopp),
      .job_bins       (job_bins),
      .job_len        (job_len),
      .job_thresh     (job_thresh),
      .job_capture    (job_capture),
      .seq_job_pop    (seq_job_pop),
      .seq_res_valid  (seq_res_valid),
      .seq_res_status (seq_res_status),
      .seq_res_detect (seq_res_detect),
      .seq_res_prn    (seq_res_prn),
      .seq_res_bin    (seq_res_bin),
      .seq_res_exp    (seq_res_exp),
      .seq_res_phase  (seq_res_phase),
      .seq_res_peak1  (seq_res_peak1),
      .seq_res_peak2  (seq_res_peak2),
      .seq_res_tag    (seq_res_tag),
      .regs_res_ready (regs_res_ready),
      .reg_abort      (reg_abort),
      .seq_abort      (seq_abort),
      .seq_abort_busy (seq_abort_busy),
      .seq_abort_done (seq_abort_done),
      .seq_busy       (seq_busy),
      .seq_cap_start  (seq_cap_start),
      .seq_cap_len    (seq_cap_len),
      .cap_done       (cap_done),
      .cap_valid      (cap_valid),
      .cap_len        (cap_len),
      .fe_tag         (fe_tag),
      .seq_cell_ms    (seq_cell_ms),
      .seq_cell_freq  (seq_cell_freq),
      .seq_g2_init    (seq_g2_init),
      .seq_fft_start  (seq_fft_start),
      .seq_fft_code   (seq_fft_code),
      .fft_done       (fft_done),
      .fft_busy       (fft_busy),
      .seq_p20_grant  (seq_p20_grant),
      .seq_acc_first  (seq_acc_first),
      .acc_p20_done   (acc_p20_done),
      .seq_peak_grant (seq_peak_grant),
      .seq_scan_start (seq_scan_start),
      .seq_scan_first (seq_scan_first),
      .seq_scan_bin   (seq_scan_bin),
      .seq_thresh     (seq_thresh),
      .peak_busy      (peak_busy),
      .peak_done      (peak_done),
      .peak_best_bin  (peak_best_bin),
      .peak_best_phase(peak_best_phase),
      .peak_best_p1   (peak_best_p1),
      .peak_best_p2   (peak_best_p2),
      .peak_best_exp  (peak_best_exp),
      .peak_detect    (peak_detect)
  );

  // ---------------------------------------------------------------------------
  // APB3 requester rules
  // ---------------------------------------------------------------------------
  // No transfer in reset. An access phase follows every setup phase with the
  // same address, direction and data, and holds them until pready.
  reg        apb_hold_q;
  reg [11:0] apb_addr_q;
  reg        apb_write_q;
  reg [31:0] apb_wdata_q;

  always @(posedge clk) begin
    apb_hold_q  <= rst_n && psel && !(penable && pready);
    apb_addr_q  <= paddr;
    apb_write_q <= pwrite;
    apb_wdata_q <= pwdata;
  end

  always @(posedge clk) begin
    apb_idle_in_reset : assume (rst_n || !psel);
    apb_enable_in_select : assume (!penable || psel);
    apb_access_follows : assume (!apb_hold_q || (psel && penable));
    apb_addr_held : assume (!apb_hold_q || paddr == apb_addr_q);
    apb_write_held : assume (!apb_hold_q || pwrite == apb_write_q);
    apb_wdata_held : assume (!apb_hold_q || pwdata == apb_wdata_q);
    apb_enable_after_setup : assume (!penable || apb_hold_q);
  end

  // ---------------------------------------------------------------------------
  // Unit rule on abort
  // ---------------------------------------------------------------------------
  // A unit stops within 4 cycles of seq_abort and stays idle until its next
  // start. No other rule of the units is assumed.
  localparam integer STOP_CYCLES = 4;

  reg [2:0] fft_stop_age;
  reg [2:0] peak_stop_age;

  always @(posedge clk) begin
    if (!rst_n || seq_fft_start) fft_stop_age <= 3'd0;
    else if (seq_abort) fft_stop_age <= 3'd1;
    else if (fft_stop_age != 3'd0 && fft_stop_age != 3'd7) fft_stop_age <= fft_stop_age + 1'b1;

    if (!rst_n || seq_scan_start) peak_stop_age <= 3'd0;
    else if (seq_abort) peak_stop_age <= 3'd1;
    else if (peak_stop_age != 3'd0 && peak_stop_age != 3'd7) peak_stop_age <= peak_stop_age + 1'b1;
  end

  always @(posedge clk) begin
    fft_stops : assume (fft_stop_age < STOP_CYCLES || !fft_busy);
    peak_stops : assume (peak_stop_age < STOP_CYCLES || !peak_busy);
  end

  // No start during an abort, and the stop ages run ahead of the quiet count.
  // A result already on offer when the abort reaches ga_seq is accepted on
  // that cycle, because the CTRL write leaves no push, refill or RES_* read
  // to hold up its rows.
  wire aborting = u_seq.seq_aborting_q;
  wire [3:0] quiet = {1'b0, u_seq.seq_quiet_q};
  wire kept_waits = u_seq.seq_abort_new && seq_res_valid && !regs_res_ready;

  always @(posedge clk) begin
    if (rst_n) begin
      kept_accepted : assert (!kept_waits);
      inv_no_start : assert (!aborting || (!seq_fft_start && !seq_scan_start && !seq_cap_start));
      inv_fft_age : assert (!aborting || seq_abort || fft_stop_age + quiet >= 4'd5);
      inv_peak_age : assert (!aborting || seq_abort || peak_stop_age + quiet >= 4'd5);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  localparam integer RAM_AW = $clog2(RESULT_DEPTH) + 2;
  localparam integer JOB_BASE = 1 << (RAM_AW - 1);
  localparam integer ROW_PRN_LSB = 3;

  wire [ GA_PRN_W*QUEUE_DEPTH-1:0] ram_job_prn;
  wire [GA_PRN_W*RESULT_DEPTH-1:0] ram_info_prn;

  genvar slot;
  generate
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin : g_job_row
      assign ram_job_prn[slot*GA_PRN_W+:GA_PRN_W] =
          u_regs.u_res_ram.ram_mem[JOB_BASE+slot][GA_PRN_W-1:0];
    end
    for (slot = 0; slot < RESULT_DEPTH; slot = slot + 1) begin : g_info_row
      assign ram_info_prn[slot*GA_PRN_W+:GA_PRN_W] =
          u_regs.u_res_ram.ram_mem[2*slot][ROW_PRN_LSB+:GA_PRN_W];
    end
  endgenerate

  ga_job_order_prop #(
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH),
      .CREDIT      (CREDIT)
  ) u_prop (
      .clk              (clk),
      .rst_n            (rst_n),
      .track_label      (track_label),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .job_valid        (job_valid),
      .job_prn          (job_prn),
      .seq_job_pop      (seq_job_pop),
      .seq_res_valid    (seq_res_valid),
      .seq_res_status   (seq_res_status),
      .seq_res_prn      (seq_res_prn),
      .regs_res_ready   (regs_res_ready),
      .reg_abort        (reg_abort),
      .seq_abort        (seq_abort),
      .seq_abort_done   (seq_abort_done),
      .fft_busy         (fft_busy),
      .peak_busy        (peak_busy),
      .regs_live        (u_regs.regs_live_q),
      .regs_stall       (u_regs.regs_stall_q),
      .regs_abort       (u_regs.regs_abort_q),
      .regs_stage_prn   (u_regs.regs_stage_prn_q),
      .regs_queue_wr_ptr(u_regs.regs_queue_wr_ptr_q),
      .regs_queue_rd_ptr(u_regs.regs_queue_rd_ptr_q),
      .regs_queue_count (u_regs.regs_queue_count_q),
      .regs_running     (u_regs.regs_running_q),
      .regs_head_valid  (u_regs.regs_head_valid_q),
      .regs_head_fill   (u_regs.regs_head_fill_q),
      .regs_head_prn    (u_regs.regs_head_q[GA_PRN_W-1:0]),
      .regs_res_wr_ptr  (u_regs.regs_res_wr_ptr_q),
      .regs_res_rd_ptr  (u_regs.regs_res_rd_ptr_q),
      .regs_res_count   (u_regs.regs_res_count_q),
      .regs_res_row     (u_regs.regs_res_row_q),
      .regs_rd_s1       (u_regs.regs_rd_s1),
      .regs_rd_s2       (u_regs.regs_rd_s2),
      .regs_rd_empty_s1 (u_regs.regs_rd_empty_s1),
      .regs_rd_empty_s2 (u_regs.regs_rd_empty_s2),
      .regs_row_s2_prn  (u_regs.regs_res_row_s2[ROW_PRN_LSB+:GA_PRN_W]),
      .ram_rdata        (u_regs.u_res_ram.ram_rdata_q),
      .ram_job_prn      (ram_job_prn),
      .ram_info_prn     (ram_info_prn),
      .seq_state        (u_seq.seq_state),
      .seq_busy_q       (u_seq.seq_busy_q),
      .seq_res_held     (u_seq.seq_res_held_q),
      .seq_aborting     (u_seq.seq_aborting_q),
      .seq_quiet        (u_seq.seq_quiet_q),
      .seq_prn          (u_seq.seq_prn_q)
  );

  // ---------------------------------------------------------------------------
  // Reachability covers
  // ---------------------------------------------------------------------------
  wire queue_full = (u_regs.regs_queue_count_q == QUEUE_DEPTH);
  wire fifo_full = (u_regs.regs_res_count_q == RESULT_DEPTH);
  wire abort_arrives = reg_abort && !seq_abort_busy;
  wire label_read = u_prop.info_read && (prdata[15:8] == track_label);

  always @(posedge clk) begin
    if (rst_n) begin
      c_queue_full : cover (queue_full);
      c_fifo_full : cover (fifo_full);
      c_credit_full : cover (u_prop.queued + u_prop.running + u_prop.stored == CREDIT);
      c_abort_queue_full : cover (abort_arrives && queue_full && seq_busy);
      c_abort_with_result : cover (abort_arrives && seq_res_valid);
      c_abort_late_result : cover (u_seq.seq_res_late);
      c_abort_step_max : cover (u_prop.abort_on && u_prop.abort_step == u_prop.STEP_MAX);
      c_abort_done_flushed : cover (seq_abort_done && u_prop.abort_results == QUEUE_DEPTH + 1);
      c_read_meets_write : cover (u_prop.read_first && seq_res_valid && u_prop.stored == 0);
      c_push_behind_credit :
      cover (u_prop.track_push && u_prop.queued + u_prop.running + u_prop.stored == CREDIT - 1);
      c_label_read_behind : cover (label_read && u_prop.track_behind != 0);
      c_label_read_aborted : cover (label_read && prdata[1:0] == GA_ST_ABORTED);
    end
  end

endmodule
