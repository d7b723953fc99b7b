// =============================================================================
// tb_port_sva.sv : APB3 and sample port checks of ga_acq
// =============================================================================

module tb_port_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        fe_valid,
    input wire [47:0] fe_count,
    input wire [11:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr,
    input wire        irq
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // APB3 port
  // ---------------------------------------------------------------------------
  // Only RES_* reads may insert wait states, up to 4 of them.
  // verilog_format: off
  wire res_addr = paddr >= GA_REG_RES_INFO && paddr <= GA_REG_RES_POP && paddr[1:0] == 2'b00;
  wire res_read = res_addr && !pwrite;
  // verilog_format: on

  tb_apb_sva #(
      .ADDR_WIDTH(12)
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
      .slow      (res_read),
      .wait_limit(8'd4)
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
