// =============================================================================
// tb_trk_port_sva.sv : APB3 and sample port checks of ga_trk
// =============================================================================

module tb_trk_port_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        fe_valid,
    input wire [47:0] fe_count,
    input wire [13:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr,
    input wire        irq
);

  `include "ga_trk_defs.vh"

  // ---------------------------------------------------------------------------
  // APB3 port
  // ---------------------------------------------------------------------------
  // Report and measurement reads wait for the RAM port, and COEF accesses
  // for the loop engine's coefficient port.
  // verilog_format: off
  localparam integer SLOW_WAIT_MAX = 6;
  localparam integer COEF_WAIT_MAX = GA_TRK_CF_WAIT_MAX;

  wire meas_addr = paddr >= GA_TRK_R_MEAS && paddr < 14'h1600;
  wire slow_addr = paddr == GA_TRK_R_RPT_LO || paddr == GA_TRK_R_RPT_HI || meas_addr;
  wire slow_read = slow_addr && paddr[1:0] == 2'b00 && !pwrite;
  wire coef_addr = paddr >= GA_TRK_R_COEF && paddr < 14'h180 && paddr[1:0] == 2'b00;
  // verilog_format: on

  tb_apb_sva #(
      .ADDR_WIDTH(14)
  ) u_apb_sva (
      .clk       (clk),
      .rst_n     (rst_n),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq),
      .slow      (slow_read || coef_addr),
      .wait_limit(coef_addr ? 8'(COEF_WAIT_MAX) : 8'(SLOW_WAIT_MAX))
  );

  // ---------------------------------------------------------------------------
  // Sample port
  // ---------------------------------------------------------------------------
  logic        count_seen;
  logic [47:0] count_last;

  always @(posedge clk) begin
    if (fe_valid) begin
      count_seen <= 1'b1;
      count_last <= fe_count;
    end
  end

  initial count_seen = 1'b0;

  a_count_steps :
  assert property (@(posedge clk) fe_valid && count_seen |-> fe_count == count_last + 48'd1);

endmodule
