// =============================================================================
// ga_regs.v : APB3 registers, job queue and result FIFO
// =============================================================================

module ga_regs #(
    parameter integer QUEUE_DEPTH  = 8,
    parameter integer RESULT_DEPTH = 16,
    parameter integer CREDIT       = 16
) (
    input  wire        clk,
    input  wire        rst_n,
    // APB3
    input  wire [11:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,
    // front end configuration
    output wire [31:0] cfg_if_step,
    output wire [31:0] cfg_osc_offset,
    output wire [31:0] cfg_dec_step,
    output wire [ 9:0] cfg_quant_thresh,
    // job queue head
    output wire        job_valid,
    output wire [ 7:0] job_prn,
    output wire [ 9:0] job_g2_init,
    output wire [31:0] job_dopp,
    output wire [ 5:0] job_bins,
    output wire [ 3:0] job_len,
    output wire [ 7:0] job_thresh,
    output wire        job_capture,
    input  wire        seq_job_pop,
    // result
    input  wire        seq_res_valid,
    input  wire [ 1:0] seq_res_status,
    input  wire        seq_res_detect,
    input  wire [ 7:0] seq_res_prn,
    input  wire [ 5:0] seq_res_bin,
    input  wire [ 6:0] seq_res_exp,
    input  wire [10:0] seq_res_phase,
    input  wire [17:0] seq_res_peak1,
    input  wire [17:0] seq_res_peak2,
    input  wire [47:0] seq_res_tag,
    output wire        regs_res_ready,
    // abort and status
    output wire        reg_abort,
    input  wire        seq_abort_busy,
    input  wire        seq_abort_done,
    input  wire        seq_busy,
    input  wire        cap_valid,
    input  wire [ 3:0] cap_len
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer DATA_W         = 32;
  localparam integer IRQ_W          = 3;
  localparam integer QUEUE_PTR_W    = $clog2(QUEUE_DEPTH);
  localparam integer RESULT_PTR_W   = $clog2(RESULT_DEPTH);
  localparam integer RAM_AW         = RESULT_PTR_W + 2;

  // Counts are as wide as their STATUS fields at every size
  localparam integer QUEUE_COUNT_W  = 4;
  localparam integer RESULT_COUNT_W = 5;
  localparam integer CREDIT_W       = 5;

  localparam [QUEUE_COUNT_W-1:0]  QUEUE_FULL   = QUEUE_DEPTH[QUEUE_COUNT_W-1:0];
  localparam [QUEUE_COUNT_W-1:0]  QUEUE_ONE    = {{(QUEUE_COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [RESULT_COUNT_W-1:0] RESULT_FULL  = RESULT_DEPTH[RESULT_COUNT_W-1:0];
  localparam [CREDIT_W-1:0]       CREDIT_LIMIT = CREDIT[CREDIT_W-1:0];
  localparam [GA_BIN_W-1:0]       BINS_MAX     = GA_BIN_MAX[GA_BIN_W-1:0];
  localparam [GA_LEN_W-1:0]       LEN_MAX      = GA_CAP_MS_MAX[GA_LEN_W-1:0];

  // ---------------------------------------------------------------------------
  // Job entry fields
  // ---------------------------------------------------------------------------
  // A job is 69 bits. Its 64-bit job row is kept in the RAM and the capture
  // flag and length in flops, so a head refill is one read. A refill of two
  // rows that meets a result write and a RES_* read is not back before the
  // engine looks at the queue again during an abort flush.
  localparam integer JOB_PRN_LSB    = 0;
  localparam integer JOB_G2_LSB     = JOB_PRN_LSB + GA_PRN_W;
  localparam integer JOB_BINS_LSB   = JOB_G2_LSB + GA_G2_W;
  localparam integer JOB_THR_LSB    = JOB_BINS_LSB + GA_BIN_W;
  localparam integer JOB_DOPP_LSB   = JOB_THR_LSB + GA_THR_W;
  localparam integer JOB_ROW_USED   = JOB_DOPP_LSB + GA_NCO_W;
  localparam integer SIDE_LEN_LSB   = 0;
  localparam integer SIDE_CAP_BIT   = SIDE_LEN_LSB + GA_LEN_W;
  localparam integer SIDE_W         = SIDE_CAP_BIT + 1;

  // ---------------------------------------------------------------------------
  // Result RAM rows
  // ---------------------------------------------------------------------------
  // Each result takes two rows so that every RES_* register comes from one
  // row: the info row feeds RES_INFO, RES_PEAK1 and RES_PEAK2, the tag row
  // feeds RES_PHASE, RES_TAG_LO and RES_TAG_HI.
  localparam integer ROW_STATUS_LSB = 0;
  localparam integer ROW_DETECT_BIT = ROW_STATUS_LSB + 2;
  localparam integer ROW_PRN_LSB    = ROW_DETECT_BIT + 1;
  localparam integer ROW_BIN_LSB    = ROW_PRN_LSB + GA_PRN_W;
  localparam integer ROW_EXP_LSB    = ROW_BIN_LSB + GA_BIN_W;
  localparam integer ROW_PEAK1_LSB  = ROW_EXP_LSB + GA_EXP_W;
  localparam integer ROW_PEAK2_LSB  = ROW_PEAK1_LSB + GA_ACC_W;
  localparam integer ROW_INFO_USED  = ROW_PEAK2_LSB + GA_ACC_W;
  localparam integer ROW_TAG_LSB    = 0;
  localparam integer ROW_PHASE_LSB  = ROW_TAG_LSB + GA_TAG_W;
  localparam integer ROW_TAG_USED   = ROW_PHASE_LSB + GA_IDX_W;
  localparam integer TAG_HI_W       = GA_TAG_W - DATA_W;

  localparam         ROW_INFO       = 1'b0;
  localparam         ROW_TAG        = 1'b1;

  // Job rows follow the result rows, one a queue slot (rows 32 to 39 at
  // the product sizes)
  localparam integer JOB_AREA_W     = RAM_AW - QUEUE_PTR_W;
  localparam [JOB_AREA_W-1:0] JOB_AREA = {1'b1, {(JOB_AREA_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Register fields
  // ---------------------------------------------------------------------------
  localparam integer CODE_G2_LSB        = 16;
  localparam integer SEARCH_LEN_LSB     = 8;
  localparam integer SEARCH_THR_LSB     = 16;
  localparam integer SEARCH_CAP_BIT     = 24;
  localparam integer STATUS_CAP_LEN_LSB = 3;
  localparam integer STATUS_QUEUE_LSB   = 8;
  localparam integer STATUS_RES_LSB     = 12;
  localparam integer INFO_DETECT        = 2;
  localparam integer INFO_PRN_LSB       = 8;
  localparam integer INFO_BIN_LSB       = 16;
  localparam integer INFO_EXP_LSB       = 24;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  reg                       regs_live_q;
  reg                       regs_stall_q;
  reg  [        DATA_W-1:0] regs_rdata;
  reg                       regs_mapped;
  reg                       regs_read_only;

  reg  [      GA_NCO_W-1:0] regs_fe_if_q;
  reg  [      GA_NCO_W-1:0] regs_fe_offset_q;
  reg  [      GA_NCO_W-1:0] regs_fe_dec_q;
  reg  [     GA_QTHR_W-1:0] regs_fe_quant_q;

  reg  [      GA_PRN_W-1:0] regs_stage_prn_q;
  reg  [       GA_G2_W-1:0] regs_stage_g2_q;
  reg  [      GA_NCO_W-1:0] regs_stage_dopp_q;
  reg  [      GA_BIN_W-1:0] regs_stage_bins_q;
  reg  [      GA_LEN_W-1:0] regs_stage_len_q;
  reg  [      GA_THR_W-1:0] regs_stage_thr_q;
  reg                       regs_stage_cap_q;

  reg  [         IRQ_W-1:0] regs_irq_status_q;
  reg  [         IRQ_W-1:0] regs_irq_enable_q;
  reg                       regs_abort_q;
  reg                       regs_abort_pulse_q;

  reg  [   QUEUE_PTR_W-1:0] regs_queue_wr_ptr_q;
  reg  [   QUEUE_PTR_W-1:0] regs_queue_rd_ptr_q;
  reg  [ QUEUE_COUNT_W-1:0] regs_queue_count_q;
  reg                       regs_running_q;
  reg                       regs_head_valid_q;
  reg                       regs_head_fill_q;
  reg  [  GA_RES_ROW_W-1:0] regs_head_q;
  wire [SIDE_W*QUEUE_DEPTH-1:0] regs_side_flat;
  wire                      regs_fill_grant;
  wire                      regs_tag_grant;

  reg  [  RESULT_PTR_W-1:0] regs_res_wr_ptr_q;
  reg  [  RESULT_PTR_W-1:0] regs_res_rd_ptr_q;
  reg  [RESULT_COUNT_W-1:0] regs_res_count_q;
  reg                       regs_res_row_q;
  reg                       regs_rd_s1;
  reg                       regs_rd_s2;
  reg                       regs_rd_empty_s1;
  reg                       regs_rd_empty_s2;
  reg  [  GA_RES_ROW_W-1:0] regs_res_row_s2;
  wire [  GA_RES_ROW_W-1:0] regs_ram_rdata;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  wire regs_hit_ctrl   = (paddr == GA_REG_CTRL);
  wire regs_hit_irq_st = (paddr == GA_REG_IRQ_STATUS);
  wire regs_hit_irq_en = (paddr == GA_REG_IRQ_ENABLE);
  wire regs_hit_fe_if  = (paddr == GA_REG_FE_IF);
  wire regs_hit_fe_off = (paddr == GA_REG_FE_OFFSET);
  wire regs_hit_fe_dec = (paddr == GA_REG_FE_DEC);
  wire regs_hit_fe_qnt = (paddr == GA_REG_FE_QUANT);
  wire regs_hit_code   = (paddr == GA_REG_JOB_CODE);
  wire regs_hit_dopp   = (paddr == GA_REG_JOB_DOPP);
  wire regs_hit_search = (paddr == GA_REG_JOB_SEARCH);
  wire regs_hit_push   = (paddr == GA_REG_JOB_PUSH);
  wire regs_hit_pop    = (paddr == GA_REG_RES_POP);

  // RES_INFO to RES_TAG_HI, and the row each one reads
  wire regs_hit_res    = (paddr == GA_REG_RES_INFO) || (paddr == GA_REG_RES_PHASE) ||
                         (paddr == GA_REG_RES_PEAK1) || (paddr == GA_REG_RES_PEAK2) ||
                         (paddr == GA_REG_RES_TAG_LO) || (paddr == GA_REG_RES_TAG_HI);
  wire regs_res_rd_row = ((paddr == GA_REG_RES_PHASE) || (paddr == GA_REG_RES_TAG_LO) ||
                          (paddr == GA_REG_RES_TAG_HI)) ? ROW_TAG : ROW_INFO;

  always @(*) begin
    regs_mapped    = 1'b1;
    regs_read_only = 1'b0;
    case (paddr)
      GA_REG_ID, GA_REG_STATUS, GA_REG_RES_INFO, GA_REG_RES_PHASE, GA_REG_RES_PEAK1,
      GA_REG_RES_PEAK2, GA_REG_RES_TAG_LO, GA_REG_RES_TAG_HI:
      regs_read_only = 1'b1;
      GA_REG_CTRL, GA_REG_IRQ_STATUS, GA_REG_IRQ_ENABLE, GA_REG_FE_IF, GA_REG_FE_OFFSET,
      GA_REG_FE_DEC, GA_REG_FE_QUANT, GA_REG_JOB_CODE, GA_REG_JOB_DOPP, GA_REG_JOB_SEARCH,
      GA_REG_JOB_PUSH, GA_REG_RES_POP:
      regs_read_only = 1'b0;
      default: regs_mapped = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  // A RES_* read stalls until its row has been read and registered. Every
  // other access completes in its first access cycle.
  wire regs_access = regs_live_q && psel && penable;
  wire regs_res_read = regs_access && !pwrite && regs_hit_res;
  wire regs_ready = regs_access && (!regs_res_read || regs_rd_s2);
  wire regs_write = regs_access && pwrite;

  wire [CREDIT_W-1:0] regs_credit_used = {1'b0, regs_queue_count_q} +
                                         {{(CREDIT_W - 1) {1'b0}}, regs_running_q} +
                                         regs_res_count_q;

  wire regs_abort_active = regs_abort_q || seq_abort_busy;
  wire regs_res_empty = (regs_res_count_q == {RESULT_COUNT_W{1'b0}});
  wire regs_bins_bad = (regs_stage_bins_q == {GA_BIN_W{1'b0}}) || (regs_stage_bins_q > BINS_MAX);
  wire regs_len_bad = (regs_stage_len_q == {GA_LEN_W{1'b0}}) || (regs_stage_len_q > LEN_MAX);
  wire regs_push_refuse = regs_bins_bad || regs_len_bad || (regs_queue_count_q >= QUEUE_FULL) ||
                          (regs_credit_used >= CREDIT_LIMIT) || regs_abort_active;

  wire regs_push_try = regs_write && regs_hit_push;
  wire regs_push_ok = regs_push_try && !regs_push_refuse;
  wire regs_push_fail = regs_push_try && regs_push_refuse;
  wire regs_pop_try = regs_write && regs_hit_pop;
  wire regs_pop_ok = regs_pop_try && !regs_res_empty;

  // A second abort can start on the cycle the first one finishes.
  wire regs_abort_req = regs_write && regs_hit_ctrl && pwdata[0] &&
                        (!regs_abort_active || seq_abort_done);

  wire regs_error = !regs_mapped || (pwrite && regs_read_only) || regs_push_fail ||
                    (regs_pop_try && regs_res_empty);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_live_q  <= 1'b0;
      regs_stall_q <= 1'b0;
    end else begin
      regs_live_q  <= 1'b1;
      regs_stall_q <= regs_access && !regs_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration and staging registers
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fe_if_q      <= {GA_NCO_W{1'b0}};
      regs_fe_offset_q  <= {GA_NCO_W{1'b0}};
      regs_fe_dec_q     <= GA_DEC_STEP_RST;
      regs_fe_quant_q   <= GA_QTHR_RST;
      regs_stage_prn_q  <= {GA_PRN_W{1'b0}};
      regs_stage_g2_q   <= {GA_G2_W{1'b0}};
      regs_stage_dopp_q <= {GA_NCO_W{1'b0}};
      regs_stage_bins_q <= {GA_BIN_W{1'b0}};
      regs_stage_len_q  <= {GA_LEN_W{1'b0}};
      regs_stage_thr_q  <= {GA_THR_W{1'b0}};
      regs_stage_cap_q  <= 1'b0;
      regs_irq_enable_q <= {IRQ_W{1'b0}};
    end else if (regs_write) begin
      if (regs_hit_fe_if) regs_fe_if_q <= pwdata;
      if (regs_hit_fe_off) regs_fe_offset_q <= pwdata;
      if (regs_hit_fe_dec) regs_fe_dec_q <= pwdata;
      if (regs_hit_fe_qnt) regs_fe_quant_q <= pwdata[GA_QTHR_W-1:0];
      if (regs_hit_code) begin
        regs_stage_prn_q <= pwdata[GA_PRN_W-1:0];
        regs_stage_g2_q  <= pwdata[CODE_G2_LSB+:GA_G2_W];
      end
      if (regs_hit_dopp) regs_stage_dopp_q <= pwdata;
      if (regs_hit_search) begin
        regs_stage_bins_q <= pwdata[GA_BIN_W-1:0];
        regs_stage_len_q  <= pwdata[SEARCH_LEN_LSB+:GA_LEN_W];
        regs_stage_thr_q  <= pwdata[SEARCH_THR_LSB+:GA_THR_W];
        regs_stage_cap_q  <= pwdata[SEARCH_CAP_BIT];
      end
      if (regs_hit_irq_en) regs_irq_enable_q <= pwdata[IRQ_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt causes and abort request
  // ---------------------------------------------------------------------------
  wire regs_res_accept = regs_tag_grant;

  wire [IRQ_W-1:0] regs_irq_event;
  assign regs_irq_event[GA_IRQ_RESULT]  = regs_res_accept;
  assign regs_irq_event[GA_IRQ_JOB_ERR] = regs_push_fail;
  assign regs_irq_event[GA_IRQ_ABORT]   = seq_abort_done;

  wire [IRQ_W-1:0] regs_irq_clear = (regs_write && regs_hit_irq_st) ? pwdata[IRQ_W-1:0] :
                                                                      {IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_status_q  <= {IRQ_W{1'b0}};
      regs_abort_q       <= 1'b0;
      regs_abort_pulse_q <= 1'b0;
    end else begin
      regs_irq_status_q  <= (regs_irq_status_q & ~regs_irq_clear) | regs_irq_event;
      regs_abort_pulse_q <= regs_abort_req;
      if (regs_abort_req) regs_abort_q <= 1'b1;
      else if (seq_abort_done) regs_abort_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  wire regs_job_take = seq_job_pop && regs_head_valid_q;

  wire [JOB_ROW_USED-1:0] regs_job_row = {
    regs_stage_dopp_q, regs_stage_thr_q, regs_stage_bins_q, regs_stage_g2_q, regs_stage_prn_q
  };

  wire [SIDE_W-1:0] regs_stage_side = {regs_stage_cap_q, regs_stage_len_q};

  wire [QUEUE_DEPTH-1:0] regs_side_load = regs_push_ok ?
      {{(QUEUE_DEPTH - 1) {1'b0}}, 1'b1} << regs_queue_wr_ptr_q : {QUEUE_DEPTH{1'b0}};

  genvar slot;
  generate
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin : g_side
      reg [SIDE_W-1:0] regs_side_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_side_q <= {SIDE_W{1'b0}};
        end else if (regs_side_load[slot]) begin
          regs_side_q <= regs_stage_side;
        end
      end

      assign regs_side_flat[slot*SIDE_W+:SIDE_W] = regs_side_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_queue_wr_ptr_q <= {QUEUE_PTR_W{1'b0}};
      regs_queue_rd_ptr_q <= {QUEUE_PTR_W{1'b0}};
      regs_queue_count_q  <= {QUEUE_COUNT_W{1'b0}};
      regs_running_q      <= 1'b0;
    end else begin
      if (regs_push_ok) regs_queue_wr_ptr_q <= regs_queue_wr_ptr_q + 1'b1;
      if (regs_job_take) regs_queue_rd_ptr_q <= regs_queue_rd_ptr_q + 1'b1;
      if (regs_push_ok && !regs_job_take) regs_queue_count_q <= regs_queue_count_q + 1'b1;
      else if (!regs_push_ok && regs_job_take) regs_queue_count_q <= regs_queue_count_q - 1'b1;
      if (regs_job_take) regs_running_q <= 1'b1;
      else if (regs_res_accept) regs_running_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Head refill
  // ---------------------------------------------------------------------------
  // The next job row is read on the cycle of the pop when the port is free.
  // A refill that has to wait goes ahead of everything but a push, so no
  // result is accepted while a queued job has no head. During an abort the
  // engine ends the flush at the first look that finds no job.
  wire regs_fill_next = regs_job_take && (regs_queue_count_q > QUEUE_ONE);
  wire regs_fill_wait = !regs_head_valid_q && !regs_head_fill_q &&
                        (regs_queue_count_q != {QUEUE_COUNT_W{1'b0}});
  wire [QUEUE_PTR_W-1:0] regs_fill_slot = regs_queue_rd_ptr_q + {{(QUEUE_PTR_W - 1) {1'b0}},
                                                                 regs_fill_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_head_valid_q <= 1'b0;
      regs_head_fill_q  <= 1'b0;
      regs_head_q       <= {GA_RES_ROW_W{1'b0}};
    end else begin
      regs_head_fill_q <= regs_fill_grant;
      if (regs_head_fill_q) regs_head_valid_q <= 1'b1;
      else if (regs_job_take) regs_head_valid_q <= 1'b0;
      if (regs_head_fill_q) regs_head_q <= regs_ram_rdata;
    end
  end

  wire [SIDE_W-1:0] regs_head_side = regs_side_flat[regs_queue_rd_ptr_q*SIDE_W+:SIDE_W];

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  // Priority, highest first: job push, waiting head refill, second result
  // row, RES_* read past its first access cycle, head refill on a pop, first
  // result row, RES_* read in its first access cycle. A push writes its row
  // in its own access cycle, so it is never buffered and never meets a RES_*
  // read. A result is written as two rows and accepted with the second, and
  // no RES_* read is granted between its rows. A result offered by the first
  // access cycle of a RES_* read is written before the read, and the read
  // waits at most 4 cycles.
  wire regs_rd_want = regs_res_read && !regs_rd_s1 && !regs_rd_s2;
  wire regs_rd_late = regs_rd_want && regs_stall_q;
  wire regs_port_busy = regs_push_ok || regs_fill_wait;
  wire regs_port_free = !regs_port_busy && !regs_res_row_q && !regs_rd_late;
  assign regs_tag_grant  = regs_res_row_q && !regs_port_busy;
  assign regs_fill_grant = (regs_fill_wait && !regs_push_ok) || (regs_fill_next && regs_port_free);
  wire regs_wr_start = seq_res_valid && (regs_res_count_q != RESULT_FULL) && regs_port_free &&
                       !regs_fill_next;
  wire regs_rd_grant = regs_rd_want && !regs_port_busy && !regs_res_row_q &&
                       (regs_stall_q || (!regs_fill_next && !regs_wr_start));

  wire regs_res_write = regs_tag_grant || regs_wr_start;
  wire regs_job_access = regs_push_ok || regs_fill_grant;
  wire regs_ram_we = regs_push_ok || regs_res_write;
  wire regs_ram_en = regs_ram_we || regs_fill_grant || regs_rd_grant;

  wire [GA_RES_ROW_W-1:0] regs_row_info = {
    {(GA_RES_ROW_W - ROW_INFO_USED) {1'b0}},
    seq_res_peak2,
    seq_res_peak1,
    seq_res_exp,
    seq_res_bin,
    seq_res_prn,
    seq_res_detect,
    seq_res_status
  };

  wire [GA_RES_ROW_W-1:0] regs_row_tag = {
    {(GA_RES_ROW_W - ROW_TAG_USED) {1'b0}}, seq_res_phase, seq_res_tag
  };

  wire [QUEUE_PTR_W-1:0] regs_job_slot = regs_push_ok ? regs_queue_wr_ptr_q : regs_fill_slot;
  wire [RESULT_PTR_W-1:0] regs_ram_entry = regs_res_write ? regs_res_wr_ptr_q : regs_res_rd_ptr_q;
  wire regs_ram_row = regs_res_write ? (regs_res_row_q ? ROW_TAG : ROW_INFO) : regs_res_rd_row;
  wire [RAM_AW-1:0] regs_ram_addr = regs_job_access ? {JOB_AREA, regs_job_slot} :
                                                         {1'b0, regs_ram_entry, regs_ram_row};
  wire [GA_RES_ROW_W-1:0] regs_ram_wdata = regs_push_ok ? regs_job_row :
                                           regs_res_row_q ? regs_row_tag : regs_row_info;

  ga_sram_1p #(
      .AW(RAM_AW),
      .DW(GA_RES_ROW_W)
  ) u_res_ram (
      .clk      (clk),
      .ram_en   (regs_ram_en),
      .ram_we   (regs_ram_we),
      .ram_addr (regs_ram_addr),
      .ram_wdata(regs_ram_wdata),
      .ram_rdata(regs_ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_res_row_q    <= 1'b0;
      regs_res_wr_ptr_q <= {RESULT_PTR_W{1'b0}};
      regs_res_rd_ptr_q <= {RESULT_PTR_W{1'b0}};
      regs_res_count_q  <= {RESULT_COUNT_W{1'b0}};
    end else begin
      if (regs_wr_start) regs_res_row_q <= 1'b1;
      else if (regs_tag_grant) regs_res_row_q <= 1'b0;
      if (regs_res_accept) regs_res_wr_ptr_q <= regs_res_wr_ptr_q + 1'b1;
      if (regs_pop_ok) regs_res_rd_ptr_q <= regs_res_rd_ptr_q + 1'b1;
      if (regs_res_accept && !regs_pop_ok) regs_res_count_q <= regs_res_count_q + 1'b1;
      else if (!regs_res_accept && regs_pop_ok) regs_res_count_q <= regs_res_count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Result read pipeline
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_rd_s1       <= 1'b0;
      regs_rd_s2       <= 1'b0;
      regs_rd_empty_s1 <= 1'b0;
      regs_rd_empty_s2 <= 1'b0;
      regs_res_row_s2  <= {GA_RES_ROW_W{1'b0}};
    end else begin
      regs_rd_s1 <= regs_rd_grant;
      regs_rd_s2 <= regs_rd_s1 && regs_res_read;
      if (regs_rd_grant) regs_rd_empty_s1 <= regs_res_empty;
      if (regs_rd_s1) begin
        regs_rd_empty_s2 <= regs_rd_empty_s1;
        regs_res_row_s2  <= regs_ram_rdata;
      end
    end
  end

  wire [GA_RES_ROW_W-1:0] regs_res_head = regs_rd_empty_s2 ? {GA_RES_ROW_W{1'b0}} : regs_res_row_s2;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  wire [DATA_W-1:0] regs_status_word = {
    {(DATA_W - STATUS_RES_LSB - RESULT_COUNT_W) {1'b0}},
    regs_res_count_q,
    regs_queue_count_q,
    {(STATUS_QUEUE_LSB - STATUS_CAP_LEN_LSB - GA_LEN_W) {1'b0}},
    cap_len,
    cap_valid,
    regs_abort_active,
    regs_running_q || seq_busy
  };

  wire [DATA_W-1:0] regs_info_word = {
    {(DATA_W - INFO_EXP_LSB - GA_EXP_W) {1'b0}},
    regs_res_head[ROW_EXP_LSB+:GA_EXP_W],
    {(INFO_EXP_LSB - INFO_BIN_LSB - GA_BIN_W) {1'b0}},
    regs_res_head[ROW_BIN_LSB+:GA_BIN_W],
    regs_res_head[ROW_PRN_LSB+:GA_PRN_W],
    {(INFO_PRN_LSB - INFO_DETECT - 1) {1'b0}},
    regs_res_head[ROW_DETECT_BIT],
    regs_res_head[ROW_STATUS_LSB+:2]
  };

  always @(*) begin
    case (paddr)
      GA_REG_ID: regs_rdata = GA_ID_VALUE;
      GA_REG_STATUS: regs_rdata = regs_status_word;
      GA_REG_IRQ_STATUS: regs_rdata = {{(DATA_W - IRQ_W) {1'b0}}, regs_irq_status_q};
      GA_REG_IRQ_ENABLE: regs_rdata = {{(DATA_W - IRQ_W) {1'b0}}, regs_irq_enable_q};
      GA_REG_FE_IF: regs_rdata = regs_fe_if_q;
      GA_REG_FE_OFFSET: regs_rdata = regs_fe_offset_q;
      GA_REG_FE_DEC: regs_rdata = regs_fe_dec_q;
      GA_REG_FE_QUANT: regs_rdata = {{(DATA_W - GA_QTHR_W) {1'b0}}, regs_fe_quant_q};
      GA_REG_JOB_CODE:
      regs_rdata = {
        {(DATA_W - CODE_G2_LSB - GA_G2_W) {1'b0}},
        regs_stage_g2_q,
        {(CODE_G2_LSB - GA_PRN_W) {1'b0}},
        regs_stage_prn_q
      };
      GA_REG_JOB_DOPP: regs_rdata = regs_stage_dopp_q;
      GA_REG_JOB_SEARCH:
      regs_rdata = {
        {(DATA_W - SEARCH_CAP_BIT - 1) {1'b0}},
        regs_stage_cap_q,
        regs_stage_thr_q,
        {(SEARCH_THR_LSB - SEARCH_LEN_LSB - GA_LEN_W) {1'b0}},
        regs_stage_len_q,
        {(SEARCH_LEN_LSB - GA_BIN_W) {1'b0}},
        regs_stage_bins_q
      };
      GA_REG_RES_INFO: regs_rdata = regs_info_word;
      GA_REG_RES_PHASE:
      regs_rdata = {{(DATA_W - GA_IDX_W) {1'b0}}, regs_res_head[ROW_PHASE_LSB+:GA_IDX_W]};
      GA_REG_RES_PEAK1:
      regs_rdata = {{(DATA_W - GA_ACC_W) {1'b0}}, regs_res_head[ROW_PEAK1_LSB+:GA_ACC_W]};
      GA_REG_RES_PEAK2:
      regs_rdata = {{(DATA_W - GA_ACC_W) {1'b0}}, regs_res_head[ROW_PEAK2_LSB+:GA_ACC_W]};
      GA_REG_RES_TAG_LO: regs_rdata = regs_res_head[ROW_TAG_LSB+:DATA_W];
      GA_REG_RES_TAG_HI:
      regs_rdata = {{(DATA_W - TAG_HI_W) {1'b0}}, regs_res_head[ROW_TAG_LSB+DATA_W+:TAG_HI_W]};
      default: regs_rdata = {DATA_W{1'b0}};
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign prdata           = regs_rdata;
  assign pready           = regs_ready;
  assign pslverr          = regs_ready && regs_error;
  assign irq              = |(regs_irq_status_q & regs_irq_enable_q);

  assign cfg_if_step      = regs_fe_if_q;
  assign cfg_osc_offset   = regs_fe_offset_q;
  assign cfg_dec_step     = regs_fe_dec_q;
  assign cfg_quant_thresh = regs_fe_quant_q;

  assign job_valid        = regs_head_valid_q;
  assign job_prn          = regs_head_q[JOB_PRN_LSB+:GA_PRN_W];
  assign job_g2_init      = regs_head_q[JOB_G2_LSB+:GA_G2_W];
  assign job_dopp         = regs_head_q[JOB_DOPP_LSB+:GA_NCO_W];
  assign job_bins         = regs_head_q[JOB_BINS_LSB+:GA_BIN_W];
  assign job_len          = regs_head_side[SIDE_LEN_LSB+:GA_LEN_W];
  assign job_thresh       = regs_head_q[JOB_THR_LSB+:GA_THR_W];
  assign job_capture      = regs_head_side[SIDE_CAP_BIT];

  assign regs_res_ready   = regs_tag_grant;
  assign reg_abort        = regs_abort_pulse_q;

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  // Pointers wrap at a power of two, the job rows must fit above the result
  // rows, and the credit must not exceed the result slots.
  generate
    if ((QUEUE_DEPTH < 2) || (QUEUE_DEPTH != (1 << QUEUE_PTR_W)) || (QUEUE_DEPTH > RESULT_DEPTH) ||
        (RESULT_DEPTH != (1 << RESULT_PTR_W)) || (RESULT_DEPTH > 16) ||
        (CREDIT <= QUEUE_DEPTH) || (CREDIT > RESULT_DEPTH)) begin : g_bad_size
      // Elaboration stops here for an unsupported size.
      ga_regs_size_unsupported u_missing ();
    end
  endgenerate

endmodule
