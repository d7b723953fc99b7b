// =============================================================================
// cover_points.sv : test plan cover points of ga_acq
// =============================================================================

module cover_points (
    input logic        clk,
    input logic        rst_sync_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        job_valid,
    input logic [ 5:0] job_bins,
    input logic [ 3:0] job_len,
    input logic        job_capture,
    input logic        seq_job_pop,
    input logic        seq_res_valid,
    input logic [ 1:0] seq_res_status,
    input logic        seq_res_detect,
    input logic        regs_res_ready,
    input logic        reg_abort,
    input logic        seq_abort,
    input logic        seq_abort_busy,
    input logic        seq_busy,
    input logic        cap_busy,
    input logic        cap_valid,
    input logic [ 3:0] cap_len,
    input logic        fft_busy,
    input logic        seq_fft_code,
    input logic        peak_busy
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // APB events
  // ---------------------------------------------------------------------------
  // verilog_format: off
  wire done        = psel && penable && pready;
  wire write_done  = done && pwrite;
  wire push_try    = write_done && paddr == GA_REG_JOB_PUSH;
  wire push_ok     = push_try && !pslverr;
  wire push_refuse = push_try && pslverr;
  wire pop_ok      = write_done && paddr == GA_REG_RES_POP && !pslverr;
  wire abort_write = write_done && paddr == GA_REG_CTRL && pwdata[0];
  wire irq_clear   = write_done && paddr == GA_REG_IRQ_STATUS && pwdata[GA_IRQ_RESULT];
  wire fe_write    = write_done && paddr >= GA_REG_FE_IF && paddr <= GA_REG_FE_QUANT;
  wire status_read = done && !pwrite && paddr == GA_REG_STATUS;
  wire res_read    = psel && penable && !pwrite && paddr >= GA_REG_RES_INFO &&
                     paddr <= GA_REG_RES_TAG_HI && paddr[1:0] == 2'b00;

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------
  // The staged fields and the counts are rebuilt from the APB side and the
  // unit handshakes, so that the refusal reasons can be told apart without
  // reaching into ga_regs.
  logic [5:0] staged_bins;
  logic [3:0] staged_len;
  logic [3:0] queued;
  logic       running;
  logic [4:0] results;

  wire  [5:0] credit_used = 6'(queued) + 6'(running) + 6'(results);
  // verilog_format: on

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      staged_bins <= '0;
      staged_len  <= '0;
      queued      <= '0;
      running     <= 1'b0;
      results     <= '0;
    end else begin
      if (write_done && paddr == GA_REG_JOB_SEARCH) begin
        staged_bins <= pwdata[5:0];
        staged_len  <= pwdata[11:8];
      end
      queued  <= queued + 4'(push_ok) - 4'(seq_job_pop);
      results <= results + 5'(regs_res_ready) - 5'(pop_ok);
      if (seq_job_pop) running <= 1'b1;
      else if (regs_res_ready) running <= 1'b0;
    end
  end

  // A cover point built on a wrong count would be worthless, so the counts
  // are held against every STATUS read.
  a_shadow_counts :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      status_read |-> prdata[11:8] == queued && prdata[16:12] == results &&
                      prdata[0] == (running || seq_busy));

  // ---------------------------------------------------------------------------
  // Derived conditions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  wire result_write = seq_res_valid && regs_res_ready;
  wire result_ok    = result_write && seq_res_status == GA_ST_OK;
  wire job_start    = seq_job_pop && !seq_abort_busy;
  wire job_searched = job_start && (job_capture || (cap_valid && cap_len >= job_len));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  c_abort_capture :
  cover property (@(posedge clk) rst_sync_n && seq_abort && cap_busy);
  c_abort_code :
  cover property (@(posedge clk) rst_sync_n && seq_abort && fft_busy && seq_fft_code);
  c_abort_corr :
  cover property (@(posedge clk) rst_sync_n && seq_abort && fft_busy && !seq_fft_code);
  c_abort_scan :
  cover property (@(posedge clk) rst_sync_n && seq_abort && peak_busy);
  c_abort_idle :
  cover property (@(posedge clk) rst_sync_n && seq_abort && !seq_busy && !job_valid);
  c_abort_flush :
  cover property (@(posedge clk) rst_sync_n && seq_job_pop && seq_abort_busy);
  c_abort_meets_take :
  cover property (@(posedge clk) rst_sync_n && abort_write && seq_job_pop);
  c_abort_blocks_take :
  cover property (@(posedge clk) rst_sync_n && reg_abort && job_valid && !seq_busy &&
                  !seq_abort_busy && !fft_busy && !peak_busy);
  c_abort_meets_result :
  cover property (@(posedge clk) rst_sync_n && reg_abort && seq_res_valid &&
                  seq_res_status == GA_ST_OK);
  c_abort_in_abort :
  cover property (@(posedge clk) rst_sync_n && abort_write && seq_abort_busy);

  // ---------------------------------------------------------------------------
  // Refused pushes and full queues
  // ---------------------------------------------------------------------------
  c_refuse_bins :
  cover property (@(posedge clk) rst_sync_n && push_refuse &&
                  (staged_bins == 6'd0 || 32'(staged_bins) > GA_BIN_MAX));
  c_refuse_len :
  cover property (@(posedge clk) rst_sync_n && push_refuse &&
                  (staged_len == 4'd0 || 32'(staged_len) > GA_CAP_MS_MAX));
  c_refuse_queue :
  cover property (@(posedge clk) rst_sync_n && push_refuse && 32'(queued) == GA_QUEUE_DEPTH);
  c_refuse_credit :
  cover property (@(posedge clk) rst_sync_n && push_refuse && 32'(credit_used) >= GA_CREDIT);
  c_refuse_abort :
  cover property (@(posedge clk) rst_sync_n && push_refuse && seq_abort_busy);
  c_queue_full :
  cover property (@(posedge clk) rst_sync_n && 32'(queued) == GA_QUEUE_DEPTH);
  c_credit_full :
  cover property (@(posedge clk) rst_sync_n && 32'(credit_used) == GA_CREDIT);

  // ---------------------------------------------------------------------------
  // Meeting requests
  // ---------------------------------------------------------------------------
  c_res_read_meets_write :
  cover property (@(posedge clk) rst_sync_n && res_read && regs_res_ready);
  c_pop_meets_write :
  cover property (@(posedge clk) rst_sync_n && pop_ok && regs_res_ready);
  c_push_meets_take :
  cover property (@(posedge clk) rst_sync_n && push_ok && seq_job_pop);
  c_irq_clear_meets_result :
  cover property (@(posedge clk) rst_sync_n && irq_clear && regs_res_ready);
  c_fe_write_in_capture :
  cover property (@(posedge clk) rst_sync_n && fe_write && cap_busy);

  // ---------------------------------------------------------------------------
  // Jobs and results
  // ---------------------------------------------------------------------------
  c_reuse_capture :
  cover property (@(posedge clk) rst_sync_n && job_start && !job_capture && cap_valid &&
                  cap_len >= job_len);
  c_no_capture :
  cover property (@(posedge clk) rst_sync_n && result_write &&
                  seq_res_status == GA_ST_NO_CAPTURE);
  c_aborted :
  cover property (@(posedge clk) rst_sync_n && result_write && seq_res_status == GA_ST_ABORTED);
  c_detect :
  cover property (@(posedge clk) rst_sync_n && result_ok && seq_res_detect);
  c_no_detect :
  cover property (@(posedge clk) rst_sync_n && result_ok && !seq_res_detect);
  c_bins_1 :
  cover property (@(posedge clk) rst_sync_n && job_searched && job_bins == 6'd1);
  c_bins_41 :
  cover property (@(posedge clk) rst_sync_n && job_searched && 32'(job_bins) == GA_BIN_MAX);
  c_len_1 :
  cover property (@(posedge clk) rst_sync_n && job_searched && job_len == 4'd1);
  c_len_8 :
  cover property (@(posedge clk) rst_sync_n && job_searched && 32'(job_len) == GA_CAP_MS_MAX);

endmodule

bind ga_acq cover_points u_cover_points (
    .clk           (clk),
    .rst_sync_n    (rst_sync_n),
    .paddr         (paddr),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pwdata        (pwdata),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .job_valid     (job_valid),
    .job_bins      (job_bins),
    .job_len       (job_len),
    .job_capture   (job_capture),
    .seq_job_pop   (seq_job_pop),
    .seq_res_valid (seq_res_valid),
    .seq_res_status(seq_res_status),
    .seq_res_detect(seq_res_detect),
    .regs_res_ready(regs_res_ready),
    .reg_abort     (reg_abort),
    .seq_abort     (seq_abort),
    .seq_abort_busy(seq_abort_busy),
    .seq_busy      (seq_busy),
    .cap_busy      (cap_busy),
    .cap_valid     (cap_valid),
    .cap_len       (cap_len),
    .fft_busy      (fft_busy),
    .seq_fft_code  (seq_fft_code),
    .peak_busy     (peak_busy)
);
