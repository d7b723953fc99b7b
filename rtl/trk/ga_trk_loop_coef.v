// =============================================================================
// ga_trk_loop_coef.v : coefficient rows of the loop state RAM and their port
// =============================================================================

module ga_trk_loop_coef (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        eng_idle,
    output wire        coef_ready,
    input  wire        regs_cf_req,
    input  wire        regs_cf_we,
    input  wire [ 4:0] regs_cf_addr,
    input  wire [31:0] regs_cf_wdata,
    output wire        loop_cf_gnt,
    output wire [31:0] loop_cf_rdata,
    input  wire        path_ram_en,
    input  wire        path_ram_we,
    input  wire [ 7:0] path_ram_addr,
    input  wire [63:0] path_ram_wdata,
    output wire        loop_st_ram_en,
    output wire        loop_st_ram_we,
    output wire [ 7:0] loop_st_ram_addr,
    output wire [63:0] loop_st_ram_wdata,
    input  wire [63:0] loop_st_ram_rdata
);

  `include "ga_trk_defs.vh"

  localparam integer DW = GA_TRK_RAM_DW;
  localparam integer AW = GA_TRK_RAM_AW;
  localparam integer CF_AW = 5;
  localparam [AW-CF_AW-1:0] CF_BASE = 3'b110;

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  // The sets read as zero after reset, so the 32 coefficient rows are written
  // with zero before the port or the engine may use them.
  reg             clear_q;
  reg [CF_AW-1:0] clear_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q     <= 1'b1;
      clear_row_q <= {CF_AW{1'b0}};
    end else if (clear_q) begin
      clear_row_q <= clear_row_q + 1'b1;
      if (&clear_row_q) clear_q <= 1'b0;
    end
  end

  assign coef_ready = ~clear_q;

  // ---------------------------------------------------------------------------
  // Port
  // ---------------------------------------------------------------------------
  // A read takes any cycle that the engine leaves the RAM free. A write waits
  // for an idle engine, so every update and command sees one value of each
  // word.
  wire port_read = regs_cf_req & ~regs_cf_we & ~path_ram_en & ~clear_q;
  wire port_write = regs_cf_req & regs_cf_we & ~path_ram_en & ~clear_q & eng_idle;
  wire port_gnt = port_read | port_write;

  assign loop_cf_gnt = port_gnt;
  assign loop_cf_rdata = loop_st_ram_rdata[31:0];

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  assign loop_st_ram_en = path_ram_en | port_gnt | clear_q;
  assign loop_st_ram_we = path_ram_en ? path_ram_we : (port_write | clear_q);
  assign loop_st_ram_addr  = path_ram_en ? path_ram_addr :
      {CF_BASE, (clear_q ? clear_row_q : regs_cf_addr)};
  // Only bits 31:0 of a coefficient row are ever read, so the upper half of
  // the write data comes from the engine alone.
  assign loop_st_ram_wdata[DW-1:32] = path_ram_wdata[DW-1:32];
  assign loop_st_ram_wdata[31:0] = path_ram_en ? path_ram_wdata[31:0] :
                                   (clear_q ? 32'd0 : regs_cf_wdata);

  wire coef_unused = ^loop_st_ram_rdata[DW-1:32];

endmodule
