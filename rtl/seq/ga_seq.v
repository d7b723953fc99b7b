// =============================================================================
// ga_seq.v : job sequencer
// =============================================================================

module ga_seq (
    input  wire        clk,
    input  wire        rst_n,
    // job queue head
    input  wire        job_valid,
    input  wire [ 7:0] job_prn,
    input  wire [ 9:0] job_g2_init,
    input  wire [31:0] job_dopp,
    input  wire [ 5:0] job_bins,
    input  wire [ 3:0] job_len,
    input  wire [ 7:0] job_thresh,
    input  wire        job_capture,
    output wire        seq_job_pop,
    // result
    output wire        seq_res_valid,
    output wire [ 1:0] seq_res_status,
    output wire        seq_res_detect,
    output wire [ 7:0] seq_res_prn,
    output wire [ 5:0] seq_res_bin,
    output wire [ 6:0] seq_res_exp,
    output wire [10:0] seq_res_phase,
    output wire [17:0] seq_res_peak1,
    output wire [17:0] seq_res_peak2,
    output wire [47:0] seq_res_tag,
    input  wire        regs_res_ready,
    // abort
    input  wire        reg_abort,
    output wire        seq_abort,
    output wire        seq_abort_busy,
    output wire        seq_abort_done,
    output wire        seq_busy,
    // capture
    output wire        seq_cap_start,
    output wire [ 3:0] seq_cap_len,
    input  wire        cap_done,
    input  wire        cap_valid,
    input  wire [ 3:0] cap_len,
    input  wire [47:0] fe_tag,
    // cell parameters
    output wire [ 2:0] seq_cell_ms,
    output wire [31:0] seq_cell_freq,
    output wire [ 9:0] seq_g2_init,
    // transform
    output wire        seq_fft_start,
    output wire        seq_fft_code,
    input  wire        fft_done,
    input  wire        fft_busy,
    output wire        seq_p20_grant,
    // accumulator
    output wire        seq_acc_first,
    input  wire        acc_p20_done,
    // peak search
    output wire        seq_peak_grant,
    output wire        seq_scan_start,
    output wire        seq_scan_first,
    output wire [ 5:0] seq_scan_bin,
    output wire [ 7:0] seq_thresh,
    input  wire        peak_busy,
    input  wire        peak_done,
    input  wire [ 5:0] peak_best_bin,
    input  wire [10:0] peak_best_phase,
    input  wire [17:0] peak_best_p1,
    input  wire [17:0] peak_best_p2,
    input  wire [ 6:0] peak_best_exp,
    input  wire        peak_detect
);

`include "ga_defs.vh"

endmodule
