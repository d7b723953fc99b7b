// =============================================================================
// tb_ga_trk.sv : top-level testbench of ga_trk
// =============================================================================

module tb_ga_trk;

  `include "ga_trk_defs.vh"
  `include "ga_trk_model_dpi.svh"

  // ---------------------------------------------------------------------------
  // Clock and requester ports
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam real CLK_HALF_NS = 7.637;
  localparam real DRIVE_DELAY = 1.0;
  // verilog_format: on

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        fe_valid = 1'b0;
  logic [ 1:0] fe_i = 2'd0;
  logic [ 1:0] fe_q = 2'd0;
  logic [47:0] fe_count = 48'd0;
  logic [13:0] paddr = 14'd0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [31:0] pwdata = 32'd0;

  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;

  always #(CLK_HALF_NS) clk = ~clk;

  // Power-on reset falls 1 ns after time zero, so flops reset by rst_n see
  // an edge before the first clock.
  initial #(DRIVE_DELAY) rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // Instances
  // ---------------------------------------------------------------------------
  ga_trk u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .fe_valid(fe_valid),
      .fe_i    (fe_i),
      .fe_q    (fe_q),
      .fe_count(fe_count),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .irq     (irq)
  );

  tb_trk_port_sva u_port_sva (
      .clk     (clk),
      .rst_n   (rst_n),
      .fe_valid(fe_valid),
      .fe_count(fe_count),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .irq     (irq)
  );

  // ---------------------------------------------------------------------------
  // Environment and tests
  // ---------------------------------------------------------------------------
  // Tests are class methods, because Verilator inlines module tasks at every
  // call and the coroutines grow large.
  `include "tb_trk_env.svh"
  `include "tb_trk_tests.svh"
  `include "tb_trk_tests_err.svh"
  `include "tb_trk_tests_cov.svh"
  `include "tb_trk_tests_mut.svh"
  `include "tb_trk_tests_gap.svh"
  `include "tb_trk_tests_held.svh"

  initial begin
    trk_tests_held tests;
    start_test("trk_single");
    tests = new();
    tests.reset_dut(6);
    tests.run(test_name);
    tests.end_checks();
    finish_test();
  end

endmodule
