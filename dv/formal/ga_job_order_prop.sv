// =============================================================================
// ga_job_order_prop.sv : job order, counts and abort bound properties
// =============================================================================

module ga_job_order_prop #(
    parameter integer QUEUE_DEPTH  = 2,
    parameter integer RESULT_DEPTH = 4,
    parameter integer CREDIT       = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [                     7:0] track_label,
    // APB3
    input wire [                    11:0] paddr,
    input wire                            psel,
    input wire                            penable,
    input wire                            pwrite,
    input wire [                    31:0] pwdata,
    input wire [                    31:0] prdata,
    input wire                            pready,
    input wire                            pslverr,
    // queue head and result handshakes
    input wire                            job_valid,
    input wire [                     7:0] job_prn,
    input wire                            seq_job_pop,
    input wire                            seq_res_valid,
    input wire [                     1:0] seq_res_status,
    input wire [                     7:0] seq_res_prn,
    input wire                            regs_res_ready,
    // abort
    input wire                            reg_abort,
    input wire                            seq_abort,
    input wire                            seq_abort_done,
    input wire                            fft_busy,
    input wire                            peak_busy,
    // ga_regs state
    input wire                            regs_live,
    input wire                            regs_stall,
    input wire                            regs_abort,
    input wire [                     7:0] regs_stage_prn,
    input wire [ $clog2(QUEUE_DEPTH)-1:0] regs_queue_wr_ptr,
    input wire [ $clog2(QUEUE_DEPTH)-1:0] regs_queue_rd_ptr,
    input wire [                     3:0] regs_queue_count,
    input wire                            regs_running,
    input wire                            regs_head_valid,
    input wire                            regs_head_fill,
    input wire [                     7:0] regs_head_prn,
    input wire [$clog2(RESULT_DEPTH)-1:0] regs_res_wr_ptr,
    input wire [$clog2(RESULT_DEPTH)-1:0] regs_res_rd_ptr,
    input wire [                     4:0] regs_res_count,
    input wire                            regs_res_row,
    input wire                            regs_rd_s1,
    input wire                            regs_rd_s2,
    input wire                            regs_rd_empty_s1,
    input wire                            regs_rd_empty_s2,
    input wire [                     7:0] regs_row_s2_prn,
    input wire [                    63:0] ram_rdata,
    input wire [       8*QUEUE_DEPTH-1:0] ram_job_prn,
    input wire [      8*RESULT_DEPTH-1:0] ram_info_prn,
    // ga_seq state
    input wire [                     2:0] seq_state,
    input wire                            seq_busy_q,
    input wire                            seq_res_held,
    input wire                            seq_aborting,
    input wire [                     2:0] seq_quiet,
    input wire [                     7:0] seq_prn
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes and codes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer QUEUE_PTR_W  = $clog2(QUEUE_DEPTH);
  localparam integer RESULT_PTR_W = $clog2(RESULT_DEPTH);
  localparam integer COUNT_W      = 5;
  localparam integer AGE_W        = 10;
  localparam integer ROW_PRN_LSB  = 3;

  // Longest gap between two steps of an abort: the write, each result
  // accepted and the end of the abort
  localparam integer STEP_MAX     = 8;

  localparam [1:0] AT_NONE   = 2'd0;
  localparam [1:0] AT_QUEUE  = 2'd1;
  localparam [1:0] AT_ENGINE = 2'd2;
  localparam [1:0] AT_FIFO   = 2'd3;

  localparam [2:0] ST_IDLE   = 3'd0;
  localparam [2:0] ST_RESULT = 3'd5;
  localparam [2:0] ST_FLUSH  = 3'd6;

  // ---------------------------------------------------------------------------
  // Events at the ports
  // ---------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------
  // Ghost counts
  // ---------------------------------------------------------------------------
  // Jobs accepted and not taken, the job running, and results stored and not
  // popped, each counted from the handshakes alone.
  reg  [COUNT_W-1:0] queued;
  reg                running;
  reg  [COUNT_W-1:0] stored;
  reg  [        7:0] staged_prn;
  reg                access_q;
  reg                out_of_reset;

  wire               read_first = psel && penable && !access_q && !pwrite &&
                                  (paddr == GA_REG_RES_INFO);
  // verilog_format: on

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued       <= {COUNT_W{1'b0}};
      running      <= 1'b0;
      stored       <= {COUNT_W{1'b0}};
      staged_prn   <= 8'd0;
      access_q     <= 1'b0;
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
      queued       <= queued + push_ok - take;
      running      <= running + take - res_accept;
      stored       <= stored + res_accept - pop_ok;
      access_q     <= psel && penable && !pready;
      if (write_done && paddr == GA_REG_JOB_CODE) staged_prn <= pwdata[7:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked job
  // ---------------------------------------------------------------------------
  // The first accepted push that carries track_label is followed through the
  // queue, the engine and the result FIFO. ahead counts the jobs or results
  // that must leave the same stage before it.
  reg  [        1:0] track_at;
  reg                track_used;
  reg  [COUNT_W-1:0] track_ahead;
  reg  [COUNT_W-1:0] track_behind;
  reg                read_expect;

  wire               track_push = push_ok && (staged_prn == track_label);
  wire               track_head = (track_at == AT_FIFO) && (track_ahead == 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_at     <= AT_NONE;
      track_used   <= 1'b0;
      track_ahead  <= {COUNT_W{1'b0}};
      track_behind <= {COUNT_W{1'b0}};
      read_expect  <= 1'b0;
    end else begin
      case (track_at)
        AT_NONE: begin
          if (track_push && !track_used) begin
            track_at     <= AT_QUEUE;
            track_used   <= 1'b1;
            track_ahead  <= queued - take;
            track_behind <= queued + running + stored;
          end
        end
        AT_QUEUE: begin
          if (take && track_ahead == 0) track_at <= AT_ENGINE;
          else if (take) track_ahead <= track_ahead - 1'b1;
        end
        AT_ENGINE: begin
          if (res_accept) begin
            track_at    <= AT_FIFO;
            track_ahead <= stored - pop_ok;
          end
        end
        default: begin
          if (pop_ok && track_ahead == 0) track_at <= AT_NONE;
          else if (pop_ok) track_ahead <= track_ahead - 1'b1;
        end
      endcase

      // A result on offer in the first access cycle of a read goes first
      if (read_first) begin
        read_expect <= track_head || ((track_at == AT_ENGINE) && seq_res_valid && (stored == 0));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Abort ghost
  // ---------------------------------------------------------------------------
  // abort_age counts cycles from the CTRL write, abort_step cycles from the
  // write, the last result accepted or the end. A write on the cycle an
  // abort ends starts a new one.
  reg              abort_on;
  reg  [AGE_W-1:0] abort_age;
  reg  [AGE_W-1:0] abort_step;
  reg  [      4:0] abort_results;
  reg              abort_kept;

  wire             abort_start = abort_write && (!abort_on || seq_abort_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_on      <= 1'b0;
      abort_age     <= {AGE_W{1'b0}};
      abort_step    <= {AGE_W{1'b0}};
      abort_results <= 5'd0;
      abort_kept    <= 1'b0;
    end else begin
      if (abort_start) begin
        abort_on      <= 1'b1;
        abort_age     <= 1;
        abort_step    <= 1;
        abort_results <= 5'd0;
      end else if (abort_on) begin
        if (seq_abort_done) abort_on <= 1'b0;
        abort_age <= abort_age + 1'b1;
        if (res_accept) begin
          abort_step    <= 1;
          abort_results <= abort_results + 1'b1;
        end else begin
          abort_step <= abort_step + 1'b1;
        end
      end

      if (abort_start) abort_kept <= seq_res_valid && !regs_res_ready;
      else if (res_accept) abort_kept <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The label is never zero, because an empty FIFO reads as zero, and no
  // other job accepted after the tracked one carries it. The engine never
  // looks at the label, so one label stands for every job.
  always @(posedge clk) begin
    label_nonzero : assume (track_label != 8'd0);
    label_once : assume (!(track_push && track_used));
  end

  // ---------------------------------------------------------------------------
  // Order, loss and duplication
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      take_in_order :
      assert (!take || ((job_prn == track_label) == (track_at == AT_QUEUE && track_ahead == 0)));
      take_valid : assert (!take || job_valid);
      result_of_job :
      assert (!res_accept || ((seq_res_prn == track_label) == (track_at == AT_ENGINE)));
      result_running : assert (!res_accept || running);
      read_in_order : assert (!info_read || ((info_prn == track_label) == track_head));
      read_after_write : assert (!info_read || !read_expect || (info_prn == track_label));
      pop_refused_empty : assert (!pop_try || (pslverr == (stored == 0)));
      queued_count : assert (regs_queue_count == queued);
      running_flag : assert (regs_running == running);
      stored_count : assert (regs_res_count == stored);
      credit_held : assert (queued + running + stored <= CREDIT);
      status_counts :
      assert (!status_read || ((prdata[11:8] == queued[3:0]) && (prdata[16:12] == stored)));
    end
  end

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      abort_bound : assert (!abort_on || abort_age < GA_ABORT_BOUND);
      abort_step_bound : assert (!abort_on || abort_step <= STEP_MAX);
      abort_age_steps : assert (!abort_on || abort_age <= STEP_MAX * abort_results + abort_step);
      abort_jobs : assert (!abort_on || abort_results + queued + running <= QUEUE_DEPTH + 1);
      abort_no_push : assert (!abort_on || !push_ok);
      abort_busy_status : assert (!status_read || prdata[1] == abort_on);
      abort_flushed : assert (!seq_abort_done || (queued == 0 && !running));
      abort_units_idle : assert (!seq_abort_done || (!fft_busy && !peak_busy));
      aborted_in_abort :
      assert (!res_accept || (seq_res_status == GA_ST_ABORTED) == (abort_on && !abort_kept));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // These hold the design state to the ghost model so that induction closes.
  // Each one is an assertion and is proved with the properties.
  wire [QUEUE_PTR_W-1:0] queue_span = regs_queue_wr_ptr - regs_queue_rd_ptr;
  wire [RESULT_PTR_W-1:0] fifo_span = regs_res_wr_ptr - regs_res_rd_ptr;
  wire [7:0] ram_head_prn = ram_job_prn[regs_queue_rd_ptr*8+:8];
  wire [7:0] ram_write_prn = ram_info_prn[regs_res_wr_ptr*8+:8];
  wire [7:0] ram_read_prn = ram_info_prn[regs_res_rd_ptr*8+:8];
  wire res_read = psel && penable && !pwrite && (paddr == GA_REG_RES_INFO);

  always @(posedge clk) begin
    if (rst_n) begin
      // counts and pointers
      inv_queue_depth : assert (queued <= QUEUE_DEPTH);
      inv_fifo_depth : assert (stored <= RESULT_DEPTH);
      inv_queue_span : assert (queue_span == queued[QUEUE_PTR_W-1:0]);
      inv_fifo_span : assert (fifo_span == stored[RESULT_PTR_W-1:0]);
      inv_live : assert (regs_live || !out_of_reset);
      inv_stall : assert (regs_stall == access_q);
      inv_staged : assert (regs_stage_prn == staged_prn);

      // head register
      inv_head_queued : assert (!regs_head_valid || queued != 0);
      inv_fill_queued : assert (!regs_head_fill || (queued != 0 && !regs_head_valid));
      inv_fill_row : assert (!regs_head_fill || ram_rdata[7:0] == ram_head_prn);
      inv_head_row : assert (!regs_head_valid || regs_head_prn == ram_head_prn);

      // result write and read pipeline
      inv_row_offer : assert (!regs_res_row || (seq_res_valid && stored < RESULT_DEPTH));
      inv_row_prn : assert (!regs_res_row || ram_write_prn == seq_res_prn);
      inv_rd_exclusive : assert (!(regs_rd_s1 && regs_rd_s2));
      inv_rd_s1_access : assert (!regs_rd_s1 || (psel && penable && !pwrite && access_q));
      inv_rd_s2_access : assert (!regs_rd_s2 || (psel && penable && !pwrite && access_q));
      inv_rd_s1_empty : assert (!regs_rd_s1 || regs_rd_empty_s1 == (stored == 0));
      inv_rd_s2_empty : assert (!regs_rd_s2 || regs_rd_empty_s2 == (stored == 0));
      inv_rd_s1_row :
      assert (!(regs_rd_s1 && res_read && !regs_rd_empty_s1) ||
              ram_rdata[ROW_PRN_LSB+:8] == ram_read_prn);
      inv_rd_s2_row :
      assert (!(regs_rd_s2 && res_read && !regs_rd_empty_s2) || regs_row_s2_prn == ram_read_prn);

      // sequencer
      inv_seq_state : assert (seq_state <= ST_FLUSH);
      inv_seq_busy : assert (seq_busy_q == running);
      inv_seq_busy_state : assert (seq_busy_q == (seq_state != ST_IDLE && seq_state != ST_FLUSH));
      inv_seq_offer :
      assert (seq_res_valid == (seq_state == ST_RESULT && !(reg_abort && !seq_res_held)));
      inv_seq_flush : assert (seq_state != ST_FLUSH || seq_aborting);
      inv_seq_abort_state :
      assert (!seq_aborting || seq_state == ST_RESULT || seq_state == ST_FLUSH);
      inv_seq_quiet : assert (seq_quiet <= 3'd5 && (seq_aborting || seq_quiet == 3'd0));
      inv_seq_label : assert (!seq_busy_q || ((seq_prn == track_label) == (track_at == AT_ENGINE)));
      inv_engine_busy : assert (track_at != AT_ENGINE || seq_busy_q);

      // abort handshake
      inv_abort_pulse : assert (!reg_abort || (regs_abort && !seq_aborting));
      inv_abort_held : assert (!seq_aborting || regs_abort);
      inv_abort_after : assert (!regs_abort || reg_abort || seq_aborting || seq_abort_done);
      inv_abort_done : assert (!seq_abort_done || (regs_abort && !seq_aborting));
      inv_abort_ghost : assert (abort_on == regs_abort);
      inv_abort_pulse_quiet : assert (seq_abort == (seq_quiet == 3'd5));
      inv_kept :
      assert (!abort_kept || (seq_res_valid && abort_on && seq_res_status != GA_ST_ABORTED));
      inv_offer_status :
      assert (!seq_res_valid || (seq_res_status == GA_ST_ABORTED) == (abort_on && !abort_kept));
      inv_row_held : assert (!regs_res_row || seq_res_held);
      inv_unit_abort : assert (!seq_abort || seq_aborting);

      // tracked job
      inv_track_queue : assert (track_at != AT_QUEUE || track_ahead < queued);
      inv_track_fifo : assert (track_at != AT_FIFO || track_ahead < stored);
      inv_track_used : assert (track_at == AT_NONE || track_used);
      inv_head_label :
      assert (!regs_head_valid ||
              ((regs_head_prn == track_label) == (track_at == AT_QUEUE && track_ahead == 0)));
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin : g_queue_slot
      localparam [QUEUE_PTR_W-1:0] SLOT = slot;
      wire [QUEUE_PTR_W-1:0] place = SLOT - regs_queue_rd_ptr;
      wire held = ({1'b0, place} < queued);
      wire label = (ram_job_prn[slot*8+:8] == track_label);
      always @(posedge clk) begin
        if (rst_n) begin
          inv_slot_label :
          assert (!held || label == ((track_at == AT_QUEUE) && (track_ahead == place)));
        end
      end
    end

    for (slot = 0; slot < RESULT_DEPTH; slot = slot + 1) begin : g_fifo_entry
      localparam [RESULT_PTR_W-1:0] SLOT = slot;
      wire [RESULT_PTR_W-1:0] place = SLOT - regs_res_rd_ptr;
      wire held = ({1'b0, place} < stored);
      wire label = (ram_info_prn[slot*8+:8] == track_label);
      always @(posedge clk) begin
        if (rst_n) begin
          inv_entry_label :
          assert (!held || label == ((track_at == AT_FIFO) && (track_ahead == place)));
        end
      end
    end
  endgenerate

endmodule
