// =============================================================================
// ga_peak_sva.sv : peak search protocol and invariant checks
// =============================================================================

module ga_peak_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_abort,
    input logic        seq_scan_start,
    input logic        peak_busy,
    input logic        peak_done,
    input logic        peak_rd_en,
    input logic [ 8:0] peak_rd_addr,
    input logic        peak_pass2,
    input logic [17:0] peak_scan_p1,
    input logic [10:0] peak_scan_phase
);

  `include "ga_defs.vh"

  localparam integer ROWS = 1 << GA_ACC_AW;

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  logic [GA_IDX_W:0] sva_reads;
  logic [       4:1] sva_abort_hist;
  logic [       3:1] sva_start_hist;
  logic              sva_busy_d1;
  logic              sva_done_d1;
  logic              sva_rd_en_d1;
  logic [       8:0] sva_rd_addr_d1;
  logic              sva_pass2_d1;
  logic [      17:0] sva_scan_p1_d1;
  logic [      10:0] sva_scan_phase_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_reads         <= '0;
      sva_abort_hist    <= '0;
      sva_start_hist    <= '0;
      sva_busy_d1       <= 1'b0;
      sva_done_d1       <= 1'b0;
      sva_rd_en_d1      <= 1'b0;
      sva_rd_addr_d1    <= '0;
      sva_pass2_d1      <= 1'b0;
      sva_scan_p1_d1    <= '0;
      sva_scan_phase_d1 <= '0;
    end else begin
      if (seq_scan_start && !peak_busy) begin
        sva_reads <= '0;
      end else if (peak_rd_en) begin
        sva_reads <= sva_reads + 1'b1;
      end
      sva_abort_hist    <= {sva_abort_hist[3:1], seq_abort};
      sva_start_hist    <= {sva_start_hist[2:1], seq_scan_start};
      sva_busy_d1       <= peak_busy;
      sva_done_d1       <= peak_done;
      sva_rd_en_d1      <= peak_rd_en;
      sva_rd_addr_d1    <= peak_rd_addr;
      sva_pass2_d1      <= peak_pass2;
      sva_scan_p1_d1    <= peak_scan_p1;
      sva_scan_phase_d1 <= peak_scan_phase;
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_scan_start && peak_busy));

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !peak_done || peak_busy);

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(peak_done && sva_done_d1));

  a_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      peak_busy || !sva_busy_d1 || sva_done_d1 || sva_abort_hist[1]);

  a_done_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(peak_done && sva_abort_hist[1]));

  // A start within the 4 cycles after an abort may raise busy again.
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(peak_busy && sva_abort_hist[4]) || (sva_start_hist != '0));

  // ---------------------------------------------------------------------------
  // Accumulator reads
  // ---------------------------------------------------------------------------
  a_rd_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !peak_rd_en || peak_busy);

  a_rd_range :
  assert property (@(posedge clk) disable iff (!rst_n) !peak_rd_en || (int'(peak_rd_addr) < ROWS));

  a_rd_first_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !peak_rd_en || sva_rd_en_d1 || (peak_rd_addr == '0));

  a_rd_next_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(peak_rd_en && sva_rd_en_d1) || (peak_rd_addr == sva_rd_addr_d1 + 1'b1));

  a_rd_count :
  assert property (@(posedge clk) disable iff (!rst_n) !peak_done || (int'(sva_reads) == 2 * ROWS));

  // ---------------------------------------------------------------------------
  // Scan state
  // ---------------------------------------------------------------------------
  // The exclusion window and the bin order both use phase1 and peak1 while
  // pass 2 runs, so neither may move then.
  a_pass1_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(peak_pass2 && sva_pass2_d1) ||
      ((peak_scan_p1 == sva_scan_p1_d1) && (peak_scan_phase == sva_scan_phase_d1)));

endmodule

bind ga_peak ga_peak_sva u_ga_peak_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_abort      (seq_abort),
    .seq_scan_start (seq_scan_start),
    .peak_busy      (peak_busy),
    .peak_done      (peak_done),
    .peak_rd_en     (peak_rd_en),
    .peak_rd_addr   (peak_rd_addr),
    .peak_pass2     (peak_pass2),
    .peak_scan_p1   (peak_scan_p1),
    .peak_scan_phase(peak_scan_phase)
);
