// =============================================================================
// ga_trk_buf_formal.sv : tracking bank for the buffer and RAM port proofs
// =============================================================================

module ga_trk_buf_formal #(
    parameter integer CHANNELS    = 4,
    parameter integer BLOCK_WORDS = 4,
    parameter integer SCRIPT      = 0
) (
    input wire        clk,
    input wire        free_valid,
    input wire [ 1:0] free_i,
    input wire [ 1:0] free_q,
    input wire [47:0] free_count,
    input wire [13:0] free_paddr,
    input wire        free_psel,
    input wire        free_penable,
    input wire        free_pwrite,
    input wire [31:0] free_pwdata
);

  localparam integer SCRIPT_FREE = 0;
  localparam integer SCRIPT_FAST = 1;
  localparam integer SCRIPT_PACED = 2;
  localparam integer SCRIPT_EARLY = 3;

  // Reset in the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire        fe_valid;
  wire [ 1:0] fe_i;
  wire [ 1:0] fe_q;
  wire [47:0] fe_count;
  wire [13:0] paddr;
  wire        psel;
  wire        penable;
  wire        pwrite;
  wire [31:0] pwdata;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        irq;

  // ---------------------------------------------------------------------------
  // Bank
  // ---------------------------------------------------------------------------
  ga_trk #(
      .CHANNELS   (CHANNELS),
      .BLOCK_WORDS(BLOCK_WORDS)
  ) u_trk (
      .clk     (clk),
      .rst_n   (rst_n),
      .fe_valid(fe_valid),
      .fe_i    (fe_i),
      .fe_q    (fe_q),
      .fe_count(fe_count),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .irq     (irq)
  );

  // ---------------------------------------------------------------------------
  // Cover script
  // ---------------------------------------------------------------------------
  // The proofs leave the sample port and the bus free and assume no rule of
  // either. The cover tasks drive a fixed trace instead, because a free one
  // is too slow to search at their depth. The bank is enabled, channel 0 is
  // started at sample 0, one COEF word is written, a TIC is armed and
  // RPT_HI is read. SCRIPT_FAST then can send a sample every cycle from the end
  // of the coefficient clear, which can overrun the block after the one that
  // runs channel 0. SCRIPT_EARLY can send a sample every cycle from the CTRL
  // write, so that two blocks are handed over before channel 0 is live. Its
  // TIC lies beyond the trace, because a set-complete marker would hold
  // block 0 until the loop engine starts. SCRIPT_PACED sends samples once
  // channel 0 is live and holds them while the correlator is busy, so that
  // the START and the TIC at sample 8 fall in block 0 and no block is
  // overrun.
  localparam [2:0] SCRIPT_LEN = 3'd6;
  localparam [31:0] TIC_SAMPLE = (SCRIPT == SCRIPT_EARLY) ? 32'h0001_0000 : 32'd8;

  reg  [ 2:0] script_step;
  reg         script_setup;
  reg         script_access;
  reg  [13:0] script_addr;
  reg  [31:0] script_data;
  reg         script_write;
  reg         script_run;
  reg  [47:0] script_count;
  wire        script_valid;

  always @(*) begin
    script_write = 1'b1;
    script_data  = 32'd0;
    case (script_step)
      3'd0: begin
        script_addr = 14'h004;
        script_data = 32'd1;
      end
      3'd1: begin
        script_addr = 14'h098;
        script_data = 32'h0000_0001;
      end
      3'd2: script_addr = 14'h100;
      3'd3: begin
        script_addr = 14'h010;
        script_data = TIC_SAMPLE;
      end
      3'd4: script_addr = 14'h014;
      default: begin
        script_addr  = 14'h034;
        script_write = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      script_step   <= 3'd0;
      script_setup  <= 1'b0;
      script_access <= 1'b0;
    end else if (script_access) begin
      if (pready) begin
        script_access <= 1'b0;
        script_step   <= script_step + 3'd1;
      end
    end else if (script_setup) begin
      script_setup  <= 1'b0;
      script_access <= 1'b1;
    end else if (u_trk.rst_sync_n && script_step < SCRIPT_LEN) begin
      script_setup <= 1'b1;
    end
  end

  // Samples
  reg script_ready;

  always @(*) begin
    case (SCRIPT)
      SCRIPT_FAST: script_ready = (script_step == SCRIPT_LEN) && !u_trk.u_loop.u_coef.clear_q;
      SCRIPT_PACED: script_ready = (script_step == SCRIPT_LEN) && u_trk.loop_live[0];
      default: script_ready = (script_step != 3'd0);
    endcase
  end

  // After the start the fast and early traces leave each sample to the
  // solver, so that the covers that need a buffer write to meet a correlator
  // request do not hang on one fixed phase of the correlator schedule.
  assign script_valid = script_run && ((SCRIPT == SCRIPT_PACED) ? !u_trk.corr_busy : free_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      script_run   <= 1'b0;
      script_count <= 48'd0;
    end else begin
      if (script_ready) script_run <= 1'b1;
      if (script_valid) script_count <= script_count + 48'd1;
    end
  end

  generate
    if (SCRIPT == SCRIPT_FREE) begin : g_free
      assign fe_valid = free_valid;
      assign fe_i     = free_i;
      assign fe_q     = free_q;
      assign fe_count = free_count;
      assign paddr    = free_paddr;
      assign psel     = free_psel;
      assign penable  = free_penable;
      assign pwrite   = free_pwrite;
      assign pwdata   = free_pwdata;
    end else begin : g_script
      assign fe_valid = script_valid;
      assign fe_i     = 2'd0;
      assign fe_q     = 2'd0;
      assign fe_count = script_count;
      assign paddr    = script_addr;
      assign psel     = script_setup || script_access;
      assign penable  = script_access;
      assign pwrite   = script_write;
      assign pwdata   = script_data;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // They name registers of the units, so a change of the buffer, the block
  // or slot sequence or the loop engine states can leave the proof failing
  // until they are updated.
  localparam integer LAST_WORD_I = BLOCK_WORDS - 1;
  localparam [6:0] LAST_WORD = LAST_WORD_I[6:0];
  localparam [2:0] BK_IDLE = 3'd0;
  localparam [2:0] BK_RUN = 3'd5;
  localparam [3:0] SL_IDLE = 4'd0;
  localparam [3:0] SL_RUN = 4'd8;
  localparam [3:0] SL_DONE = 4'd12;
  localparam [3:0] ENG_IDLE = 4'd0;
  localparam [3:0] ENG_OVR = 4'd8;

  // verilog_format: off
  wire       sys_rst_n   = u_trk.rst_sync_n;
  wire       buf_half    = u_trk.u_buf.buf_half_q;
  wire       buf_wr      = u_trk.u_buf.buf_wr_q;
  wire       buf_wr_last = u_trk.u_buf.buf_wr_last_q;
  wire [7:0] buf_wr_addr = u_trk.u_buf.buf_wr_addr_q;
  wire [6:0] buf_word    = u_trk.u_buf.buf_word_q;
  wire       buf_halted  = u_trk.u_buf.buf_halted_q;
  wire       read_half   = u_trk.u_buf_prop.read_half;
  wire       halt_seen   = u_trk.u_buf_prop.halt_seen;
  wire [2:0] bk_state    = u_trk.u_corr.u_tic.bk_state;
  wire       bk_busy     = u_trk.u_corr.u_tic.bk_busy;
  wire       bk_half     = u_trk.u_corr.u_tic.bk_half;
  wire [3:0] sl_state    = u_trk.u_corr.u_slot.sl_state;
  wire       f0_valid    = u_trk.u_corr.u_front.f0_valid;
  wire       front_full  = f0_valid || u_trk.u_corr.u_front.f1_valid ||
                           u_trk.u_corr.u_front.f3_valid;
  wire       snap_second = u_trk.u_corr.u_snap.second;
  wire [3:0] eng_state   = u_trk.u_loop.u_seq.eng_state_q;
  wire       coef_clear  = u_trk.u_loop.u_coef.clear_q;
  // verilog_format: on

  always @(posedge clk) begin
    if (sys_rst_n) begin
      // writer
      inv_word_range : assert (buf_word <= LAST_WORD);
      inv_last_flag : assert (buf_wr_last == (buf_wr && buf_wr_addr[6:0] == LAST_WORD));
      inv_write_half : assert (!buf_wr || (buf_wr_addr[7] == (buf_half ^ buf_wr_last)));
      inv_write_word : assert (!buf_wr || buf_wr_last || (buf_wr_addr[6:0] + 7'd1 == buf_word));
      inv_halt_ghost : assert (buf_halted == halt_seen);
      inv_halt_quiet : assert (!buf_halted || (!buf_wr && !bk_busy));

      // handover
      inv_read_half : assert (bk_half == read_half);
      inv_busy_state : assert (bk_busy == (bk_state != BK_IDLE));
      inv_busy_half : assert (!bk_busy || ((buf_half == bk_half) == buf_wr_last));

      // slots, front and snapshot
      inv_slot_legal : assert (sl_state <= SL_DONE);
      inv_slot_block : assert (sl_state == SL_IDLE || sl_state == SL_DONE || bk_state == BK_RUN);
      inv_front_run : assert (!front_full || sl_state == SL_RUN);
      inv_snap_second : assert (!snap_second || (f0_valid && sl_state == SL_RUN));

      // loop engine
      inv_eng_legal : assert (eng_state <= ENG_OVR);
      inv_clear_engine : assert (!coef_clear || eng_state == ENG_IDLE || eng_state == ENG_OVR);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability covers
  // ---------------------------------------------------------------------------
  // verilog_format: off
  wire       buf_we      = u_trk.buf_ram_we;
  wire       buf_top     = u_trk.buf_ram_addr[7];
  wire       blk_valid   = u_trk.buf_blk_valid;
  wire       blk_half    = u_trk.buf_blk_half;
  wire       corr_busy   = u_trk.corr_busy;
  wire       path_write  = u_trk.u_loop.path_ram_en && u_trk.u_loop.path_ram_we;
  wire       coef_write  = u_trk.loop_cf_gnt && u_trk.regs_cf_we;
  wire       ctl_both    = u_trk.corr_ctl_req && u_trk.u_loop.u_ctl.eng_ctl_req;
  // verilog_format: on

  generate
    if (SCRIPT == SCRIPT_FAST) begin : g_cover_fast
      always @(posedge clk) begin
        if (sys_rst_n) begin
          c_write_half0 : cover (buf_we && !buf_top);
          c_write_half1 : cover (buf_we && buf_top);
          c_handover_half0 : cover (blk_valid && !blk_half);
          c_write_while_read : cover (buf_we && corr_busy && buf_top != read_half);
          c_read_refused : cover (u_trk.corr_rd_req && buf_we);
          c_overrun : cover (u_trk.buf_ovr);
          c_halted : cover (buf_halted && fe_valid);
        end
      end
    end
    if (SCRIPT == SCRIPT_EARLY) begin : g_cover_early
      always @(posedge clk) begin
        if (sys_rst_n) begin
          c_handover_half1 : cover (blk_valid && blk_half);
          c_ctl_both_request : cover (ctl_both);
        end
      end
    end
    if (SCRIPT == SCRIPT_PACED) begin : g_cover_paced
      always @(posedge clk) begin
        if (sys_rst_n) begin
          c_state_row_write : cover (u_trk.u_ram_prop.slot_write);
          c_state_snap_write : cover (u_trk.u_ram_prop.snap_write);
          c_ctl_write : cover (u_trk.loop_ctl_ram_we);
          c_loop_clear_write : cover (coef_clear);
          c_loop_coef_write : cover (coef_write);
          c_loop_engine_write : cover (path_write);
          c_rpt_read : cover (u_trk.u_ram_prop.regs_read);
          c_rpt_report_write : cover (u_trk.u_ram_prop.regs_push);
          c_rpt_meas_write : cover (u_trk.u_ram_prop.regs_meas);
        end
      end
    end
  endgenerate

endmodule
