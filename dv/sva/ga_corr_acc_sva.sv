// =============================================================================
// ga_corr_acc_sva.sv : accumulator pass and RAM port checks
// =============================================================================

module ga_corr_acc_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       seq_abort,
    input logic       fft_p20_start,
    input logic       fft_out_valid,
    input logic [9:0] fft_out_idx,
    input logic       acc_p20_done,
    input logic       seq_peak_grant,
    input logic       peak_rd_en,
    input logic       acc_rmw_rd,
    input logic       acc_rmw_wr,
    input logic       acc_ram_en,
    input logic       acc_ram_we,
    input logic [8:0] acc_ram_addr
);

  localparam int ROWS = 512;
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
  // An abort leaves the rows undefined. A unit may still drive its stream
  // or read for a few cycles after the abort, so those cycles are tracked
  // as a window.
  logic [ROWS-1:0] sva_row_written;
  logic            sva_p20;
  logic [    10:0] sva_beats;
  logic [     2:0] sva_abort_win;
  logic [     2:0] sva_requests;

  assign sva_requests = {acc_rmw_rd, acc_rmw_wr, seq_peak_grant && peak_rd_en};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_row_written <= '0;
    end else if (seq_abort) begin
      sva_row_written <= '0;
    end else if (acc_ram_en && acc_ram_we) begin
      sva_row_written[acc_ram_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_p20       <= 1'b0;
      sva_beats     <= '0;
      sva_abort_win <= '0;
    end else if (seq_abort) begin
      sva_p20       <= 1'b0;
      sva_beats     <= '0;
      sva_abort_win <= ABORT_CYCLES;
    end else begin
      if (sva_abort_win != 0) begin
        sva_abort_win <= sva_abort_win - 1'b1;
      end
      if (fft_p20_start) begin
        sva_p20   <= 1'b1;
        sva_beats <= '0;
      end else begin
        if (acc_p20_done) begin
          sva_p20 <= 1'b0;
        end
        if (fft_out_valid && sva_p20) begin
          sva_beats <= sva_beats + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  a_acc_valid_in_pass :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
    !fft_out_valid || (sva_p20 && sva_beats < BEATS) || sva_abort_win != 0);

  a_acc_idx_in_order :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
    !fft_out_valid || !sva_p20 || fft_out_idx == sva_beats[9:0]);

  a_acc_valid_no_gap :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
    !sva_p20 || sva_beats == 0 || sva_beats == BEATS || fft_out_valid || seq_abort);

  a_acc_done_after_pass :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
    !acc_p20_done || (sva_p20 && sva_beats == BEATS));

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  a_acc_no_peak_in_p20 :
  assert property (@(posedge clk) disable iff (!sva_rst_n) !(peak_rd_en && sva_p20));

  a_acc_one_access :
  assert property (@(posedge clk) disable iff (!sva_rst_n) $onehot0(sva_requests));

  a_acc_rd_written :
  assert property (@(posedge clk) disable iff (!sva_rst_n)
    !(acc_ram_en && !acc_ram_we && !sva_row_written[acc_ram_addr]) || sva_abort_win != 0);

endmodule

bind ga_corr_acc ga_corr_acc_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_abort     (seq_abort),
    .fft_p20_start (fft_p20_start),
    .fft_out_valid (fft_out_valid),
    .fft_out_idx   (fft_out_idx),
    .acc_p20_done  (acc_p20_done),
    .seq_peak_grant(seq_peak_grant),
    .peak_rd_en    (peak_rd_en),
    .acc_rmw_rd    (acc_rmw_rd),
    .acc_rmw_wr    (acc_rmw_wr),
    .acc_ram_en    (acc_ram_en),
    .acc_ram_we    (acc_ram_we),
    .acc_ram_addr  (acc_ram_addr)
);
