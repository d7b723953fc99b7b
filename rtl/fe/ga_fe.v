// =============================================================================
// ga_fe.v : front-end port, mixer and resampler
// =============================================================================

module ga_fe (
    input  wire        clk,
    input  wire        rst_n,
    // sample port
    input  wire        fe_valid,
    input  wire [ 1:0] fe_i,
    input  wire [ 1:0] fe_q,
    input  wire [47:0] fe_count,
    // configuration, latched at capture start
    input  wire [31:0] cfg_if_step,
    input  wire [31:0] cfg_osc_offset,
    input  wire [31:0] cfg_dec_step,
    input  wire [ 9:0] cfg_quant_thresh,
    // capture control
    input  wire        cap_fe_run,
    // captured samples
    output wire        fe_smp_valid,
    output wire [ 3:0] fe_smp,
    output wire [47:0] fe_tag
);

`include "ga_defs.vh"

endmodule
