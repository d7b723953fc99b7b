// =============================================================================
// ga_fft_formal.sv : transform engine with free inputs for the bank proof
// =============================================================================

module ga_fft_formal #(
    parameter integer LOG2N = 5
) (
    input wire        clk,
    input wire        seq_fft_start,
    input wire        seq_fft_code,
    input wire        seq_abort,
    input wire        seq_p20_grant,
    input wire        cap_rep_valid,
    input wire [15:0] cap_rep_a_re,
    input wire [15:0] cap_rep_a_im,
    input wire [15:0] cap_rep_b_re,
    input wire [15:0] cap_rep_b_im,
    input wire        code_smp_valid,
    input wire [ 1:0] code_smp,
    input wire [47:0] code_rd_data,
    input wire [ 6:0] code_exp
);

  // Reset in the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  // Every input is free. The engine ignores a start while busy, so no rule of
  // the sequencer is assumed.
  wire             fft_busy;
  wire             fft_done;
  wire             fft_pass_done;
  wire [      5:0] fft_pass_id;
  wire             fft_rep_start;
  wire             fft_code_start;
  wire             fft_code_wr_en;
  wire [LOG2N-2:0] fft_code_wr_addr;
  wire [     47:0] fft_code_wr_data;
  wire             fft_code_exp_valid;
  wire [      6:0] fft_code_exp;
  wire             fft_code_rd_en;
  wire [LOG2N-2:0] fft_code_rd_addr;
  wire             fft_p20_start;
  wire [      6:0] fft_cell_exp;
  wire             fft_out_valid;
  wire [LOG2N-2:0] fft_out_idx;
  wire [     15:0] fft_out_a_re;
  wire [     15:0] fft_out_a_im;
  wire [     15:0] fft_out_b_re;
  wire [     15:0] fft_out_b_im;

  ga_fft #(
      .LOG2N(LOG2N)
  ) u_fft (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_fft_start     (seq_fft_start),
      .seq_fft_code      (seq_fft_code),
      .seq_abort         (seq_abort),
      .seq_p20_grant     (seq_p20_grant),
      .fft_busy          (fft_busy),
      .fft_done          (fft_done),
      .fft_pass_done     (fft_pass_done),
      .fft_pass_id       (fft_pass_id),
      .fft_rep_start     (fft_rep_start),
      .cap_rep_valid     (cap_rep_valid),
      .cap_rep_a_re      (cap_rep_a_re),
      .cap_rep_a_im      (cap_rep_a_im),
      .cap_rep_b_re      (cap_rep_b_re),
      .cap_rep_b_im      (cap_rep_b_im),
      .fft_code_start    (fft_code_start),
      .code_smp_valid    (code_smp_valid),
      .code_smp          (code_smp),
      .fft_code_wr_en    (fft_code_wr_en),
      .fft_code_wr_addr  (fft_code_wr_addr),
      .fft_code_wr_data  (fft_code_wr_data),
      .fft_code_exp_valid(fft_code_exp_valid),
      .fft_code_exp      (fft_code_exp),
      .fft_code_rd_en    (fft_code_rd_en),
      .fft_code_rd_addr  (fft_code_rd_addr),
      .code_rd_data      (code_rd_data),
      .code_exp          (code_exp),
      .fft_p20_start     (fft_p20_start),
      .fft_cell_exp      (fft_cell_exp),
      .fft_out_valid     (fft_out_valid),
      .fft_out_idx       (fft_out_idx),
      .fft_out_a_re      (fft_out_a_re),
      .fft_out_a_im      (fft_out_a_im),
      .fft_out_b_re      (fft_out_b_re),
      .fft_out_b_im      (fft_out_b_im)
  );

  // ---------------------------------------------------------------------------
  // Reachability covers
  // ---------------------------------------------------------------------------
  // Each cover task is built with one of the defines below. The program tasks
  // drive the engine at full rate, so their traces are the shortest programs.
  localparam integer WORDS = 1 << (LOG2N - 1);
  localparam [5:0] PASS_MID = LOG2N - 1;
  localparam [5:0] PASS_LAST = 2 * LOG2N - 2;
  localparam [5:0] PASS_LOAD = 6'd32;
  localparam [5:0] PASS_CODE_LAST = 6'd32 + LOG2N;
  localparam [2:0] ST_RUN = 3'd2;

  wire bank_write = u_fft.bank0_wr || u_fft.bank1_wr;
  wire reading = (u_fft.ctl_state == ST_RUN);
  wire cross_access = (u_fft.bank0_rd && u_fft.bank1_wr) || (u_fft.bank1_rd && u_fft.bank0_wr);
  wire plain_pass = (fft_pass_id != 6'd0) && (fft_pass_id != PASS_MID) &&
                    (fft_pass_id != PASS_LAST) && (fft_pass_id != PASS_LOAD) &&
                    (fft_pass_id != PASS_CODE_LAST);

  genvar pass;

`ifdef GA_COVER_CORR
  always @(posedge clk) begin
    if (rst_n) begin
      corr_no_abort : assume (!seq_abort);
      corr_start : assume (seq_fft_start && !seq_fft_code);
      corr_beats : assume (cap_rep_valid);
      corr_grant : assume (seq_p20_grant);

      corr_program_done : cover (fft_done);
    end
  end

  generate
    for (pass = 0; pass <= PASS_LAST; pass = pass + 1) begin : g_corr_pass
      always @(posedge clk) begin
        if (rst_n) begin
          done : cover (fft_pass_done && fft_pass_id == pass);
        end
      end
    end

    // P10 writes fall between its reads from 8 words on. Plain reads and
    // writes share a cycle only once a read phase outlasts the pipeline,
    // which takes 16 words.
    if (WORDS >= 8) begin : g_corr_p10_interleave
      always @(posedge clk) begin
        if (rst_n) begin
          write_in_run : cover (bank_write && reading && fft_pass_id == PASS_MID);
        end
      end
    end

    if (WORDS >= 16) begin : g_corr_plain_cross
      always @(posedge clk) begin
        if (rst_n) begin
          plain_cross : cover (cross_access && plain_pass);
        end
      end
    end
  endgenerate
`endif

`ifdef GA_COVER_CODE
  always @(posedge clk) begin
    if (rst_n) begin
      code_no_abort : assume (!seq_abort);
      code_start : assume (seq_fft_start && seq_fft_code);
      code_samples : assume (code_smp_valid);

      code_program_done : cover (fft_code_exp_valid);
    end
  end

  generate
    for (pass = PASS_LOAD; pass <= PASS_CODE_LAST; pass = pass + 1) begin : g_code_pass
      always @(posedge clk) begin
        if (rst_n) begin
          done : cover (fft_pass_done && fft_pass_id == pass);
        end
      end
    end

    if (WORDS >= 16) begin : g_code_plain_cross
      always @(posedge clk) begin
        if (rst_n) begin
          plain_cross : cover (cross_access && plain_pass);
        end
      end
    end
  endgenerate
`endif

`ifdef GA_COVER_STREAM
  // Free inputs: streams with gaps, and a pass completed after an abort
  reg  p0_gap_seen = 1'b0;
  reg  load_gap_seen = 1'b0;
  reg  abort_seen = 1'b0;

  wire stream_gap = u_fft.ctl_stream && (u_fft.ctl_rd_cnt != 0);

  always @(posedge clk) begin
    if (stream_gap && !u_fft.ctl_code && !cap_rep_valid) p0_gap_seen <= 1'b1;
    if (stream_gap && u_fft.ctl_code && !code_smp_valid) load_gap_seen <= 1'b1;
    if (fft_busy && seq_abort) abort_seen <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p0_gap_done : cover (p0_gap_seen && fft_pass_done && fft_pass_id == 6'd0);
      load_gap_done : cover (load_gap_seen && fft_pass_done && fft_pass_id == PASS_LOAD);
      abort_then_done : cover (abort_seen && fft_pass_done);
    end
  end
`endif

endmodule
