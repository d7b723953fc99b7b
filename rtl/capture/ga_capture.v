// =============================================================================
// ga_capture.v : capture memory, replay and wipe-off
// =============================================================================

module ga_capture (
    input  wire        clk,
    input  wire        rst_n,
    // capture control
    input  wire        seq_cap_start,
    input  wire [ 3:0] seq_cap_len,
    input  wire        seq_abort,
    output wire        cap_done,
    output wire        cap_valid,
    output wire [ 3:0] cap_len,
    output wire        cap_busy,
    // front end
    output wire        cap_fe_run,
    input  wire        fe_smp_valid,
    input  wire [ 3:0] fe_smp,
    // replay parameters
    input  wire [ 2:0] seq_cell_ms,
    input  wire [31:0] seq_cell_freq,
    // replay stream
    input  wire        fft_rep_start,
    output wire        cap_rep_valid,
    output wire [15:0] cap_rep_a_re,
    output wire [15:0] cap_rep_a_im,
    output wire [15:0] cap_rep_b_re,
    output wire [15:0] cap_rep_b_im
);

`include "ga_defs.vh"

endmodule
