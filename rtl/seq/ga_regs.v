// =============================================================================
// ga_regs.v : APB3 registers, job queue and result FIFO
// =============================================================================

module ga_regs (
    input  wire        clk,
    input  wire        rst_n,
    // APB3
    input  wire [11:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,
    // front end configuration
    output wire [31:0] cfg_if_step,
    output wire [31:0] cfg_osc_offset,
    output wire [31:0] cfg_dec_step,
    output wire [ 9:0] cfg_quant_thresh,
    // job queue head
    output wire        job_valid,
    output wire [ 7:0] job_prn,
    output wire [ 9:0] job_g2_init,
    output wire [31:0] job_dopp,
    output wire [ 5:0] job_bins,
    output wire [ 3:0] job_len,
    output wire [ 7:0] job_thresh,
    output wire        job_capture,
    input  wire        seq_job_pop,
    // result
    input  wire        seq_res_valid,
    input  wire [ 1:0] seq_res_status,
    input  wire        seq_res_detect,
    input  wire [ 7:0] seq_res_prn,
    input  wire [ 5:0] seq_res_bin,
    input  wire [ 6:0] seq_res_exp,
    input  wire [10:0] seq_res_phase,
    input  wire [17:0] seq_res_peak1,
    input  wire [17:0] seq_res_peak2,
    input  wire [47:0] seq_res_tag,
    output wire        regs_res_ready,
    // abort and status
    output wire        reg_abort,
    input  wire        seq_abort_busy,
    input  wire        seq_abort_done,
    input  wire        seq_busy,
    input  wire        cap_valid,
    input  wire [ 3:0] cap_len
);

`include "ga_defs.vh"

endmodule
