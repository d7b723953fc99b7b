// =============================================================================
// tb_gl_trk.sv : gate-level testbench of the synthesized ga_trk
// =============================================================================

`timescale 1ns / 1ps

module tb_gl_trk;

  // Register offsets and reset values, made from sw/include/ga_trk_regs.h
  `include "gl_trk_regs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam real    CLK_HALF_NS     = 7.637;
  localparam real    DRIVE_DELAY     = 1.0;
  localparam integer APB_WAIT_LIMIT  = 256;
  localparam integer SLOW_WAIT_MAX   = 6;
  localparam integer COEF_WAIT_MIN   = 2;
  localparam integer COEF_WAIT_MAX   = 210;
  localparam integer BUSY_LIMIT      = 400;
  localparam integer CHANNELS        = 48;
  localparam integer MEAS_WORDS      = 8;
  localparam integer COEF_WORDS      = 32;
  localparam integer SAMPLE_MAX      = 262144;
  localparam integer WRITE_MAX       = 64;
  localparam integer REPORT_MAX      = 256;
  localparam integer SET_MAX         = 32;
  localparam integer SET_WORDS       = 11;
  localparam integer JOB_WORDS       = 11;
  localparam integer POLL_CYCLES     = 1500;
  localparam integer QUIET_CYCLES    = 4096;
  localparam integer LOAD_BLOCK_MAX  = 8192;
  localparam integer LOAD_UPDATE_MAX = 128;

  localparam [13:0]  RANGE_COEF_END = 14'h180;
  localparam [13:0]  RANGE_MEAS_END = 14'h1600;
  localparam [31:0]  IRQ_ALL        = 32'h0000_003F;
  localparam [31:0]  STATUS_ENABLED = 32'h0000_0001;
  localparam [31:0]  STATUS_BUSY    = 32'h0000_0004;
  localparam integer RPT_PROMPT     = 52;

  // job file words
  localparam integer JW_BASE_LO     = 0;
  localparam integer JW_BASE_HI     = 1;
  localparam integer JW_SAMPLES     = 2;
  localparam integer JW_PERIOD      = 3;
  localparam integer JW_WRITES      = 4;
  localparam integer JW_REPORTS     = 5;
  localparam integer JW_SETS        = 6;
  localparam integer JW_CHANNEL     = 7;
  localparam integer JW_CMD_ERR     = 8;
  localparam integer JW_PROMPTS     = 9;
  localparam integer JW_BLOCKS      = 10;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  reg         clk = 1'b0;
  reg         rst_n = 1'b1;
  reg         fe_valid = 1'b0;
  reg  [ 1:0] fe_i = 2'd0;
  reg  [ 1:0] fe_q = 2'd0;
  reg  [47:0] fe_count = 48'd0;
  reg  [13:0] paddr = 14'd0;
  reg         psel = 1'b0;
  reg         penable = 1'b0;
  reg         pwrite = 1'b0;
  reg  [31:0] pwdata = 32'd0;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        irq;

  ga_trk dut (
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

  always #(CLK_HALF_NS) clk = ~clk;

  // Power-on reset falls 1 ns after time zero, with every flop and RAM at X.
  initial #(DRIVE_DELAY) rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  integer check_count = 0;
  integer error_count = 0;
  integer cycle = 0;
  integer cycle_limit = 1000;
  string  test_name;

  integer x_errors = 0;

  task finish_test;
    begin
      if (x_errors != 0) begin
        error_count = error_count + x_errors;
        $display("ERROR  %0d cycles with an unknown or wrong completer output", x_errors);
      end
      if (check_count == 0) begin
        error_count = error_count + 1;
        $display("ERROR  no checks were made");
      end
      $display("GL %0s  test %0s  checks %0d  errors %0d  cycles %0d",
               error_count == 0 ? "PASS" : "FAIL", test_name, check_count, error_count, cycle);
      $finish;
    end
  endtask

  task fail_now(input string what);
    begin
      error_count = error_count + 1;
      $display("ERROR  cycle %0d  %0s", cycle, what);
      finish_test;
    end
  endtask

  task check(input ok, input string what);
    begin
      check_count = check_count + 1;
      if (ok !== 1'b1) begin
        error_count = error_count + 1;
        $display("ERROR  cycle %0d  %0s", cycle, what);
      end
    end
  endtask

  task check_eq(input string what, input [31:0] seen, input [31:0] expected);
    begin
      check_count = check_count + 1;
      if (seen !== expected) begin
        error_count = error_count + 1;
        $display("ERROR  cycle %0d  %0s: expected 0x%08h, seen 0x%08h", cycle, what, expected,
                 seen);
      end
    end
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= cycle_limit) fail_now("watchdog expired");
  end

  // pready and irq are low while rst_n is low. The datasheet gives pslverr
  // no value in reset, so it is checked only from the release on.
  reg out_of_reset = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      if (pready !== 1'b0 || irq !== 1'b0) begin
        x_errors = x_errors + 1;
        if (x_errors <= 10)
          $display("ERROR  cycle %0d  in reset: pready %b irq %b", cycle, pready, irq);
      end
    end else if (out_of_reset) begin
      if (^{pready, pslverr, irq} === 1'bx) begin
        x_errors = x_errors + 1;
        if (x_errors <= 10)
          $display("ERROR  cycle %0d  pready %b pslverr %b irq %b", cycle, pready, pslverr, irq);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample bus
  // ---------------------------------------------------------------------------
  // One sample every sample_period cycles, random values between samples.
  reg     [ 3:0] samples           [0:SAMPLE_MAX-1];
  reg     [47:0] fe_base = 48'd0;
  integer        sample_count = 0;
  integer        sample_period = 1;
  reg            fe_run = 1'b0;
  integer        fe_slot = 0;
  integer        fe_next = 0;
  integer        junk_seed = 11;

  always @(posedge clk) begin
    if (fe_run && fe_slot == sample_period - 1 && fe_next < sample_count) begin
      fe_valid <= #(DRIVE_DELAY) 1'b1;
      fe_i     <= #(DRIVE_DELAY) samples[fe_next][3:2];
      fe_q     <= #(DRIVE_DELAY) samples[fe_next][1:0];
      fe_count <= #(DRIVE_DELAY) fe_base + fe_next;
      fe_next = fe_next + 1;
    end else begin
      fe_valid <= #(DRIVE_DELAY) 1'b0;
      fe_i     <= #(DRIVE_DELAY) $random(junk_seed);
      fe_q     <= #(DRIVE_DELAY) $random(junk_seed);
      fe_count <= #(DRIVE_DELAY) {$random(junk_seed), $random(junk_seed)};
    end
    fe_slot = (fe_slot + 1) % sample_period;
  end

  // ---------------------------------------------------------------------------
  // APB3 requester
  // ---------------------------------------------------------------------------
  integer apb_waits = 0;
  reg     apb_err = 1'b0;

  task drive_edge;
    begin
      @(posedge clk);
      #(DRIVE_DELAY);
    end
  endtask

  function is_slow_read(input [13:0] addr);
    is_slow_read = addr == `GA_TRK_REG_RPT_LO || addr == `GA_TRK_REG_RPT_HI ||
        (addr >= `GA_TRK_REG_MEAS && addr < RANGE_MEAS_END);
  endfunction

  function is_coef(input [13:0] addr);
    is_coef = addr >= `GA_TRK_REG_COEF && addr < RANGE_COEF_END;
  endfunction

  // The transfer ends on the edge after the access cycle with pready high.
  task apb_access(input write, input [13:0] addr, input [31:0] wdata, output [31:0] rdata);
    begin
      drive_edge;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = addr;
      pwdata = write ? wdata : $random(junk_seed);

      drive_edge;
      penable   = 1'b1;
      apb_waits = 0;
      @(negedge clk);
      while (pready !== 1'b1) begin
        if (pready !== 1'b0) fail_now($sformatf("pready %b in the access to 0x%04h", pready, addr));
        apb_waits = apb_waits + 1;
        if (apb_waits > APB_WAIT_LIMIT)
          fail_now($sformatf("access to 0x%04h never completed", addr));
        @(negedge clk);
      end
      rdata   = prdata;
      apb_err = pslverr;
      check(pslverr === 1'b0 || pslverr === 1'b1, "pslverr unknown at the end of an access");
      if (!write) check(^prdata !== 1'bx, $sformatf("prdata unknown in the read of 0x%04h", addr));

      drive_edge;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = $random(junk_seed);
      paddr = $random(junk_seed);
      pwdata = $random(junk_seed);

      if (is_coef(addr))
        check(apb_waits <= COEF_WAIT_MAX && (write || apb_waits >= COEF_WAIT_MIN), $sformatf(
              "COEF access to 0x%04h took %0d wait states", addr, apb_waits));
      else if (!write && is_slow_read(addr))
        check(apb_waits <= SLOW_WAIT_MAX, $sformatf(
              "read of 0x%04h took %0d wait states", addr, apb_waits));
      else
        check(apb_waits == 0, $sformatf("access to 0x%04h took %0d wait states", addr, apb_waits));
    end
  endtask

  task reg_write(input [13:0] addr, input [31:0] data);
    reg [31:0] unused;
    begin
      apb_access(1'b1, addr, data, unused);
      check(apb_err === 1'b0, $sformatf("write of 0x%08h to 0x%04h gave pslverr", data, addr));
    end
  endtask

  task reg_read(input [13:0] addr, output [31:0] data);
    begin
      apb_access(1'b0, addr, 32'd0, data);
      check(apb_err === 1'b0, $sformatf("read of 0x%04h gave pslverr", addr));
    end
  endtask

  task reg_expect(input string what, input [13:0] addr, input [31:0] expected);
    reg [31:0] value;
    begin
      reg_read(addr, value);
      check_eq(what, value, expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // An access phase is held through reset, and pready must stay low. rst_n
  // rises 1 ns after an edge, the release takes effect on the second edge
  // that samples it high, and the next cycle holds the setup phase.
  task reset_and_first_access(input integer cycles, input write);
    begin
      drive_edge;
      rst_n = 1'b0;
      #(DRIVE_DELAY);
      check(pready === 1'b0, "pready not low 1 ns after rst_n fell");
      check(irq === 1'b0, "irq not low 1 ns after rst_n fell");
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = `GA_TRK_REG_ID;
      drive_edge;
      penable = 1'b1;
      repeat (cycles) @(posedge clk);
      #(DRIVE_DELAY);
      psel = 1'b0;
      penable = 1'b0;
      rst_n = 1'b1;
      out_of_reset = 1'b1;

      @(negedge clk);
      check(pready === 1'b0, "pready not low in the cycle rst_n rose");
      check(irq === 1'b0, "irq not low in the cycle rst_n rose");
      check(pslverr === 1'b0 || pslverr === 1'b1, "pslverr unknown in the cycle rst_n rose");
      @(posedge clk);
      @(negedge clk);
      check(pready === 1'b0, "pready not low one cycle after rst_n rose");
      check(irq === 1'b0, "irq not low one cycle after rst_n rose");

      drive_edge;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = write ? `GA_TRK_REG_IRQ_ENABLE : `GA_TRK_REG_ID;
      pwdata = 32'h0000_0015;
      drive_edge;
      penable = 1'b1;
      @(negedge clk);
      check(pready === 1'b1, "first access after the reset release not ready at once");
      check(pslverr === 1'b0, "first access after the reset release gave pslverr");
      if (!write) check_eq("ID read in the first cycle out of reset", prdata, `GA_TRK_ID_VALUE);
      drive_edge;
      psel = 1'b0;
      penable = 1'b0;
      if (write) begin
        reg_expect("IRQ_ENABLE written in the first cycle out of reset", `GA_TRK_REG_IRQ_ENABLE,
                   32'h0000_0015);
        reg_write(`GA_TRK_REG_IRQ_ENABLE, 32'd0);
      end
    end
  endtask

  // Reset values of the register header. The report FIFO is empty, so RPT_LO
  // and RPT_HI read zero, and no channel is written, so every measurement
  // word reads zero (word 1 gives the state, IDLE).
  task reset_values;
    integer n;
    begin
      reg_expect("ID", `GA_TRK_REG_ID, `GA_TRK_ID_VALUE);
      reg_expect("CTRL", `GA_TRK_REG_CTRL, `GA_TRK_CTRL_RESET);
      reg_expect("STATUS", `GA_TRK_REG_STATUS, `GA_TRK_STATUS_RESET);
      reg_expect("IF_WORD", `GA_TRK_REG_IF_WORD, `GA_TRK_IF_WORD_RESET);
      reg_expect("TIC_LO", `GA_TRK_REG_TIC_LO, `GA_TRK_TIC_LO_RESET);
      reg_expect("TIC_HI", `GA_TRK_REG_TIC_HI, `GA_TRK_TIC_HI_RESET);
      reg_expect("TIC_PERIOD", `GA_TRK_REG_TIC_PERIOD, `GA_TRK_TIC_PERIOD_RESET);
      reg_expect("SEQ", `GA_TRK_REG_SEQ, `GA_TRK_SEQ_RESET);
      reg_expect("IRQ_STATUS", `GA_TRK_REG_IRQ_STATUS, `GA_TRK_IRQ_STATUS_RESET);
      reg_expect("IRQ_ENABLE", `GA_TRK_REG_IRQ_ENABLE, `GA_TRK_IRQ_ENABLE_RESET);
      reg_expect("CMD_ERR", `GA_TRK_REG_CMD_ERR, `GA_TRK_CMD_ERR_RESET);
      reg_expect("DROP_COUNT", `GA_TRK_REG_DROP_COUNT, `GA_TRK_DROP_COUNT_RESET);
      reg_expect("RPT_LO", `GA_TRK_REG_RPT_LO, 32'd0);
      reg_expect("RPT_HI", `GA_TRK_REG_RPT_HI, 32'd0);
      reg_expect("RPT_EN_LO", `GA_TRK_REG_RPT_EN_LO, `GA_TRK_RPT_EN_LO_RESET);
      reg_expect("RPT_EN_HI", `GA_TRK_REG_RPT_EN_HI, `GA_TRK_RPT_EN_HI_RESET);
      reg_expect("WRITTEN_LO", `GA_TRK_REG_WRITTEN_LO, `GA_TRK_WRITTEN_LO_RESET);
      reg_expect("WRITTEN_HI", `GA_TRK_REG_WRITTEN_HI, `GA_TRK_WRITTEN_HI_RESET);
      reg_expect("LOAD", `GA_TRK_REG_LOAD, `GA_TRK_LOAD_RESET);
      reg_expect("CMD_SAMPLE_LO", `GA_TRK_REG_CMD_SAMPLE_LO, `GA_TRK_CMD_SAMPLE_LO_RESET);
      reg_expect("CMD_SAMPLE_HI", `GA_TRK_REG_CMD_SAMPLE_HI, `GA_TRK_CMD_SAMPLE_HI_RESET);
      reg_expect("CMD_CARR", `GA_TRK_REG_CMD_CARR, `GA_TRK_CMD_CARR_RESET);
      reg_expect("CMD_CODE", `GA_TRK_REG_CMD_CODE, `GA_TRK_CMD_CODE_RESET);
      reg_expect("CMD_FRAC", `GA_TRK_REG_CMD_FRAC, `GA_TRK_CMD_FRAC_RESET);
      reg_expect("CMD_PARAM", `GA_TRK_REG_CMD_PARAM, `GA_TRK_CMD_PARAM_RESET);

      for (n = 0; n < COEF_WORDS; n = n + 1)
      reg_expect($sformatf("COEF word %0d", n), `GA_TRK_REG_COEF + 4 * n, `GA_TRK_COEF_RESET);
      for (n = 0; n < CHANNELS; n = n + 1)
      reg_expect($sformatf("CHAN_STATUS %0d", n), `GA_TRK_REG_CHAN_STATUS + 4 * n, 32'd0);
      for (n = 0; n < CHANNELS * MEAS_WORDS; n = n + 1)
      reg_expect($sformatf("MEAS channel %0d word %0d", n / MEAS_WORDS, n % MEAS_WORDS),
                 `GA_TRK_REG_MEAS + 4 * n, 32'd0);
      check(irq === 1'b0, "irq not low after reset");
    end
  endtask

  // ---------------------------------------------------------------------------
  // gl_trk_reset_x
  // ---------------------------------------------------------------------------
  task test_reset_x;
    begin
      cycle_limit = 10_000;
      reset_and_first_access(8, 1'b0);
      reset_values;
      reset_and_first_access(3, 1'b1);
      reset_values;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and model files
  // ---------------------------------------------------------------------------
  reg     [31:0] job              [        0:JOB_WORDS-1];
  reg     [47:0] writes           [        0:WRITE_MAX-1];
  reg     [63:0] reports          [       0:REPORT_MAX-1];
  reg     [31:0] sets             [0:SET_MAX*SET_WORDS-1];
  reg     [31:0] chan_status      [         0:CHANNELS-1];
  integer        write_count = 0;
  integer        report_count = 0;
  integer        set_count = 0;
  integer        channel = 0;
  string         gl_dir;

  task load_file(input string name, input integer kind, input integer words);
    string  path;
    integer fd;
    begin
      path = {gl_dir, "/", name};
      fd   = $fopen(path, "r");
      if (fd == 0) fail_now({"cannot open ", path});
      $fclose(fd);
      if (words > 0)
        case (kind)
          0: $readmemh(path, job, 0, words - 1);
          1: $readmemh(path, writes, 0, words - 1);
          2: $readmemh(path, samples, 0, words - 1);
          3: $readmemh(path, reports, 0, words - 1);
          4: $readmemh(path, sets, 0, words - 1);
          default: $readmemh(path, chan_status, 0, words - 1);
        endcase
    end
  endtask

  task load_stimulus;
    integer n;
    begin
      if (!$value$plusargs("gl_dir=%s", gl_dir)) gl_dir = "build/gl_trk";
      load_file("gl_trk_job.hex", 0, JOB_WORDS);
      for (n = 0; n < JOB_WORDS; n = n + 1)
      if (^job[n] === 1'bx) fail_now($sformatf("gl_trk_job.hex has no word %0d", n));

      fe_base = {job[JW_BASE_HI][15:0], job[JW_BASE_LO]};
      sample_count = job[JW_SAMPLES];
      sample_period = job[JW_PERIOD];
      write_count = job[JW_WRITES];
      report_count = job[JW_REPORTS];
      set_count = job[JW_SETS];
      channel = job[JW_CHANNEL];
      if (sample_count < 1 || sample_count > SAMPLE_MAX || sample_period < 1 ||
          write_count < 1 || write_count > WRITE_MAX || report_count > REPORT_MAX ||
          set_count > SET_MAX || channel >= CHANNELS)
        fail_now("gl_trk_job.hex sizes out of range");

      load_file("gl_trk_writes.hex", 1, write_count);
      load_file("gl_trk_samples.hex", 2, sample_count);
      load_file("gl_trk_reports.hex", 3, report_count);
      load_file("gl_trk_sets.hex", 4, SET_WORDS * set_count);
      load_file("gl_trk_status.hex", 5, CHANNELS);
      if (^writes[write_count-1] === 1'bx || ^samples[sample_count-1] === 1'bx ||
          (report_count > 0 && ^reports[report_count-1] === 1'bx) ||
          (set_count > 0 && ^sets[SET_WORDS*set_count-1] === 1'bx) ||
          ^chan_status[CHANNELS-1] === 1'bx)
        fail_now("a gl_trk_*.hex file is short");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reports and measurement sets
  // ---------------------------------------------------------------------------
  integer reports_read = 0;
  integer prompts_read = 0;
  integer sets_checked = 0;
  integer sets_torn = 0;
  reg [31:0] seq_checked = 32'd0;

  task report_compare(input [63:0] seen);
    reg [63:0] want;
    begin
      if (reports_read >= report_count) begin
        error_count = error_count + 1;
        $display("ERROR  cycle %0d  report %0d the model did not make: 0x%016h", cycle,
                 reports_read, seen);
      end else begin
        want = reports[reports_read];
        check_count = check_count + 1;
        if (seen !== want) begin
          error_count = error_count + 1;
          $display("ERROR  cycle %0d  report %0d: expected 0x%016h, seen 0x%016h", cycle,
                   reports_read, want, seen);
        end
        $display("REPORT %0d  ch %0d  st %0d  prompt %0d  change %0d  epoch %0d  ip %0d  qp %0d",
                 reports_read, seen[63:58], seen[55:53], seen[52], seen[51], seen[50:32],
                 $signed(seen[15:0]), $signed(seen[31:16]));
      end
      prompts_read = prompts_read + seen[RPT_PROMPT];
      reports_read = reports_read + 1;
    end
  endtask

  task reports_drain;
    reg [31:0] status, lo, hi;
    integer n;
    begin
      reg_read(`GA_TRK_REG_STATUS, status);
      for (n = 0; n < status[14:8]; n = n + 1) begin
        reg_read(`GA_TRK_REG_RPT_LO, lo);
        reg_read(`GA_TRK_REG_RPT_HI, hi);
        report_compare({hi, lo});
      end
    end
  endtask

  // A set is kept only if SEQ reads the same even value before and after.
  task set_read(input [31:0] seq);
    reg [31:0] seen[0:SET_WORDS-1];
    reg [31:0] seq_after;
    integer at, n, w;
    begin
      reg_read(`GA_TRK_REG_WRITTEN_LO, seen[1]);
      reg_read(`GA_TRK_REG_WRITTEN_HI, seen[2]);
      for (w = 0; w < MEAS_WORDS; w = w + 1)
      reg_read(`GA_TRK_REG_MEAS + 32 * channel + 4 * w, seen[3+w]);
      reg_read(`GA_TRK_REG_SEQ, seq_after);
      if (seq_after !== seq) begin
        sets_torn = sets_torn + 1;
      end else begin
        seen[0] = seq;
        at = -1;
        for (n = 0; n < set_count; n = n + 1) if (sets[SET_WORDS*n] === seq) at = n;
        if (at < 0) begin
          check(1'b0, $sformatf("SEQ %0d is not one of the model's sets", seq));
        end else begin
          for (w = 1; w < 3; w = w + 1)
          check_eq($sformatf("set %0d written vector word %0d", seq, w - 1), seen[w],
                   sets[SET_WORDS*at+w]);
          for (w = 3; w < SET_WORDS; w = w + 1)
          check_eq($sformatf("set %0d channel %0d word %0d", seq, channel, w - 3), seen[w],
                   sets[SET_WORDS*at+w]);
          sets_checked = sets_checked + 1;
        end
        seq_checked = seq;
        $display("SET    seq %0d  words %08h %08h %08h %08h %08h %08h %08h", seq, seen[3], seen[4],
                 seen[5], seen[6], seen[7], seen[8], seen[9]);
      end
    end
  endtask

  task set_poll;
    reg [31:0] seq;
    begin
      reg_read(`GA_TRK_REG_SEQ, seq);
      if (!seq[0] && seq !== seq_checked) set_read(seq);
    end
  endtask

  // ---------------------------------------------------------------------------
  // gl_trk_single
  // ---------------------------------------------------------------------------
  task test_single;
    reg [31:0] value, causes, enables;
    integer n, start_cycle;
    begin
      load_stimulus;
      cycle_limit = 100_000 + 2 * sample_count * sample_period;
      reset_and_first_access(8, 1'b0);

      // set-up writes of the model, then the START taken
      for (n = 0; n < write_count; n = n + 1) reg_write(writes[n][45:32], writes[n][31:0]);
      start_cycle = cycle;
      value = STATUS_BUSY;
      while (value & STATUS_BUSY) begin
        reg_read(`GA_TRK_REG_STATUS, value);
        if (cycle - start_cycle > BUSY_LIMIT) fail_now("STATUS.CMD_BUSY stayed set");
      end
      check_eq("STATUS with the START taken", value, STATUS_ENABLED);

      // samples, with reports and sets read as they come
      $display("NOTE   channel %0d  %0d samples, one in %0d cycles, %0d reports expected", channel,
               sample_count, sample_period, report_count);
      fe_run = 1'b1;
      while (fe_next < sample_count || reports_read < report_count) begin
        repeat (POLL_CYCLES) @(posedge clk);
        reports_drain;
        set_poll;
      end

      // quiet bank
      repeat (QUIET_CYCLES) @(posedge clk);
      reports_drain;
      check(reports_read == report_count, $sformatf(
            "%0d reports read, the model made %0d", reports_read, report_count));
      check(prompts_read == job[JW_PROMPTS], $sformatf(
            "%0d prompt reports read, the model made %0d", prompts_read, job[JW_PROMPTS]));
      reg_expect("STATUS with the bank quiet", `GA_TRK_REG_STATUS, STATUS_ENABLED);
      reg_read(`GA_TRK_REG_SEQ, value);
      check(!value[0], $sformatf("SEQ %0d odd with the bank quiet", value));
      if (value !== seq_checked) set_read(value);
      check(set_count == 0 || value === sets[SET_WORDS*(set_count-1)], $sformatf(
            "SEQ %0d, the model's last set is %0d", value, sets[SET_WORDS*(set_count-1)]));
      check(sets_checked == set_count, $sformatf(
            "%0d of the model's %0d sets read (%0d torn)", sets_checked, set_count, sets_torn));

      for (n = 0; n < CHANNELS; n = n + 1)
      reg_expect($sformatf("CHAN_STATUS %0d", n), `GA_TRK_REG_CHAN_STATUS + 4 * n, chan_status[n]);
      reg_expect("CMD_ERR", `GA_TRK_REG_CMD_ERR, job[JW_CMD_ERR]);
      reg_expect("DROP_COUNT", `GA_TRK_REG_DROP_COUNT, 32'd0);
      reg_read(`GA_TRK_REG_LOAD, value);
      check(value[15:0] <= LOAD_BLOCK_MAX && value[23:16] <= LOAD_UPDATE_MAX, $sformatf(
            "LOAD 0x%08h: BLOCK above %0d or UPDATE above %0d cycles",
            value,
            LOAD_BLOCK_MAX,
            LOAD_UPDATE_MAX
            ));
      $display("NOTE   LOAD.BLOCK %0d  LOAD.UPDATE %0d", value[15:0], value[23:16]);

      // interrupt level, then every cause cleared
      reg_read(`GA_TRK_REG_IRQ_STATUS, causes);
      reg_read(`GA_TRK_REG_IRQ_ENABLE, enables);
      check(causes[1:0] == {set_count > 0, report_count > 0}, $sformatf(
            "IRQ_STATUS 0x%02h against %0d reports and %0d sets", causes, report_count, set_count));
      @(negedge clk);
      check(irq === |(causes & enables), $sformatf("irq %b with IRQ_STATUS 0x%02h", irq, causes));
      reg_write(`GA_TRK_REG_IRQ_STATUS, IRQ_ALL);
      reg_expect("IRQ_STATUS after the clear", `GA_TRK_REG_IRQ_STATUS, 32'd0);
      @(negedge clk);
      check(irq === 1'b0, "irq still high after every cause was cleared");

      $display("NOTE   reports %0d (prompt %0d), sets %0d (torn %0d), model blocks %0d",
               reports_read, prompts_read, sets_checked, sets_torn, job[JW_BLOCKS]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "gl_trk_reset_x";
    $display("GL start  test %0s", test_name);
    if (test_name == "gl_trk_reset_x") test_reset_x;
    else if (test_name == "gl_trk_single") test_single;
    else begin
      error_count = error_count + 1;
      $display("ERROR  unknown test %0s", test_name);
    end
    finish_test;
  end

endmodule
