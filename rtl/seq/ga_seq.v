// =============================================================================
// ga_seq.v : job sequencer
// =============================================================================

module ga_seq (
    input  wire        clk,
    input  wire        rst_n,
    // job queue head
    input  wire        job_valid,
    input  wire [ 7:0] job_prn,
    input  wire [ 9:0] job_g2_init,
    input  wire [31:0] job_dopp,
    input  wire [ 5:0] job_bins,
    input  wire [ 3:0] job_len,
    input  wire [ 7:0] job_thresh,
    input  wire        job_capture,
    output wire        seq_job_pop,
    // result
    output wire        seq_res_valid,
    output wire [ 1:0] seq_res_status,
    output wire        seq_res_detect,
    output wire [ 7:0] seq_res_prn,
    output wire [ 5:0] seq_res_bin,
    output wire [ 6:0] seq_res_exp,
    output wire [10:0] seq_res_phase,
    output wire [17:0] seq_res_peak1,
    output wire [17:0] seq_res_peak2,
    output wire [47:0] seq_res_tag,
    input  wire        regs_res_ready,
    // abort
    input  wire        reg_abort,
    output wire        seq_abort,
    output wire        seq_abort_busy,
    output wire        seq_abort_done,
    output wire        seq_busy,
    // capture
    output wire        seq_cap_start,
    output wire [ 3:0] seq_cap_len,
    input  wire        cap_done,
    input  wire        cap_valid,
    input  wire [ 3:0] cap_len,
    input  wire [47:0] fe_tag,
    // cell parameters
    output wire [ 2:0] seq_cell_ms,
    output wire [31:0] seq_cell_freq,
    output wire [ 9:0] seq_g2_init,
    // transform
    output wire        seq_fft_start,
    output wire        seq_fft_code,
    input  wire        fft_done,
    input  wire        fft_busy,
    output wire        seq_p20_grant,
    // accumulator
    output wire        seq_acc_first,
    input  wire        acc_p20_done,
    // peak search
    output wire        seq_peak_grant,
    output wire        seq_scan_start,
    output wire        seq_scan_first,
    output wire [ 5:0] seq_scan_bin,
    output wire [ 7:0] seq_thresh,
    input  wire        peak_busy,
    input  wire        peak_done,
    input  wire [ 5:0] peak_best_bin,
    input  wire [10:0] peak_best_phase,
    input  wire [17:0] peak_best_p1,
    input  wire [17:0] peak_best_p2,
    input  wire [ 6:0] peak_best_exp,
    input  wire        peak_detect
);

  `include "ga_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes and states
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer STATE_W   = 3;
  localparam integer FREQ_LO_W = 20;
  localparam integer FREQ_HI_W = GA_NCO_W - FREQ_LO_W;
  localparam integer QUIET_W   = 3;

  // Units stop within 4 cycles of seq_abort. The abort is held for one more
  // cycle than that before a new job can start, so no late done pulse from
  // the aborted job can reach the next one.
  localparam [QUIET_W-1:0] QUIET_CYCLES = 3'd5;

  localparam [STATE_W-1:0] ST_IDLE   = 3'd0;
  localparam [STATE_W-1:0] ST_CAP    = 3'd1;
  localparam [STATE_W-1:0] ST_CODE   = 3'd2;
  localparam [STATE_W-1:0] ST_CELLS  = 3'd3;
  localparam [STATE_W-1:0] ST_SETTLE = 3'd4;
  localparam [STATE_W-1:0] ST_RESULT = 3'd5;
  localparam [STATE_W-1:0] ST_FLUSH  = 3'd6;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  reg  [  STATE_W-1:0] seq_state;
  reg                  seq_busy_q;
  reg                  seq_aborting_q;
  reg                  seq_abort_q;
  reg                  seq_abort_done_q;
  reg  [  QUIET_W-1:0] seq_quiet_q;

  reg  [ GA_PRN_W-1:0] seq_prn_q;
  reg  [  GA_G2_W-1:0] seq_g2_q;
  reg  [FREQ_LO_W-1:0] seq_freq_lo_q;
  reg  [FREQ_HI_W-1:0] seq_freq_hi_q;
  reg  [ GA_BIN_W-1:0] seq_bins_q;
  reg  [ GA_LEN_W-1:0] seq_len_q;
  reg  [ GA_THR_W-1:0] seq_thr_q;

  reg                  seq_cap_start_q;
  reg                  seq_fft_start_q;
  reg                  seq_fft_code_q;
  reg  [ GA_BIN_W-1:0] seq_cell_bin_q;
  reg  [  GA_MS_W-1:0] seq_cell_ms_q;
  reg                  seq_cells_done_q;
  reg  [  GA_MS_W-1:0] seq_acc_ms_q;
  reg                  seq_scan_start_q;
  reg                  seq_peak_grant_q;
  reg  [ GA_BIN_W-1:0] seq_scan_bin_q;
  reg                  seq_scans_done_q;

  reg                  seq_res_valid_q;
  reg                  seq_res_held_q;
  reg  [          1:0] seq_res_status_q;
  reg                  seq_res_detect_q;
  reg  [ GA_BIN_W-1:0] seq_res_bin_q;
  reg  [ GA_EXP_W-1:0] seq_res_exp_q;
  reg  [ GA_IDX_W-1:0] seq_res_phase_q;
  reg  [ GA_ACC_W-1:0] seq_res_peak1_q;
  reg  [ GA_ACC_W-1:0] seq_res_peak2_q;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Job intake
  // ---------------------------------------------------------------------------
  // A job is taken only once the engine has gone quiet, and never on the
  // cycle an abort arrives, so an abort always finds the job in the queue
  // or already running.
  wire seq_units_idle = !fft_busy && !peak_busy;
  wire seq_take       = (seq_state == ST_IDLE) && job_valid && !reg_abort && seq_units_idle;
  wire seq_flush_take = (seq_state == ST_FLUSH) && job_valid;
  wire seq_pop        = seq_take || seq_flush_take;

  wire seq_cap_short  = !cap_valid || (cap_len < job_len);
  wire seq_abort_new  = reg_abort && !seq_aborting_q;
  wire seq_res_accept = seq_res_valid_q && regs_res_ready;

  // reg_abort arrives one cycle after the CTRL write. A result first offered
  // on that cycle belongs to a job that was still running at the write, so
  // it is withheld for the cycle and turned into ABORTED.
  wire seq_res_late   = seq_abort_new && seq_res_valid_q && !seq_res_held_q;

  // ---------------------------------------------------------------------------
  // Cell and bin counters
  // ---------------------------------------------------------------------------
  wire seq_cell_ms_last = ({1'b0, seq_cell_ms_q} + 1'b1) == seq_len_q;
  wire seq_cell_last    = seq_cell_ms_last && (seq_cell_bin_q + 1'b1 == seq_bins_q);
  wire seq_acc_ms_last  = ({1'b0, seq_acc_ms_q} + 1'b1) == seq_len_q;
  wire seq_scan_last    = (seq_scan_bin_q + 1'b1 == seq_bins_q);
  wire seq_bin_done     = acc_p20_done && seq_acc_ms_last;

  // Carrier word of bin 0, CENTRE - floor(BINS/2) * 2^20
  wire [FREQ_HI_W-1:0] seq_freq_hi_first = job_dopp[GA_NCO_W-1:FREQ_LO_W] -
                                           {{(FREQ_HI_W - GA_BIN_W + 1) {1'b0}}, job_bins[GA_BIN_W-1:1]};

  // ---------------------------------------------------------------------------
  // Job loop
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state        <= ST_IDLE;
      seq_busy_q       <= 1'b0;
      seq_aborting_q   <= 1'b0;
      seq_abort_q      <= 1'b0;
      seq_abort_done_q <= 1'b0;
      seq_quiet_q      <= {QUIET_W{1'b0}};
      seq_cap_start_q  <= 1'b0;
      seq_fft_start_q  <= 1'b0;
      seq_fft_code_q   <= 1'b0;
      seq_cell_bin_q   <= {GA_BIN_W{1'b0}};
      seq_cell_ms_q    <= {GA_MS_W{1'b0}};
      seq_freq_hi_q    <= {FREQ_HI_W{1'b0}};
      seq_cells_done_q <= 1'b0;
      seq_acc_ms_q     <= {GA_MS_W{1'b0}};
      seq_scan_start_q <= 1'b0;
      seq_peak_grant_q <= 1'b0;
      seq_scan_bin_q   <= {GA_BIN_W{1'b0}};
      seq_scans_done_q <= 1'b0;
      seq_res_valid_q  <= 1'b0;
      seq_res_held_q   <= 1'b0;
      seq_res_status_q <= GA_ST_OK;
    end else begin
      seq_res_held_q   <= seq_res_valid_q;
      seq_cap_start_q  <= 1'b0;
      seq_fft_start_q  <= 1'b0;
      seq_scan_start_q <= 1'b0;
      seq_abort_q      <= 1'b0;
      seq_abort_done_q <= 1'b0;
      if (seq_quiet_q != {QUIET_W{1'b0}}) seq_quiet_q <= seq_quiet_q - 1'b1;

      if (seq_abort_new) begin
        // A result on offer at the CTRL write is kept, a running job ends ABORTED
        seq_aborting_q   <= 1'b1;
        seq_abort_q      <= 1'b1;
        seq_quiet_q      <= QUIET_CYCLES;
        seq_peak_grant_q <= 1'b0;
        if (seq_state == ST_IDLE) begin
          seq_state <= ST_FLUSH;
        end else if (seq_state == ST_RESULT) begin
          if (seq_res_accept) begin
            seq_state       <= ST_FLUSH;
            seq_busy_q      <= 1'b0;
            seq_res_valid_q <= 1'b0;
            seq_fft_code_q  <= 1'b0;
          end else if (seq_res_late) begin
            seq_res_status_q <= GA_ST_ABORTED;
          end
        end else if (seq_state != ST_FLUSH) begin
          seq_state        <= ST_RESULT;
          seq_res_valid_q  <= 1'b1;
          seq_res_status_q <= GA_ST_ABORTED;
        end
      end else begin
        case (seq_state)
          ST_IDLE: begin
            if (seq_take) begin
              seq_busy_q       <= 1'b1;
              seq_freq_hi_q    <= seq_freq_hi_first;
              seq_cell_bin_q   <= {GA_BIN_W{1'b0}};
              seq_cell_ms_q    <= {GA_MS_W{1'b0}};
              seq_cells_done_q <= 1'b0;
              seq_acc_ms_q     <= {GA_MS_W{1'b0}};
              seq_scan_bin_q   <= {GA_BIN_W{1'b0}};
              seq_scans_done_q <= 1'b0;
              if (job_capture) begin
                seq_state       <= ST_CAP;
                seq_cap_start_q <= 1'b1;
              end else if (seq_cap_short) begin
                seq_state        <= ST_RESULT;
                seq_res_valid_q  <= 1'b1;
                seq_res_status_q <= GA_ST_NO_CAPTURE;
              end else begin
                seq_state       <= ST_CODE;
                seq_fft_start_q <= 1'b1;
                seq_fft_code_q  <= 1'b1;
              end
            end
          end

          ST_CAP: begin
            if (cap_done) begin
              seq_state       <= ST_CODE;
              seq_fft_start_q <= 1'b1;
              seq_fft_code_q  <= 1'b1;
            end
          end

          ST_CODE: begin
            if (fft_done) begin
              seq_state       <= ST_CELLS;
              seq_fft_start_q <= 1'b1;
              seq_fft_code_q  <= 1'b0;
            end
          end

          ST_CELLS: begin
            // Next cell on the cycle after fft_done
            if (fft_done) begin
              if (seq_cell_last) begin
                seq_cells_done_q <= 1'b1;
              end else begin
                seq_fft_start_q <= 1'b1;
                if (seq_cell_ms_last) begin
                  seq_cell_ms_q  <= {GA_MS_W{1'b0}};
                  seq_cell_bin_q <= seq_cell_bin_q + 1'b1;
                  seq_freq_hi_q  <= seq_freq_hi_q + 1'b1;
                end else begin
                  seq_cell_ms_q <= seq_cell_ms_q + 1'b1;
                end
              end
            end

            // Scan of a bin once its last millisecond is accumulated
            if (acc_p20_done) begin
              seq_acc_ms_q <= seq_acc_ms_last ? {GA_MS_W{1'b0}} : seq_acc_ms_q + 1'b1;
            end
            if (seq_bin_done) begin
              seq_scan_start_q <= 1'b1;
              seq_peak_grant_q <= 1'b1;
            end
            if (peak_done) begin
              seq_peak_grant_q <= 1'b0;
              if (seq_scan_last) seq_scans_done_q <= 1'b1;
              else seq_scan_bin_q <= seq_scan_bin_q + 1'b1;
            end

            if (seq_cells_done_q && seq_scans_done_q) seq_state <= ST_SETTLE;
          end

          // peak_detect trails the best bin registers by two cycles
          ST_SETTLE: begin
            seq_state        <= ST_RESULT;
            seq_res_valid_q  <= 1'b1;
            seq_res_status_q <= GA_ST_OK;
          end

          ST_RESULT: begin
            if (seq_res_accept) begin
              seq_state       <= seq_aborting_q ? ST_FLUSH : ST_IDLE;
              seq_fft_code_q  <= 1'b0;
              seq_busy_q      <= 1'b0;
              seq_res_valid_q <= 1'b0;
            end
          end

          ST_FLUSH: begin
            if (seq_flush_take) begin
              seq_state        <= ST_RESULT;
              seq_busy_q       <= 1'b1;
              seq_res_valid_q  <= 1'b1;
              seq_res_status_q <= GA_ST_ABORTED;
            end else if (seq_quiet_q == {QUIET_W{1'b0}}) begin
              seq_state        <= ST_IDLE;
              seq_aborting_q   <= 1'b0;
              seq_abort_done_q <= 1'b1;
            end
          end

          default: begin
            seq_state <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job fields
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_prn_q     <= {GA_PRN_W{1'b0}};
      seq_g2_q      <= {GA_G2_W{1'b0}};
      seq_freq_lo_q <= {FREQ_LO_W{1'b0}};
      seq_bins_q    <= {GA_BIN_W{1'b0}};
      seq_len_q     <= {GA_LEN_W{1'b0}};
      seq_thr_q     <= {GA_THR_W{1'b0}};
    end else if (seq_pop) begin
      seq_prn_q     <= job_prn;
      seq_g2_q      <= job_g2_init;
      seq_freq_lo_q <= job_dopp[FREQ_LO_W-1:0];
      seq_bins_q    <= job_bins;
      seq_len_q     <= job_len;
      seq_thr_q     <= job_thresh;
    end
  end

  // ---------------------------------------------------------------------------
  // Result fields
  // ---------------------------------------------------------------------------
  // Only an OK result takes the best bin. Every other status is loaded with
  // zero fields, and a kept result is never reloaded.
  wire seq_res_load_ok = !seq_abort_new && (seq_state == ST_SETTLE);
  wire seq_res_load_zero = (seq_abort_new && seq_state != ST_RESULT && seq_state != ST_FLUSH) ||
                           seq_res_late || (!seq_abort_new && (seq_take || seq_flush_take));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_res_detect_q <= 1'b0;
      seq_res_bin_q    <= {GA_BIN_W{1'b0}};
      seq_res_exp_q    <= {GA_EXP_W{1'b0}};
      seq_res_phase_q  <= {GA_IDX_W{1'b0}};
      seq_res_peak1_q  <= {GA_ACC_W{1'b0}};
      seq_res_peak2_q  <= {GA_ACC_W{1'b0}};
    end else if (seq_res_load_ok) begin
      seq_res_detect_q <= peak_detect;
      seq_res_bin_q    <= peak_best_bin;
      seq_res_exp_q    <= peak_best_exp;
      seq_res_phase_q  <= peak_best_phase;
      seq_res_peak1_q  <= peak_best_p1;
      seq_res_peak2_q  <= peak_best_p2;
    end else if (seq_res_load_zero) begin
      seq_res_detect_q <= 1'b0;
      seq_res_bin_q    <= {GA_BIN_W{1'b0}};
      seq_res_exp_q    <= {GA_EXP_W{1'b0}};
      seq_res_phase_q  <= {GA_IDX_W{1'b0}};
      seq_res_peak1_q  <= {GA_ACC_W{1'b0}};
      seq_res_peak2_q  <= {GA_ACC_W{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // fe_tag is held by ga_fe until the next capture starts, and no capture
  // can start while a result is on offer, so the tag is not copied.
  assign seq_job_pop    = seq_pop;

  assign seq_res_valid  = seq_res_valid_q && !seq_res_late;
  assign seq_res_status = seq_res_status_q;
  assign seq_res_detect = seq_res_detect_q;
  assign seq_res_prn    = seq_prn_q;
  assign seq_res_bin    = seq_res_bin_q;
  assign seq_res_exp    = seq_res_exp_q;
  assign seq_res_phase  = seq_res_phase_q;
  assign seq_res_peak1  = seq_res_peak1_q;
  assign seq_res_peak2  = seq_res_peak2_q;
  assign seq_res_tag    = (seq_res_status_q == GA_ST_OK) ? fe_tag : {GA_TAG_W{1'b0}};

  assign seq_abort      = seq_abort_q;
  assign seq_abort_busy = seq_aborting_q;
  assign seq_abort_done = seq_abort_done_q;
  assign seq_busy       = seq_busy_q;

  assign seq_cap_start  = seq_cap_start_q;
  assign seq_cap_len    = seq_len_q;

  assign seq_cell_ms    = seq_cell_ms_q;
  assign seq_cell_freq  = {seq_freq_hi_q, seq_freq_lo_q};
  assign seq_g2_init    = seq_g2_q;

  assign seq_fft_start  = seq_fft_start_q;
  assign seq_fft_code   = seq_fft_code_q;
  assign seq_p20_grant  = !seq_peak_grant_q;

  assign seq_acc_first  = (seq_cell_ms_q == {GA_MS_W{1'b0}});

  assign seq_peak_grant = seq_peak_grant_q;
  assign seq_scan_start = seq_scan_start_q;
  assign seq_scan_first = (seq_scan_bin_q == {GA_BIN_W{1'b0}});
  assign seq_scan_bin   = seq_scan_bin_q;
  assign seq_thresh     = seq_thr_q;

endmodule
