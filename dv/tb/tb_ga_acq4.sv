// =============================================================================
// tb_ga_acq4.sv : four ga_acq instances on one sample bus
// =============================================================================

// The accumulator probes of the shared tests look at instance 0.
`define TB_DUT g_lane[0].dut

module tb_ga_acq4;

  `include "ga_defs.vh"
  `include "ga_model_dpi.svh"
  `include "tb_top_common.svh"

  // ---------------------------------------------------------------------------
  // Instances
  // ---------------------------------------------------------------------------
  localparam integer LANES = 4;

  // One requester serves every instance. psel and penable go to the selected
  // instance only, and its completer outputs are returned to the requester.
  int         apb_target = 0;
  wire [31:0] inst_prdata                        [LANES];
  wire        inst_pready                        [LANES];
  wire        inst_pslverr                       [LANES];
  wire        inst_irq                           [LANES];

  wire [31:0] prdata = inst_prdata[apb_target];
  wire        pready = inst_pready[apb_target];
  wire        pslverr = inst_pslverr[apb_target];
  wire        irq = inst_irq[apb_target];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    wire lane_psel = psel && apb_target == lane;
    wire lane_penable = penable && apb_target == lane;

    ga_acq dut (
        .clk     (clk),
        .rst_n   (rst_n),
        .fe_valid(fe_valid),
        .fe_i    (fe_i),
        .fe_q    (fe_q),
        .fe_count(fe_count),
        .paddr   (paddr),
        .psel    (lane_psel),
        .penable (lane_penable),
        .pwrite  (pwrite),
        .pwdata  (pwdata),
        .prdata  (inst_prdata[lane]),
        .pready  (inst_pready[lane]),
        .pslverr (inst_pslverr[lane]),
        .irq     (inst_irq[lane])
    );

    tb_port_sva u_port_sva (
        .clk     (clk),
        .rst_n   (rst_n),
        .fe_valid(fe_valid),
        .fe_count(fe_count),
        .paddr   (paddr),
        .psel    (lane_psel),
        .penable (lane_penable),
        .pwrite  (pwrite),
        .pwdata  (pwdata),
        .prdata  (inst_prdata[lane]),
        .pready  (inst_pready[lane]),
        .pslverr (inst_pslverr[lane]),
        .irq     (inst_irq[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tb_env.svh"
  `include "tb_tests.svh"
  `include "tb_tests_search.svh"

  class tb_tests_four extends tb_tests_search;
    virtual function int lane_count();
      return LANES;
    endfunction

    virtual function void lane_select(int index);
      apb_target = index;
    endfunction

    virtual function bit lane_irq(int index);
      return inst_irq[index];
    endfunction
  endclass

  initial begin
    tb_tests_four env;
    start_test("top_four_same");
    env = new();
    env.run(test_name);
    finish_test();
  end

endmodule
