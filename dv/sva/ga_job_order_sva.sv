// =============================================================================
// ga_job_order_sva.sv : job order, counts and abort bound checks
// =============================================================================

module ga_job_order_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        job_valid,
    input logic [ 7:0] job_prn,
    input logic        seq_job_pop,
    input logic        seq_res_valid,
    input logic [ 1:0] seq_res_status,
    input logic [ 7:0] seq_res_prn,
    input logic        regs_res_ready,
    input logic        seq_abort_done,
    input logic        fft_busy,
    input logic        peak_busy
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Events at the ports
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer COUNT_W  = 5;
  localparam integer AGE_W    = 10;
  localparam integer STEP_MAX = 8;

  wire apb_done    = psel && penable && pready;
  wire write_done  = apb_done && pwrite;
  wire push_ok     = write_done && (paddr == GA_REG_JOB_PUSH) && !pslverr;
  wire pop_try     = write_done && (paddr == GA_REG_RES_POP);
  wire pop_ok      = pop_try && !pslverr;
  wire abort_write = write_done && (paddr == GA_REG_CTRL) && pwdata[0];
  wire info_read   = apb_done && !pwrite && (paddr == GA_REG_RES_INFO);
  wire status_read = apb_done && !pwrite && (paddr == GA_REG_STATUS);
  wire take        = seq_job_pop;
  wire res_accept  = seq_res_valid && regs_res_ready;

  wire [7:0] info_prn = prdata[15:8];
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Shadow labels
  // ---------------------------------------------------------------------------
  // Every accepted job is followed by its PRN label through the queue, the
  // engine and the result FIFO, each rebuilt from the handshakes alone. This
  // is the formal proof's tracked job, applied to every job at once.
  logic [        7:0] sva_staged;
  logic [        7:0] sva_queue       [GA_QUEUE_DEPTH];
  logic [        7:0] sva_fifo        [GA_RESULT_DEPTH];
  logic [        7:0] sva_running_prn;
  logic [COUNT_W-1:0] sva_queued;
  logic               sva_running;
  logic [COUNT_W-1:0] sva_stored;
  logic [        2:0] sva_queue_wr;
  logic [        2:0] sva_queue_rd;
  logic [        3:0] sva_fifo_wr;
  logic [        3:0] sva_fifo_rd;
  logic               sva_access;
  logic               sva_read_owed;
  logic [        7:0] sva_read_prn;

  wire                sva_read_first = psel && penable && !sva_access && !pwrite &&
                                       (paddr == GA_REG_RES_INFO);
  wire  [        7:0] sva_head_prn = (sva_stored == 0) ? 8'd0 : sva_fifo[sva_fifo_rd];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_staged      <= '0;
      sva_running_prn <= '0;
      sva_queued      <= '0;
      sva_running     <= 1'b0;
      sva_stored      <= '0;
      sva_queue_wr    <= '0;
      sva_queue_rd    <= '0;
      sva_fifo_wr     <= '0;
      sva_fifo_rd     <= '0;
      sva_access      <= 1'b0;
      sva_read_owed   <= 1'b0;
      sva_read_prn    <= '0;
    end else begin
      if (write_done && paddr == GA_REG_JOB_CODE) sva_staged <= pwdata[7:0];
      sva_queued  <= sva_queued + COUNT_W'(push_ok) - COUNT_W'(take);
      sva_running <= sva_running + take - res_accept;
      sva_stored  <= sva_stored + COUNT_W'(res_accept) - COUNT_W'(pop_ok);
      sva_access  <= psel && penable && !pready;

      if (push_ok) begin
        sva_queue[sva_queue_wr] <= sva_staged;
        sva_queue_wr <= sva_queue_wr + 1'b1;
      end
      if (take) begin
        sva_running_prn <= sva_queue[sva_queue_rd];
        sva_queue_rd    <= sva_queue_rd + 1'b1;
      end
      if (res_accept) begin
        sva_fifo[sva_fifo_wr] <= sva_running_prn;
        sva_fifo_wr <= sva_fifo_wr + 1'b1;
      end
      if (pop_ok) sva_fifo_rd <= sva_fifo_rd + 1'b1;

      // A result on offer in the first access cycle of a read goes first
      if (sva_read_first) begin
        sva_read_owed <= (sva_stored == 0) && seq_res_valid;
        sva_read_prn  <= seq_res_prn;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Abort timing
  // ---------------------------------------------------------------------------
  // The age runs from the CTRL write, the step from the write, the last
  // result accepted or the end of the abort.
  logic             sva_abort_on;
  logic [AGE_W-1:0] sva_abort_age;
  logic [AGE_W-1:0] sva_abort_step;
  logic [      4:0] sva_abort_results;
  logic             sva_abort_kept;

  wire              sva_abort_start = abort_write && (!sva_abort_on || seq_abort_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_abort_on      <= 1'b0;
      sva_abort_age     <= '0;
      sva_abort_step    <= '0;
      sva_abort_results <= '0;
      sva_abort_kept    <= 1'b0;
    end else begin
      if (sva_abort_start) begin
        sva_abort_on      <= 1'b1;
        sva_abort_age     <= AGE_W'(1);
        sva_abort_step    <= AGE_W'(1);
        sva_abort_results <= '0;
      end else if (sva_abort_on) begin
        if (seq_abort_done) sva_abort_on <= 1'b0;
        sva_abort_age <= sva_abort_age + 1'b1;
        if (res_accept) begin
          sva_abort_step    <= AGE_W'(1);
          sva_abort_results <= sva_abort_results + 1'b1;
        end else begin
          sva_abort_step <= sva_abort_step + 1'b1;
        end
      end

      if (sva_abort_start) sva_abort_kept <= seq_res_valid && !regs_res_ready;
      else if (res_accept) sva_abort_kept <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Order, loss and duplication
  // ---------------------------------------------------------------------------
  a_take_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !take || job_prn == sva_queue[sva_queue_rd]);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !take || job_valid);

  a_result_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) !res_accept || seq_res_prn == sva_running_prn);

  a_result_running :
  assert property (@(posedge clk) disable iff (!rst_n) !res_accept || sva_running);

  a_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !info_read || info_prn == sva_head_prn);

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !info_read || !sva_read_owed || info_prn == sva_read_prn);

  a_pop_refused_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_try || pslverr == (sva_stored == 0));

  a_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(sva_queued) + 32'(sva_running) + 32'(sva_stored) <= GA_CREDIT);

  a_status_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !status_read || (prdata[11:8] == sva_queued[3:0] && prdata[16:12] == sva_stored));

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sva_abort_on || 32'(sva_abort_age) < GA_ABORT_BOUND);

  a_abort_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sva_abort_on || 32'(sva_abort_step) <= STEP_MAX);

  a_abort_age_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sva_abort_on || 32'(sva_abort_age) <= STEP_MAX * 32'(sva_abort_results) +
      32'(sva_abort_step));

  a_abort_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sva_abort_on || 32'(sva_abort_results) + 32'(sva_queued) + 32'(sva_running) <=
      GA_QUEUE_DEPTH + 1);

  a_abort_no_push :
  assert property (@(posedge clk) disable iff (!rst_n) !sva_abort_on || !push_ok);

  a_abort_busy_status :
  assert property (@(posedge clk) disable iff (!rst_n) !status_read || prdata[1] == sva_abort_on);

  a_abort_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_abort_done || (sva_queued == 0 && !sva_running));

  a_abort_units_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_abort_done || (!fft_busy && !peak_busy));

  a_aborted_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      !res_accept || (seq_res_status == GA_ST_ABORTED) == (sva_abort_on && !sva_abort_kept));

endmodule

bind ga_acq ga_job_order_sva u_job_order_sva (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .paddr         (paddr),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pwdata        (pwdata),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .job_valid     (job_valid),
    .job_prn       (job_prn),
    .seq_job_pop   (seq_job_pop),
    .seq_res_valid (seq_res_valid),
    .seq_res_status(seq_res_status),
    .seq_res_prn   (seq_res_prn),
    .regs_res_ready(regs_res_ready),
    .seq_abort_done(seq_abort_done),
    .fft_busy      (fft_busy),
    .peak_busy     (peak_busy)
);
