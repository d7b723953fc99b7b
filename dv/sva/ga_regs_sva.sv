// =============================================================================
// ga_regs_sva.sv : register, queue and result FIFO checks
// =============================================================================

module ga_regs_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic        job_valid,
    input logic [ 7:0] job_prn,
    input logic [ 9:0] job_g2_init,
    input logic [31:0] job_dopp,
    input logic [ 5:0] job_bins,
    input logic [ 3:0] job_len,
    input logic [ 7:0] job_thresh,
    input logic        job_capture,
    input logic        seq_job_pop,
    input logic        seq_res_valid,
    input logic        regs_res_ready,
    input logic        regs_res_write,
    input logic        regs_push_ok,
    input logic        regs_tag_grant,
    input logic        regs_wr_start,
    input logic        regs_fill_grant,
    input logic        regs_rd_grant,
    input logic        regs_head_valid_q,
    input logic        regs_head_fill_q,
    input logic        regs_running_q,
    input logic [ 3:0] regs_queue_count_q,
    input logic [ 4:0] regs_res_count_q
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Reference counters
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // Pushes are counted from the APB side, results from the handshake, so the
  // balance check does not lean on the design's own push decision.
  localparam integer BALANCE_W = 8;
  localparam integer STALL_W   = 4;
  localparam integer GAP_W     = 4;
  localparam integer SLOT_W    = 3;
  localparam integer JOB_W     = 69;

  // Staging fields of the register map
  localparam integer CODE_PRN_LSB   = 0;
  localparam integer CODE_G2_LSB    = 16;
  localparam integer SEARCH_BIN_LSB = 0;
  localparam integer SEARCH_LEN_LSB = 8;
  localparam integer SEARCH_THR_LSB = 16;
  localparam integer SEARCH_CAP_BIT = 24;

  // A refill that loses the port to a push or a late RES_* read is granted
  // on the next cycle, and its row lands one cycle later.
  localparam integer HEAD_GAP_MAX = 2;

  logic [BALANCE_W-1:0] sva_jobs_in;
  logic [BALANCE_W-1:0] sva_results_out;
  logic [  STALL_W-1:0] sva_stall;
  logic [    GAP_W-1:0] sva_head_gap;
  logic                 sva_row_open;
  logic                 sva_read_owed;

  wire sva_access    = psel && penable;
  wire sva_push_done = sva_access && pwrite && pready && !pslverr && (paddr == GA_REG_JOB_PUSH);
  wire sva_res_taken = seq_res_valid && regs_res_ready;
  wire sva_res_read  = !pwrite && (paddr >= GA_REG_RES_INFO) && (paddr <= GA_REG_RES_TAG_HI) &&
                       (paddr[1:0] == 2'b00);

  wire [BALANCE_W-1:0] sva_in_flight = BALANCE_W'(regs_queue_count_q) + BALANCE_W'(regs_running_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_jobs_in     <= '0;
      sva_results_out <= '0;
      sva_stall       <= '0;
    end else begin
      sva_jobs_in     <= sva_jobs_in + BALANCE_W'(sva_push_done);
      sva_results_out <= sva_results_out + BALANCE_W'(sva_res_taken);
      sva_stall       <= (sva_access && !pready) ? sva_stall + 1'b1 : '0;
    end
  end
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Shadow job queue
  // ---------------------------------------------------------------------------
  // Staging words are rebuilt from the APB writes with the field positions of
  // the register map, and every accepted push is queued here, so the job seen
  // at each pop is checked against what software wrote.
  // verilog_format: off
  logic [31:0]       sva_code;
  logic [31:0]       sva_dopp;
  logic [31:0]       sva_search;
  logic [ JOB_W-1:0] sva_queue [GA_QUEUE_DEPTH];
  logic [SLOT_W-1:0] sva_queue_wr;
  logic [SLOT_W-1:0] sva_queue_rd;

  wire sva_write_done = sva_access && pwrite && pready;
  wire sva_job_taken  = seq_job_pop && job_valid;

  // A result on offer in the first access cycle of a RES_* read goes first
  wire sva_read_first = sva_access && sva_res_read && (sva_stall == '0);
  wire sva_read_meets = sva_read_first && seq_res_valid && !regs_res_ready;

  wire [JOB_W-1:0] sva_staged = {
    sva_search[SEARCH_CAP_BIT],
    sva_search[SEARCH_THR_LSB+:GA_THR_W],
    sva_search[SEARCH_LEN_LSB+:GA_LEN_W],
    sva_search[SEARCH_BIN_LSB+:GA_BIN_W],
    sva_dopp,
    sva_code[CODE_G2_LSB+:GA_G2_W],
    sva_code[CODE_PRN_LSB+:GA_PRN_W]
  };
  wire [JOB_W-1:0] sva_head = {
    job_capture, job_thresh, job_len, job_bins, job_dopp, job_g2_init, job_prn
  };
  // verilog_format: on

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_code      <= '0;
      sva_dopp      <= '0;
      sva_search    <= '0;
      sva_queue_wr  <= '0;
      sva_queue_rd  <= '0;
      sva_head_gap  <= '0;
      sva_row_open  <= 1'b0;
      sva_read_owed <= 1'b0;
    end else begin
      if (sva_write_done && paddr == GA_REG_JOB_CODE) sva_code <= pwdata;
      if (sva_write_done && paddr == GA_REG_JOB_DOPP) sva_dopp <= pwdata;
      if (sva_write_done && paddr == GA_REG_JOB_SEARCH) sva_search <= pwdata;
      if (sva_push_done) begin
        sva_queue[sva_queue_wr] <= sva_staged;
        sva_queue_wr <= sva_queue_wr + 1'b1;
      end
      if (sva_job_taken) sva_queue_rd <= sva_queue_rd + 1'b1;
      if (regs_queue_count_q != 4'd0 && !job_valid) sva_head_gap <= sva_head_gap + 1'b1;
      else sva_head_gap <= '0;
      if (regs_wr_start) sva_row_open <= 1'b1;
      else if (regs_res_ready) sva_row_open <= 1'b0;
      if (sva_read_meets) sva_read_owed <= 1'b1;
      else if (regs_res_ready) sva_read_owed <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Counts and credits
  // ---------------------------------------------------------------------------
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(regs_queue_count_q) <= GA_QUEUE_DEPTH);

  a_result_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(regs_res_count_q) <= GA_RESULT_DEPTH);

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(regs_queue_count_q) + 32'(regs_running_q) + 32'(regs_res_count_q) <= GA_CREDIT);

  a_jobs_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      BALANCE_W'(sva_jobs_in - sva_results_out) == sva_in_flight);

  a_job_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_valid && regs_queue_count_q == 4'd0));

  // ---------------------------------------------------------------------------
  // Head register
  // ---------------------------------------------------------------------------
  a_head_gap :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sva_head_gap) <= HEAD_GAP_MAX);

  a_head_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sva_job_taken || sva_head == sva_queue[sva_queue_rd]);

  a_fill_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_head_fill_q && regs_head_valid_q));

  // The engine ends an abort flush at the first look that finds no job
  a_head_before_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(regs_res_ready && regs_queue_count_q != 4'd0 && !regs_head_valid_q && !regs_head_fill_q));

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  a_port_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {regs_push_ok, regs_tag_grant, regs_wr_start, regs_fill_grant, regs_rd_grant}
  ));

  a_push_written :
  assert property (@(posedge clk) disable iff (!rst_n) !(sva_push_done && !regs_push_ok));

  a_no_read_between_rows :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_rd_grant && sva_row_open));

  a_write_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(regs_rd_grant && (sva_read_owed || sva_read_meets)));

  // ---------------------------------------------------------------------------
  // Job and result handshakes
  // ---------------------------------------------------------------------------
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_job_pop && !job_valid));

  a_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_res_ready && !seq_res_valid));

  a_accept_running :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_res_ready && !regs_running_q));

  a_write_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(regs_res_write && (32'(regs_res_count_q) == GA_RESULT_DEPTH)));

  a_offer_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_res_valid && (32'(regs_res_count_q) == GA_RESULT_DEPTH)));

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && !sva_access));

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(pslverr && !(sva_access && pready)));

  // The first cycle after reset release is excluded, because pready waits
  // for one registered cycle of release.
  // verilog_format: off
  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sva_access && !pready && !sva_res_read && $past(rst_n)));
  // verilog_format: on

  a_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) sva_stall <= 4);

  // Checked through reset, so these two carry no disable clause. The first
  // edge is skipped, because a simulation that starts with the reset low
  // gives the flops no reset event before that edge.
  logic sva_started = 1'b0;

  always @(posedge clk) sva_started <= 1'b1;

  a_ready_in_reset :
  assert property (@(posedge clk) !sva_started || rst_n || !pready);

  a_irq_in_reset :
  assert property (@(posedge clk) !sva_started || rst_n || !irq);

endmodule

bind ga_regs ga_regs_sva u_regs_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .paddr             (paddr),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pwdata            (pwdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .irq               (irq),
    .job_valid         (job_valid),
    .job_prn           (job_prn),
    .job_g2_init       (job_g2_init),
    .job_dopp          (job_dopp),
    .job_bins          (job_bins),
    .job_len           (job_len),
    .job_thresh        (job_thresh),
    .job_capture       (job_capture),
    .seq_job_pop       (seq_job_pop),
    .seq_res_valid     (seq_res_valid),
    .regs_res_ready    (regs_res_ready),
    .regs_res_write    (regs_res_write),
    .regs_push_ok      (regs_push_ok),
    .regs_tag_grant    (regs_tag_grant),
    .regs_wr_start     (regs_wr_start),
    .regs_fill_grant   (regs_fill_grant),
    .regs_rd_grant     (regs_rd_grant),
    .regs_head_valid_q (regs_head_valid_q),
    .regs_head_fill_q  (regs_head_fill_q),
    .regs_running_q    (regs_running_q),
    .regs_queue_count_q(regs_queue_count_q),
    .regs_res_count_q  (regs_res_count_q)
);
