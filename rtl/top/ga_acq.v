// =============================================================================
// ga_acq.v : GPS L1 C/A acquisition engine, top level
// =============================================================================

module ga_acq (
    input  wire        clk,
    input  wire        rst_n,
    // sample port
    input  wire        fe_valid,
    input  wire [ 1:0] fe_i,
    input  wire [ 1:0] fe_q,
    input  wire [47:0] fe_count,
    // APB3
    input  wire [11:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  wire        rst_sync_n;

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
  wire        cap_done;
  wire        cap_valid;
  wire [ 3:0] cap_len;
  wire        cap_busy;
  wire        cap_fe_run;
  wire        fe_smp_valid;
  wire [ 3:0] fe_smp;
  wire [47:0] fe_tag;

  wire [ 2:0] seq_cell_ms;
  wire [31:0] seq_cell_freq;
  wire [ 9:0] seq_g2_init;

  wire        seq_fft_start;
  wire        seq_fft_code;
  wire        seq_p20_grant;
  wire        fft_busy;
  wire        fft_done;
  wire        fft_pass_done;
  wire [ 5:0] fft_pass_id;

  wire        fft_rep_start;
  wire        cap_rep_valid;
  wire [15:0] cap_rep_a_re;
  wire [15:0] cap_rep_a_im;
  wire [15:0] cap_rep_b_re;
  wire [15:0] cap_rep_b_im;

  wire        fft_code_start;
  wire        code_smp_valid;
  wire [ 1:0] code_smp;
  wire        fft_code_wr_en;
  wire [ 9:0] fft_code_wr_addr;
  wire [47:0] fft_code_wr_data;
  wire        fft_code_exp_valid;
  wire [ 6:0] fft_code_exp;
  wire        fft_code_rd_en;
  wire [ 9:0] fft_code_rd_addr;
  wire [47:0] code_rd_data;
  wire [ 6:0] code_exp;

  wire        fft_p20_start;
  wire [ 6:0] fft_cell_exp;
  wire        fft_out_valid;
  wire [ 9:0] fft_out_idx;
  wire [15:0] fft_out_a_re;
  wire [15:0] fft_out_a_im;
  wire [15:0] fft_out_b_re;
  wire [15:0] fft_out_b_im;

  wire        seq_acc_first;
  wire        acc_p20_done;
  wire [ 6:0] acc_exp;
  wire        seq_peak_grant;
  wire        peak_rd_en;
  wire [ 8:0] peak_rd_addr;
  wire [71:0] acc_rd_data;

  wire        seq_scan_start;
  wire        seq_scan_first;
  wire [ 5:0] seq_scan_bin;
  wire [ 7:0] seq_thresh;
  wire        peak_busy;
  wire        peak_done;
  wire [ 5:0] peak_best_bin;
  wire [10:0] peak_best_phase;
  wire [17:0] peak_best_p1;
  wire [17:0] peak_best_p2;
  wire [ 6:0] peak_best_exp;
  wire        peak_detect;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  ga_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Registers and job loop
  // ---------------------------------------------------------------------------
  ga_regs #(
      .QUEUE_DEPTH (GA_QUEUE_DEPTH),
      .RESULT_DEPTH(GA_RESULT_DEPTH),
      .CREDIT      (GA_CREDIT)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_sync_n),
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
      .rst_n          (rst_sync_n),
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
  // Front end and capture
  // ---------------------------------------------------------------------------
  ga_fe u_fe (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .fe_valid        (fe_valid),
      .fe_i            (fe_i),
      .fe_q            (fe_q),
      .fe_count        (fe_count),
      .cfg_if_step     (cfg_if_step),
      .cfg_osc_offset  (cfg_osc_offset),
      .cfg_dec_step    (cfg_dec_step),
      .cfg_quant_thresh(cfg_quant_thresh),
      .cap_fe_run      (cap_fe_run),
      .fe_smp_valid    (fe_smp_valid),
      .fe_smp          (fe_smp),
      .fe_tag          (fe_tag)
  );

  ga_capture u_capture (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .seq_cap_start(seq_cap_start),
      .seq_cap_len  (seq_cap_len),
      .seq_abort    (seq_abort),
      .cap_done     (cap_done),
      .cap_valid    (cap_valid),
      .cap_len      (cap_len),
      .cap_busy     (cap_busy),
      .cap_fe_run   (cap_fe_run),
      .fe_smp_valid (fe_smp_valid),
      .fe_smp       (fe_smp),
      .seq_cell_ms  (seq_cell_ms),
      .seq_cell_freq(seq_cell_freq),
      .fft_rep_start(fft_rep_start),
      .cap_rep_valid(cap_rep_valid),
      .cap_rep_a_re (cap_rep_a_re),
      .cap_rep_a_im (cap_rep_a_im),
      .cap_rep_b_re (cap_rep_b_re),
      .cap_rep_b_im (cap_rep_b_im)
  );

  // ---------------------------------------------------------------------------
  // Code spectrum
  // ---------------------------------------------------------------------------
  ga_code u_code (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .seq_abort         (seq_abort),
      .seq_g2_init       (seq_g2_init),
      .fft_code_start    (fft_code_start),
      .code_smp_valid    (code_smp_valid),
      .code_smp          (code_smp),
      .fft_code_wr_en    (fft_code_wr_en),
      .fft_code_wr_addr  (fft_code_wr_addr),
      .fft_code_wr_data  (fft_code_wr_data),
      .fft_code_exp_valid(fft_code_exp_valid),
      .fft_code_exp      (fft_code_exp),
      .fft_code_rd_en    (fft_code_rd_en),
      .fft_code_rd_addr  (fft_code_rd_addr),
      .code_rd_data      (code_rd_data),
      .code_exp          (code_exp)
  );

  // ---------------------------------------------------------------------------
  // Transform engine
  // ---------------------------------------------------------------------------
  ga_fft #(
      .LOG2N(GA_LOG2N)
  ) u_fft (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .seq_fft_start     (seq_fft_start),
      .seq_fft_code      (seq_fft_code),
      .seq_abort         (seq_abort),
      .seq_p20_grant     (seq_p20_grant),
      .fft_busy          (fft_busy),
      .fft_done          (fft_done),
      .fft_pass_done     (fft_pass_done),
      .fft_pass_id       (fft_pass_id),
      .fft_rep_start     (fft_rep_start),
      .cap_rep_valid     (cap_rep_valid),
      .cap_rep_a_re      (cap_rep_a_re),
      .cap_rep_a_im      (cap_rep_a_im),
      .cap_rep_b_re      (cap_rep_b_re),
      .cap_rep_b_im      (cap_rep_b_im),
      .fft_code_start    (fft_code_start),
      .code_smp_valid    (code_smp_valid),
      .code_smp          (code_smp),
      .fft_code_wr_en    (fft_code_wr_en),
      .fft_code_wr_addr  (fft_code_wr_addr),
      .fft_code_wr_data  (fft_code_wr_data),
      .fft_code_exp_valid(fft_code_exp_valid),
      .fft_code_exp      (fft_code_exp),
      .fft_code_rd_en    (fft_code_rd_en),
      .fft_code_rd_addr  (fft_code_rd_addr),
      .code_rd_data      (code_rd_data),
      .code_exp          (code_exp),
      .fft_p20_start     (fft_p20_start),
      .fft_cell_exp      (fft_cell_exp),
      .fft_out_valid     (fft_out_valid),
      .fft_out_idx       (fft_out_idx),
      .fft_out_a_re      (fft_out_a_re),
      .fft_out_a_im      (fft_out_a_im),
      .fft_out_b_re      (fft_out_b_re),
      .fft_out_b_im      (fft_out_b_im)
  );

  // ---------------------------------------------------------------------------
  // Accumulation and peak search
  // ---------------------------------------------------------------------------
  ga_corr_acc u_corr_acc (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .seq_abort     (seq_abort),
      .seq_acc_first (seq_acc_first),
      .fft_p20_start (fft_p20_start),
      .fft_cell_exp  (fft_cell_exp),
      .fft_out_valid (fft_out_valid),
      .fft_out_idx   (fft_out_idx),
      .fft_out_a_re  (fft_out_a_re),
      .fft_out_a_im  (fft_out_a_im),
      .fft_out_b_re  (fft_out_b_re),
      .fft_out_b_im  (fft_out_b_im),
      .acc_p20_done  (acc_p20_done),
      .acc_exp       (acc_exp),
      .seq_peak_grant(seq_peak_grant),
      .peak_rd_en    (peak_rd_en),
      .peak_rd_addr  (peak_rd_addr),
      .acc_rd_data   (acc_rd_data)
  );

  ga_peak u_peak (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .seq_abort      (seq_abort),
      .seq_scan_start (seq_scan_start),
      .seq_scan_first (seq_scan_first),
      .seq_scan_bin   (seq_scan_bin),
      .seq_thresh     (seq_thresh),
      .acc_exp        (acc_exp),
      .peak_busy      (peak_busy),
      .peak_done      (peak_done),
      .peak_rd_en     (peak_rd_en),
      .peak_rd_addr   (peak_rd_addr),
      .acc_rd_data    (acc_rd_data),
      .peak_best_bin  (peak_best_bin),
      .peak_best_phase(peak_best_phase),
      .peak_best_p1   (peak_best_p1),
      .peak_best_p2   (peak_best_p2),
      .peak_best_exp  (peak_best_exp),
      .peak_detect    (peak_detect)
  );

endmodule
