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
  // Reference state
  // ---------------------------------------------------------------------------
  // The block leaves reset on the second edge that samples rst_n high, so a
  // two-stage copy of the synchronizer tells when pready and irq may rise.
  // verilog_format: off
  localparam integer SLOW_WAIT_MAX = 6;
  localparam integer COEF_WAIT_MAX = GA_TRK_CF_WAIT_MAX;

  logic        rst_meta;
  logic        rst_done;
  logic        powered;
  logic [ 7:0] wait_count;
  logic        count_seen;
  logic [47:0] count_last;

  wire         access    = psel && penable;
  wire         meas_addr = paddr >= GA_TRK_R_MEAS && paddr < 14'h1600;
  wire         slow_addr = paddr == GA_TRK_R_RPT_LO || paddr == GA_TRK_R_RPT_HI || meas_addr;
  wire         slow_read = slow_addr && paddr[1:0] == 2'b00 && !pwrite;
  wire         coef_addr = paddr >= GA_TRK_R_COEF && paddr < 14'h180 && paddr[1:0] == 2'b00;
  // verilog_format: on

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_meta <= 1'b0;
      rst_done <= 1'b0;
    end else begin
      rst_meta <= 1'b1;
      rst_done <= rst_meta;
    end
  end

  always @(posedge clk) begin
    if (access && !pready) wait_count <= (wait_count == 8'd255) ? wait_count : wait_count + 8'd1;
    else wait_count <= 8'd0;
  end

  always @(posedge clk) begin
    if (fe_valid) begin
      count_seen <= 1'b1;
      count_last <= fe_count;
    end
  end

  // The first edge is not checked for reset outputs. A synchronizer that
  // powers up low gives the flops behind it no reset edge in simulation, so
  // they keep their random start value until this edge.
  always @(posedge clk) powered <= 1'b1;

  initial begin
    count_seen = 1'b0;
    wait_count = 8'd0;
    powered = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Requester rules
  // ---------------------------------------------------------------------------
  a_enable_with_select :
  assert property (@(posedge clk) penable |-> psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_hold_select :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access);
  a_hold_addr :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> $stable(paddr));
  a_hold_write :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> $stable(pwrite));
  a_hold_wdata :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready && pwrite |=> $stable(
      pwdata
  ));

  // ---------------------------------------------------------------------------
  // Completer rules
  // ---------------------------------------------------------------------------
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!powered) pslverr |-> access && pready);
  a_error_read_zero :
  assert property (@(posedge clk) access && pready && !pwrite && pslverr |-> prdata == 32'd0);
  a_ready_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && rst_done && !slow_read && !coef_addr |-> pready);
  a_slow_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pready && !coef_addr |-> wait_count < SLOW_WAIT_MAX);
  a_coef_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pready && coef_addr |-> wait_count < COEF_WAIT_MAX);
  a_ready_low_in_reset :
  assert property (@(posedge clk) powered && !rst_done |-> !pready);
  a_irq_low_in_reset :
  assert property (@(posedge clk) powered && !rst_done |-> !irq);
  a_irq_known :
  assert property (@(posedge clk) rst_done |-> !$isunknown(irq));
  a_outputs_known :
  assert property (@(posedge clk) rst_done && access |-> !$isunknown({pready, pslverr}));
  a_read_data_known :
  assert property (@(posedge clk) rst_done && access && pready && !pwrite |-> !$isunknown(prdata));

  // ---------------------------------------------------------------------------
  // Sample port
  // ---------------------------------------------------------------------------
  a_count_steps :
  assert property (@(posedge clk) fe_valid && count_seen |-> fe_count == count_last + 48'd1);

endmodule
