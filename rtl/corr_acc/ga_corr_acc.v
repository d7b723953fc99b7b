// =============================================================================
// ga_corr_acc.v : magnitude and non-coherent accumulation
// =============================================================================

module ga_corr_acc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_abort,
    input  wire        seq_acc_first,
    // output stream of the transform
    input  wire        fft_p20_start,
    input  wire [ 6:0] fft_cell_exp,
    input  wire        fft_out_valid,
    input  wire [ 9:0] fft_out_idx,
    input  wire [15:0] fft_out_a_re,
    input  wire [15:0] fft_out_a_im,
    input  wire [15:0] fft_out_b_re,
    input  wire [15:0] fft_out_b_im,
    output wire        acc_p20_done,
    output wire [ 6:0] acc_exp,
    // scan read port
    input  wire        seq_peak_grant,
    input  wire        peak_rd_en,
    input  wire [ 8:0] peak_rd_addr,
    output wire [71:0] acc_rd_data
);

`include "ga_defs.vh"

endmodule
