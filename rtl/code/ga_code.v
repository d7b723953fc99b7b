// =============================================================================
// ga_code.v : C/A code generator and code spectrum store
// =============================================================================

module ga_code (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_abort,
    input  wire [ 9:0] seq_g2_init,
    // code sample stream
    input  wire        fft_code_start,
    output wire        code_smp_valid,
    output wire [ 1:0] code_smp,
    // spectrum write
    input  wire        fft_code_wr_en,
    input  wire [ 9:0] fft_code_wr_addr,
    input  wire [47:0] fft_code_wr_data,
    input  wire        fft_code_exp_valid,
    input  wire [ 6:0] fft_code_exp,
    // operand read
    input  wire        fft_code_rd_en,
    input  wire [ 9:0] fft_code_rd_addr,
    output wire [47:0] code_rd_data,
    output wire [ 6:0] code_exp
);

`include "ga_defs.vh"

endmodule
