// =============================================================================
// ga_fft.v : shared transform engine
// =============================================================================

module ga_fft #(
    parameter integer LOG2N = 11
) (
    input  wire             clk,
    input  wire             rst_n,
    // program control
    input  wire             seq_fft_start,
    input  wire             seq_fft_code,
    input  wire             seq_abort,
    input  wire             seq_p20_grant,
    output wire             fft_busy,
    output wire             fft_done,
    output wire             fft_pass_done,
    output wire [      5:0] fft_pass_id,
    // replay stream
    output wire             fft_rep_start,
    input  wire             cap_rep_valid,
    input  wire [     15:0] cap_rep_a_re,
    input  wire [     15:0] cap_rep_a_im,
    input  wire [     15:0] cap_rep_b_re,
    input  wire [     15:0] cap_rep_b_im,
    // code stream
    output wire             fft_code_start,
    input  wire             code_smp_valid,
    input  wire [      1:0] code_smp,
    // code spectrum write
    output wire             fft_code_wr_en,
    output wire [LOG2N-2:0] fft_code_wr_addr,
    output wire [     47:0] fft_code_wr_data,
    output wire             fft_code_exp_valid,
    output wire [      6:0] fft_code_exp,
    // code operand read
    output wire             fft_code_rd_en,
    output wire [LOG2N-2:0] fft_code_rd_addr,
    input  wire [     47:0] code_rd_data,
    input  wire [      6:0] code_exp,
    // output stream
    output wire             fft_p20_start,
    output wire [      6:0] fft_cell_exp,
    output wire             fft_out_valid,
    output wire [LOG2N-2:0] fft_out_idx,
    output wire [     15:0] fft_out_a_re,
    output wire [     15:0] fft_out_a_im,
    output wire [     15:0] fft_out_b_re,
    output wire [     15:0] fft_out_b_im
);

`include "ga_defs.vh"

endmodule
