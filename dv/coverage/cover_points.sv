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
    input logic [ 7:0] job_thresh,
    input logic        job_capture,
    input logic        seq_job_pop,
    input logic        seq_res_valid,
    input logic [ 1:0] seq_res_status,
    input logic        seq_res_detect,
    input logic [17:0] seq_res_peak1,
    input logic [17:0] seq_res_peak2,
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
  logic [7:0] running_thresh;

  wire  [5:0] credit_used = 6'(queued) + 6'(running) + 6'(results);
  // verilog_format: on

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      staged_bins    <= '0;
      staged_len     <= '0;
      queued         <= '0;
      running        <= 1'b0;
      results        <= '0;
      running_thresh <= '0;
    end else begin
      if (write_done && paddr == GA_REG_JOB_SEARCH) begin
        staged_bins <= pwdata[5:0];
        staged_len  <= pwdata[11:8];
      end
      queued  <= queued + 4'(push_ok) - 4'(seq_job_pop);
      results <= results + 5'(regs_res_ready) - 5'(pop_ok);
      if (seq_job_pop) running <= 1'b1;
      else if (regs_res_ready) running <= 1'b0;
      if (seq_job_pop) running_thresh <= job_thresh;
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
  wire thresh_max   = running_thresh == 8'd255;
  wire thresh_zero  = running_thresh == 8'd0;
  wire [25:0] ratio_lhs = {seq_res_peak1, 4'd0};
  wire [25:0] ratio_rhs = 26'(seq_res_peak2) * 26'd255;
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

  // ---------------------------------------------------------------------------
  // Ratio test at the ends of THRESH
  // ---------------------------------------------------------------------------
  c_thresh_max_detect :
  cover property (@(posedge clk) rst_sync_n && result_ok && thresh_max && seq_res_detect);
  c_thresh_max_no_detect :
  cover property (@(posedge clk) rst_sync_n && result_ok && thresh_max && !seq_res_detect);
  c_thresh_max_equal :
  cover property (@(posedge clk) rst_sync_n && result_ok && thresh_max && seq_res_peak1 != 0 &&
                  ratio_lhs == ratio_rhs);
  c_thresh_max_one_above :
  cover property (@(posedge clk) rst_sync_n && result_ok && thresh_max && seq_res_peak1 != 0 &&
                  ratio_lhs == ratio_rhs + 26'd16);
  c_thresh_max_one_below :
  cover property (@(posedge clk) rst_sync_n && result_ok && thresh_max && seq_res_peak1 != 0 &&
                  ratio_lhs + 26'd16 == ratio_rhs);
  c_thresh_zero_detect :
  cover property (@(posedge clk) rst_sync_n && result_ok && thresh_zero && seq_res_detect);
  c_thresh_zero_no_detect :
  cover property (@(posedge clk) rst_sync_n && result_ok && thresh_zero && !seq_res_detect);

endmodule

// -----------------------------------------------------------------------------
// Transform datapath corners, bound into ga_fft_dp
// -----------------------------------------------------------------------------
// Every bank word read in code stage 11 holds one butterfly. Its shifted sum
// and difference are formed here and compared with the clip limit, because
// the clip itself reaches no port. RAM data returns one cycle after the read.
module cover_points_dp (
    input logic        clk,
    input logic        rst_n,
    input logic        md_p10,
    input logic        md_code11,
    input logic [ 2:0] dp_shift,
    input logic        rd_en_s0,
    input logic        rd_bank_s0,
    input logic [63:0] bank0_rdata,
    input logic [63:0] bank1_rdata
);

  `include "ga_defs.vh"

  function automatic int shifted(logic [15:0] value, logic [2:0] shift);
    int v = int'($signed(value));
    if (shift == 0) return v;
    return (v + (1 <<< (shift - 1)) - 1 + ((v >>> shift) & 1)) >>> shift;
  endfunction

  function automatic bit beyond(int v);
    return v > GA_CS_MAX || v < -GA_CS_MAX;
  endfunction

  logic rd_valid;
  logic rd_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_bank  <= 1'b0;
    end else begin
      rd_valid <= rd_en_s0;
      rd_bank  <= rd_bank_s0;
    end
  end

  // verilog_format: off
  wire [63:0] word    = rd_bank ? bank1_rdata : bank0_rdata;
  wire        clip_re = beyond(shifted(word[15:0], dp_shift) + shifted(word[47:32], dp_shift)) ||
                        beyond(shifted(word[15:0], dp_shift) - shifted(word[47:32], dp_shift));
  wire        clip_im = beyond(shifted(word[31:16], dp_shift) + shifted(word[63:48], dp_shift)) ||
                        beyond(shifted(word[31:16], dp_shift) - shifted(word[63:48], dp_shift));
  // verilog_format: on

  c_p10_shift_3 :
  cover property (@(posedge clk) rst_n && md_p10 && dp_shift == 3'd3);
  c_code_clip :
  cover property (@(posedge clk) rst_n && md_code11 && rd_valid && (clip_re || clip_im));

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
    .job_thresh    (job_thresh),
    .job_capture   (job_capture),
    .seq_job_pop   (seq_job_pop),
    .seq_res_valid (seq_res_valid),
    .seq_res_status(seq_res_status),
    .seq_res_detect(seq_res_detect),
    .seq_res_peak1 (seq_res_peak1),
    .seq_res_peak2 (seq_res_peak2),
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

bind ga_fft_dp cover_points_dp u_cover_points (
    .clk        (clk),
    .rst_n      (rst_n),
    .md_p10     (md_p10),
    .md_code11  (md_code11),
    .dp_shift   (dp_shift),
    .rd_en_s0   (rd_en_s0),
    .rd_bank_s0 (rd_bank_s0),
    .bank0_rdata(bank0_rdata),
    .bank1_rdata(bank1_rdata)
);
