// =============================================================================
// ga_code_sva.sv : code unit stream and RAM port checks
// =============================================================================

module ga_code_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_abort,
    input logic        fft_code_start,
    input logic        code_smp_valid,
    input logic        fft_code_wr_en,
    input logic [ 9:0] fft_code_wr_addr,
    input logic        fft_code_exp_valid,
    input logic [ 6:0] fft_code_exp,
    input logic        fft_code_rd_en,
    input logic [47:0] code_rd_data,
    input logic [ 6:0] code_exp
);

  localparam int ROWS = 1024;
  localparam int BEATS = 1024;
  localparam int ABORT_CYCLES = 4;

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // State before the first reset is random in simulation, so the checks
  // start with the first reset rather than at time zero.
  logic sva_reset_seen = 1'b0;
  logic sva_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_reset_seen <= 1'b1;
    end
  end

  assign sva_rst_n = rst_n & sva_reset_seen;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  logic [ROWS-1:0] sva_row_written;
  logic [     2:0] sva_abort_win;
  logic            sva_stream;
  logic [    10:0] sva_beats;
  logic            sva_rd_d1;
  logic            sva_rd_d2;
  logic [    47:0] sva_rd_data_d1;
  logic            sva_exp_valid_d1;
  logic [     6:0] sva_exp_in_d1;
  logic [     6:0] sva_exp_out_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_rd_d1        <= 1'b0;
      sva_rd_d2        <= 1'b0;
      sva_exp_valid_d1 <= 1'b0;
    end else begin
      sva_rd_d1        <= fft_code_rd_en;
      sva_rd_d2        <= sva_rd_d1;
      sva_exp_valid_d1 <= fft_code_exp_valid;
    end
  end

  always_ff @(posedge clk) begin
    sva_rd_data_d1 <= code_rd_data;
    sva_exp_in_d1  <= fft_code_exp;
    sva_exp_out_d1 <= code_exp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_row_written <= '0;
    end else if (seq_abort) begin
      sva_row_written <= '0;
    end else if (fft_code_wr_en) begin
      sva_row_written[fft_code_wr_addr] <= 1'b1;
    end
  end

  // An abort leaves the spectrum undefined. ga_fft may still read for a few
  // cycles after the abort, so those cycles are tracked as a window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_abort_win <= '0;
    end else if (seq_abort) begin
      sva_abort_win <= ABORT_CYCLES;
    end else if (sva_abort_win != 0) begin
      sva_abort_win <= sva_abort_win - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_stream <= 1'b0;
      sva_beats  <= '0;
    end else if (seq_abort) begin
      sva_stream <= 1'b0;
      sva_beats  <= '0;
    end else if (fft_code_start) begin
      sva_stream <= 1'b1;
      sva_beats  <= '0;
    end else if (code_smp_valid) begin
      sva_stream <= (sva_beats != BEATS - 1);
      sva_beats  <= sva_beats + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  a_code_rd_wr_apart :
  assert property (@(posedge clk) disable iff (!sva_rst_n) !(fft_code_rd_en && fft_code_wr_en));

  a_code_rd_after_spectrum :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
    !fft_code_rd_en || (&sva_row_written) || sva_abort_win != 0);

  a_code_rd_data_holds :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
    sva_rd_d2 || code_rd_data == sva_rd_data_d1);

  // ---------------------------------------------------------------------------
  // Sample stream
  // ---------------------------------------------------------------------------
  a_code_smp_in_stream :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
    !code_smp_valid || (sva_stream && sva_beats < BEATS));

  a_code_smp_no_gap :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
    !sva_stream || sva_beats == 0 || code_smp_valid || seq_abort || fft_code_start);

  // ---------------------------------------------------------------------------
  // Exponent
  // ---------------------------------------------------------------------------
  a_code_exp_holds :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
    sva_exp_valid_d1 || code_exp == sva_exp_out_d1);

  a_code_exp_latched :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
    !sva_exp_valid_d1 || code_exp == sva_exp_in_d1);

endmodule

bind ga_code ga_code_sva u_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_abort         (seq_abort),
    .fft_code_start    (fft_code_start),
    .code_smp_valid    (code_smp_valid),
    .fft_code_wr_en    (fft_code_wr_en),
    .fft_code_wr_addr  (fft_code_wr_addr),
    .fft_code_exp_valid(fft_code_exp_valid),
    .fft_code_exp      (fft_code_exp),
    .fft_code_rd_en    (fft_code_rd_en),
    .code_rd_data      (code_rd_data),
    .code_exp          (code_exp)
);
