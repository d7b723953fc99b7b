// =============================================================================
// ga_sram_1p_free.sv : bank with free read data for equivalence proofs
// =============================================================================

// The contents are not modelled. The miter drives ram_rdata_free of each
// bank from one free input shared by both copies and asserts that both send
// the same requests, so two real banks from one initial content would return
// the same words.
module ga_sram_1p #(
    parameter integer AW = 9,
    parameter integer DW = 64
) (
    input  wire          clk,
    input  wire          ram_en,
    input  wire          ram_we,
    input  wire [AW-1:0] ram_addr,
    input  wire [DW-1:0] ram_wdata,
    output wire [DW-1:0] ram_rdata
);

  wire [DW-1:0] ram_rdata_free;

  assign ram_rdata = ram_rdata_free;

endmodule
