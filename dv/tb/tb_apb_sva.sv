// =============================================================================
// tb_apb_sva.sv : APB3 protocol checker shared by both testbenches
// =============================================================================

module tb_apb_sva #(
    parameter integer ADDR_WIDTH = 12
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [ADDR_WIDTH-1:0] paddr,
    input wire                  psel,
    input wire                  penable,
    input wire                  pwrite,
    input wire [          31:0] pwdata,
    input wire [          31:0] prdata,
    input wire                  pready,
    input wire                  pslverr,
    input wire                  irq,
    input wire                  slow,
    input wire [           7:0] wait_limit
);

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // The block leaves reset on the second edge that samples rst_n high, so a
  // two-stage copy of the synchronizer tells when pready and irq may rise.
  // verilog_format: off
  logic       rst_meta;
  logic       rst_done;
  logic       powered;
  logic [7:0] wait_count;

  wire        access = psel && penable;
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
    if (access && !pready) wait_count <= (wait_count == 8'hFF) ? wait_count : wait_count + 8'd1;
    else wait_count <= 8'd0;
  end

  // The first edge is not checked for reset outputs. A synchronizer that
  // powers up low gives the flops behind it no reset edge in simulation, so
  // they keep their random start value until this edge.
  always @(posedge clk) powered <= 1'b1;

  initial begin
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
  assert property (@(posedge clk) disable iff (!rst_n) access && rst_done && !slow |-> pready);
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |-> wait_count < wait_limit);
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

endmodule
