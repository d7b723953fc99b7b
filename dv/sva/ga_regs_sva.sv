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
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic        job_valid,
    input logic        seq_job_pop,
    input logic        seq_res_valid,
    input logic        regs_res_ready,
    input logic        regs_ram_we,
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

  logic [BALANCE_W-1:0] sva_jobs_in;
  logic [BALANCE_W-1:0] sva_results_out;
  logic [  STALL_W-1:0] sva_stall;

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
  assert property (@(posedge clk) disable iff (!rst_n) job_valid == (regs_queue_count_q != 4'd0));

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
      !(regs_ram_we && (32'(regs_res_count_q) == GA_RESULT_DEPTH)));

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

  // Checked through reset, so these two carry no disable clause
  a_ready_in_reset :
  assert property (@(posedge clk) rst_n || !pready);

  a_irq_in_reset :
  assert property (@(posedge clk) rst_n || !irq);

endmodule

bind ga_regs ga_regs_sva u_regs_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .paddr             (paddr),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pready            (pready),
    .pslverr           (pslverr),
    .irq               (irq),
    .job_valid         (job_valid),
    .seq_job_pop       (seq_job_pop),
    .seq_res_valid     (seq_res_valid),
    .regs_res_ready    (regs_res_ready),
    .regs_ram_we       (regs_ram_we),
    .regs_running_q    (regs_running_q),
    .regs_queue_count_q(regs_queue_count_q),
    .regs_res_count_q  (regs_res_count_q)
);
