// =============================================================================
// ga_peak.v : peak search, best bin and ratio test
// =============================================================================

module ga_peak (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_abort,
    // scan control
    input  wire        seq_scan_start,
    input  wire        seq_scan_first,
    input  wire [ 5:0] seq_scan_bin,
    input  wire [ 7:0] seq_thresh,
    input  wire [ 6:0] acc_exp,
    output wire        peak_busy,
    output wire        peak_done,
    // accumulator read
    output wire        peak_rd_en,
    output wire [ 8:0] peak_rd_addr,
    input  wire [71:0] acc_rd_data,
    // best bin of the job
    output wire [ 5:0] peak_best_bin,
    output wire [10:0] peak_best_phase,
    output wire [17:0] peak_best_p1,
    output wire [17:0] peak_best_p2,
    output wire [ 6:0] peak_best_exp,
    output wire        peak_detect
);

`include "ga_defs.vh"

endmodule
