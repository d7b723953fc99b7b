// =============================================================================
// ga_seq_sva.sv : job sequencer checks
// =============================================================================

module ga_seq_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        job_valid,
    input logic        seq_job_pop,
    input logic        seq_res_valid,
    input logic [ 1:0] seq_res_status,
    input logic        seq_res_detect,
    input logic [ 7:0] seq_res_prn,
    input logic [ 5:0] seq_res_bin,
    input logic [ 6:0] seq_res_exp,
    input logic [10:0] seq_res_phase,
    input logic [17:0] seq_res_peak1,
    input logic [17:0] seq_res_peak2,
    input logic [47:0] seq_res_tag,
    input logic        regs_res_ready,
    input logic        seq_abort,
    input logic        seq_abort_busy,
    input logic        seq_abort_done,
    input logic        seq_busy,
    input logic        seq_cap_start,
    input logic        seq_fft_start,
    input logic        seq_fft_code,
    input logic        fft_done,
    input logic [ 2:0] seq_cell_ms,
    input logic [31:0] seq_cell_freq,
    input logic [ 9:0] seq_g2_init,
    input logic        seq_acc_first,
    input logic        acc_p20_done,
    input logic        seq_p20_grant,
    input logic        seq_peak_grant,
    input logic        seq_scan_start,
    input logic        seq_scan_first,
    input logic [ 5:0] seq_scan_bin,
    input logic [ 7:0] seq_thresh,
    input logic        peak_done
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer ABORT_CNT_W = 10;

  logic                   sva_fft_run;
  logic                   sva_scan_run;
  logic [ABORT_CNT_W-1:0] sva_abort_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_fft_run      <= 1'b0;
      sva_scan_run     <= 1'b0;
      sva_abort_cycles <= '0;
    end else begin
      if (seq_fft_start) sva_fft_run <= 1'b1;
      else if (fft_done || seq_abort) sva_fft_run <= 1'b0;
      if (seq_scan_start) sva_scan_run <= 1'b1;
      else if (peak_done || seq_abort) sva_scan_run <= 1'b0;
      sva_abort_cycles <= seq_abort_busy ? sva_abort_cycles + 1'b1 : '0;
    end
  end

  wire [118:0] sva_res_fields = {
    seq_res_status,
    seq_res_detect,
    seq_res_prn,
    seq_res_bin,
    seq_res_exp,
    seq_res_phase,
    seq_res_peak1,
    seq_res_peak2,
    seq_res_tag
  };

  wire [46:0] sva_cell_params = {
    seq_fft_code, seq_cell_ms, seq_cell_freq, seq_g2_init, seq_acc_first
  };

  wire [14:0] sva_scan_params = {seq_scan_first, seq_scan_bin, seq_thresh};
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------
  a_grant_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_peak_grant && seq_p20_grant));

  a_scan_in_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_scan_start && !seq_peak_grant));

  // Assumption on ga_fft and ga_corr_acc: no P20 completes during a scan
  a_no_p20_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) !(acc_p20_done && seq_peak_grant));

  // ---------------------------------------------------------------------------
  // Start pulses and parameter levels
  // ---------------------------------------------------------------------------
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_fft_start && seq_cap_start));

  a_fft_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_fft_start && sva_fft_run));

  a_cell_params_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(sva_fft_run && !$stable(sva_cell_params)));

  // verilog_format: off
  a_scan_params_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(sva_scan_run && !$stable(sva_scan_params)));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Jobs and results
  // ---------------------------------------------------------------------------
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_job_pop && !job_valid));

  a_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_job_pop && seq_busy));

  a_result_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_res_valid && !seq_busy));

  // verilog_format: off
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !($past(seq_res_valid && !regs_res_ready) && !(seq_res_valid && $stable(sva_res_fields))));
  // verilog_format: on

  a_result_zero_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_res_valid && (seq_res_status != GA_ST_OK) &&
        ({seq_res_detect, seq_res_bin, seq_res_exp, seq_res_phase, seq_res_peak1, seq_res_peak2,
          seq_res_tag} != '0)));

  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_res_valid && (seq_res_status == 2'd3)));

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sva_abort_cycles <= GA_ABORT_BOUND);

  // verilog_format: off
  a_abort_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_abort_done && (seq_abort_busy || !$past(seq_abort_busy))));
  // verilog_format: on

  a_no_start_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_abort_busy && (seq_fft_start || seq_cap_start || seq_scan_start)));

endmodule

bind ga_seq ga_seq_sva u_seq_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job_valid),
    .seq_job_pop   (seq_job_pop),
    .seq_res_valid (seq_res_valid),
    .seq_res_status(seq_res_status),
    .seq_res_detect(seq_res_detect),
    .seq_res_prn   (seq_res_prn),
    .seq_res_bin   (seq_res_bin),
    .seq_res_exp   (seq_res_exp),
    .seq_res_phase (seq_res_phase),
    .seq_res_peak1 (seq_res_peak1),
    .seq_res_peak2 (seq_res_peak2),
    .seq_res_tag   (seq_res_tag),
    .regs_res_ready(regs_res_ready),
    .seq_abort     (seq_abort),
    .seq_abort_busy(seq_abort_busy),
    .seq_abort_done(seq_abort_done),
    .seq_busy      (seq_busy),
    .seq_cap_start (seq_cap_start),
    .seq_fft_start (seq_fft_start),
    .seq_fft_code  (seq_fft_code),
    .fft_done      (fft_done),
    .seq_cell_ms   (seq_cell_ms),
    .seq_cell_freq (seq_cell_freq),
    .seq_g2_init   (seq_g2_init),
    .seq_acc_first (seq_acc_first),
    .acc_p20_done  (acc_p20_done),
    .seq_p20_grant (seq_p20_grant),
    .seq_peak_grant(seq_peak_grant),
    .seq_scan_start(seq_scan_start),
    .seq_scan_first(seq_scan_first),
    .seq_scan_bin  (seq_scan_bin),
    .seq_thresh    (seq_thresh),
    .peak_done     (peak_done)
);
