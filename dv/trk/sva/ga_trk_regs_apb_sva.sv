// =============================================================================
// ga_trk_regs_apb_sva.sv : register decode and access phase checks
// =============================================================================

module ga_trk_regs_apb_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [13:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic        regs_access,
    input logic        regs_write,
    input logic [24:0] regs_sels,
    input logic [ 4:0] regs_index,
    input logic [ 5:0] regs_st_chan,
    input logic        regs_ram_read
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  // Offsets are written out here from the interface datasheet, in the order
  // of regs_sels from bit 24 down to bit 2. Bits 1 and 0 are COEF and MEAS.
  // verilog_format: off
  localparam logic [22:0][13:0] R_SEL = '{
    14'h004, 14'h00C, 14'h010, 14'h014, 14'h018, 14'h01C, 14'h020, 14'h024,
    14'h028, 14'h02C, 14'h034, 14'h038, 14'h03C, 14'h040, 14'h044, 14'h048,
    14'h080, 14'h084, 14'h088, 14'h08C, 14'h090, 14'h094, 14'h098
  };
  // verilog_format: on

  function automatic logic sva_is_coef(logic [13:0] addr);
    return addr >= 14'h100 && addr < 14'h180 && addr[1:0] == 2'b00;
  endfunction

  function automatic logic sva_is_meas(logic [13:0] addr);
    return addr >= 14'h1000 && addr < 14'h1600 && addr[1:0] == 2'b00;
  endfunction

  logic [22:0] sva_sels;

  always_comb begin
    for (int i = 0; i < 23; i++) sva_sels[i] = (paddr == R_SEL[i]);
  end

  wire sva_coef_a = sva_is_coef(paddr);
  wire sva_meas_a = sva_is_meas(paddr);
  wire sva_ram_a = paddr == 14'h030 || paddr == 14'h034 || sva_meas_a;
  wire [5:0] sva_st_chan = paddr[12] ? paddr[10:5] : paddr[7:2];

  // ---------------------------------------------------------------------------
  // Registered decode
  // ---------------------------------------------------------------------------
  // The decode is registered from the setup phase, so in every access phase
  // it must match the address on the bus.
  a_access_rule :
  assert property (@(posedge clk) disable iff (!rst_n) regs_access |-> psel && penable);

  a_decode_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_access |-> regs_sels == {sva_sels, sva_coef_a, sva_meas_a});

  a_index_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_access |-> regs_index == paddr[6:2]);

  a_status_chan_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_access |-> regs_st_chan == sva_st_chan);

  a_select_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(regs_sels));

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  a_write_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) regs_write == (pready && pwrite));

  a_ram_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ram_read == (regs_access && !pwrite && sva_ram_a));

endmodule

bind ga_trk_regs ga_trk_regs_apb_sva u_apb_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pready       (pready),
    .regs_access  (regs_access),
    .regs_write   (regs_write),
    .regs_sels    ({
      regs_sel_ctrl,
      regs_sel_if_word,
      regs_sel_tic_lo,
      regs_sel_tic_hi,
      regs_sel_period,
      regs_sel_seq,
      regs_sel_irq_status,
      regs_sel_irq_enable,
      regs_sel_cmd_err,
      regs_sel_drop,
      regs_sel_rpt_hi,
      regs_sel_rpt_en_lo,
      regs_sel_rpt_en_hi,
      regs_sel_written_lo,
      regs_sel_written_hi,
      regs_sel_load,
      regs_sel_smp_lo,
      regs_sel_smp_hi,
      regs_sel_carr,
      regs_sel_code,
      regs_sel_frac,
      regs_sel_param,
      regs_sel_cmd,
      regs_sel_coef,
      regs_sel_meas
    }),
    .regs_index   (regs_index),
    .regs_st_chan (regs_st_chan),
    .regs_ram_read(regs_ram_read)
);
