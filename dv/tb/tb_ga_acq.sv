// =============================================================================
// tb_ga_acq.sv : top-level testbench of ga_acq
// =============================================================================

module tb_ga_acq;

  `include "ga_defs.vh"
  `include "ga_model_dpi.svh"
  `include "tb_top_common.svh"

  // ---------------------------------------------------------------------------
  // Instance
  // ---------------------------------------------------------------------------
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        irq;

  ga_acq dut (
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

  tb_port_sva u_port_sva (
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
  // Tests
  // ---------------------------------------------------------------------------
  // The tests are class methods because Verilator inlines module tasks at
  // every call, which gave one coroutine of 5 MB and a four-minute compile.
  `include "tb_env.svh"
  `include "tb_tests.svh"
  `include "tb_tests_search.svh"
  `include "tb_tests_control.svh"
  `include "tb_tests_agree.svh"
  `include "tb_tests_loss.svh"

  initial begin
    tb_tests_loss env;
    start_test("top_single_bin");
    env = new();
    env.run(test_name);
    finish_test();
  end

endmodule
