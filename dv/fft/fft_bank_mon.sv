// =============================================================================
// fft_bank_mon.sv : bank access order monitor for ga_fft
// =============================================================================

module fft_bank_mon #(
    parameter int AW = 9
) (
    input  logic          clk,
    input  logic          prg_start,
    input  logic          prg_stop,
    input  logic          write_closed,
    input  logic          en0,
    input  logic          we0,
    input  logic [AW-1:0] addr0,
    input  logic          en1,
    input  logic          we1,
    input  logic [AW-1:0] addr1,
    output int            checks,
    output int            errors
);

  localparam int ROWS = 1 << AW;

  bit armed;
  bit written[2][ROWS];
  int fill;

  initial begin
    armed  = 1'b0;
    fill   = 0;
    checks = 0;
    errors = 0;
  end

  function automatic void report(string what);
    errors++;
    if (errors <= 10) $display("ERROR  bank monitor  %s", what);
  endfunction

  // The first writing pass (P0 or the code load) fills every row of both
  // banks before any read is allowed, because a pass starts only after the
  // previous pass has written its last word.
  function automatic void access (int bank, logic we, logic [AW-1:0] addr);
    checks++;
    if (we) begin
      if (write_closed)
        report($sformatf("bank %0d row %0d written after the last writing pass", bank, addr));
      if (!written[bank][addr]) begin
        written[bank][addr] = 1'b1;
        fill++;
      end
    end else begin
      if (!written[bank][addr])
        report($sformatf("bank %0d row %0d read before it was written", bank, addr));
      else if (fill < 2 * ROWS)
        report($sformatf(
               "bank %0d row %0d read before the first pass wrote every row (%0d of %0d)",
               bank,
               addr,
               fill,
               2 * ROWS
               ));
    end
  endfunction

  always @(posedge clk) begin
    if (prg_start) begin
      armed = 1'b1;
      fill  = 0;
      foreach (written[b, r]) written[b][r] = 1'b0;
    end else if (prg_stop) begin
      armed = 1'b0;
    end else if (armed) begin
      if (en0) access (0, we0, addr0);
      if (en1) access (1, we1, addr1);
    end
  end

endmodule
