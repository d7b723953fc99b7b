// =============================================================================
// ga_capture_sva.sv : capture memory and replay assertions
// =============================================================================

module ga_capture_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_cap_start,
    input logic [ 3:0] seq_cap_len,
    input logic        seq_abort,
    input logic        cap_done,
    input logic        cap_valid,
    input logic [ 3:0] cap_len,
    input logic        cap_busy,
    input logic        cap_fe_run,
    input logic        fe_smp_valid,
    input logic [ 2:0] seq_cell_ms,
    input logic [31:0] seq_cell_freq,
    input logic        fft_rep_start,
    input logic        cap_rep_valid,
    input logic        ram_en,
    input logic        ram_we,
    input logic [11:0] ram_addr,
    input logic        cap_wr_go,
    input logic        rep_rd_go,
    input logic        rep_run_q,
    input logic        rep_beat_pre_q,
    input logic        rep_beat_s0
);

  localparam int SMP_PER_MS = 2048;
  localparam int BEATS = 1024;
  localparam int WORDS = 4096;
  localparam int MS_LSB = 9;

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------
  // A word counts as written once a write reaches it after the last capture
  // start. An abort during a capture invalidates the whole capture. A write
  // that reaches the RAM on the cycle after a start or abort was asked for
  // before it, so it carries the old capture and is not counted.
  logic [WORDS-1:0] sva_written;
  int unsigned      sva_smp_cnt;
  int unsigned      sva_beat_cnt;
  logic [     31:0] sva_freq_q;
  logic             sva_clear_q;

  wire              sva_rd = ram_en && !ram_we;
  wire              sva_wr = ram_en && ram_we;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_written  <= '0;
      sva_smp_cnt  <= 0;
      sva_beat_cnt <= BEATS;
      sva_freq_q   <= '0;
      sva_clear_q  <= 1'b0;
    end else begin
      sva_freq_q  <= seq_cell_freq;
      sva_clear_q <= seq_cap_start || (seq_abort && cap_busy);

      if (seq_cap_start || (seq_abort && cap_busy)) begin
        sva_written <= '0;
      end else if (sva_wr && !sva_clear_q) begin
        sva_written[ram_addr] <= 1'b1;
      end

      if (seq_cap_start) begin
        sva_smp_cnt <= 0;
      end else if (fe_smp_valid && cap_fe_run) begin
        sva_smp_cnt <= sva_smp_cnt + 1;
      end

      if (fft_rep_start) begin
        sva_beat_cnt <= 0;
      end else if (cap_rep_valid && sva_beat_cnt < BEATS) begin
        sva_beat_cnt <= sva_beat_cnt + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture RAM use
  // ---------------------------------------------------------------------------
  a_no_read_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) !(sva_rd && cap_busy));

  // The macro inputs are registered, so a write reaches the RAM one cycle
  // after the capture asked for it.
  a_no_write_outside_capture :
  assert property (@(posedge clk) disable iff (!rst_n) !sva_wr || $past(cap_busy));

  a_no_read_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !(rep_rd_go && cap_wr_go));

  a_read_inside_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sva_rd || (cap_valid && ({1'b0, ram_addr[11:MS_LSB]} < cap_len)));

  a_read_written_word :
  assert property (@(posedge clk) disable iff (!rst_n) !sva_rd || sva_written[ram_addr]);

  // ---------------------------------------------------------------------------
  // Capture control
  // ---------------------------------------------------------------------------
  a_run_only_capturing :
  assert property (@(posedge clk) disable iff (!rst_n) !cap_fe_run || cap_busy);

  a_busy_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_busy && cap_valid));

  a_done_sets_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !cap_done || (cap_valid && !cap_busy));

  a_done_sample_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cap_done || (sva_smp_cnt == SMP_PER_MS * cap_len));

  a_len_only_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cap_valid || (cap_len == 4'd0));

  a_len_request_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_cap_start || ((seq_cap_len >= 4'd1) && (seq_cap_len <= 4'd8)));

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  a_beats_per_start :
  assert property (@(posedge clk) disable iff (!rst_n) !cap_rep_valid || (sva_beat_cnt < BEATS));

  a_replay_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fft_rep_start || (cap_valid && ({1'b0, seq_cell_ms} < cap_len)));

  a_replay_freq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rep_run_q || rep_beat_pre_q || rep_beat_s0) || (seq_cell_freq == sva_freq_q));

endmodule

bind ga_capture ga_capture_sva u_ga_capture_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_cap_start (seq_cap_start),
    .seq_cap_len   (seq_cap_len),
    .seq_abort     (seq_abort),
    .cap_done      (cap_done),
    .cap_valid     (cap_valid),
    .cap_len       (cap_len),
    .cap_busy      (cap_busy),
    .cap_fe_run    (cap_fe_run),
    .fe_smp_valid  (fe_smp_valid),
    .seq_cell_ms   (seq_cell_ms),
    .seq_cell_freq (seq_cell_freq),
    .fft_rep_start (fft_rep_start),
    .cap_rep_valid (cap_rep_valid),
    .ram_en        (ram_en_q),
    .ram_we        (ram_we_q),
    .ram_addr      (ram_addr_q),
    .cap_wr_go     (cap_wr_go),
    .rep_rd_go     (rep_rd_go),
    .rep_run_q     (rep_run_q),
    .rep_beat_pre_q(rep_beat_pre_q),
    .rep_beat_s0   (rep_beat_s0)
);
