// =============================================================================
// tb_gl.sv : gate-level testbench of the synthesized ga_acq
// =============================================================================

`timescale 1ns / 1ps

module tb_gl;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam real    CLK_HALF_NS     = 7.635;
  localparam real    DRIVE_DELAY     = 1.0;
  localparam integer APB_WAIT_LIMIT  = 64;
  localparam integer RES_WAIT_MAX    = 4;
  localparam integer TAG_SLACK       = 8;
  localparam integer SAMPLE_MAX      = 65536;
  localparam integer WINDOW_MAX      = 256;
  localparam integer JOB_WORDS       = 13;

  // register map
  localparam [11:0]  REG_ID          = 12'h000;
  localparam [11:0]  REG_CTRL        = 12'h004;
  localparam [11:0]  REG_STATUS      = 12'h008;
  localparam [11:0]  REG_IRQ_STATUS  = 12'h00C;
  localparam [11:0]  REG_IRQ_ENABLE  = 12'h010;
  localparam [11:0]  REG_FE_IF       = 12'h020;
  localparam [11:0]  REG_FE_OFFSET   = 12'h024;
  localparam [11:0]  REG_FE_DEC      = 12'h028;
  localparam [11:0]  REG_FE_QUANT    = 12'h02C;
  localparam [11:0]  REG_JOB_CODE    = 12'h040;
  localparam [11:0]  REG_JOB_DOPP    = 12'h044;
  localparam [11:0]  REG_JOB_SEARCH  = 12'h048;
  localparam [11:0]  REG_JOB_PUSH    = 12'h04C;
  localparam [11:0]  REG_RES_INFO    = 12'h080;
  localparam [11:0]  REG_RES_PHASE   = 12'h084;
  localparam [11:0]  REG_RES_PEAK1   = 12'h088;
  localparam [11:0]  REG_RES_PEAK2   = 12'h08C;
  localparam [11:0]  REG_RES_TAG_LO  = 12'h090;
  localparam [11:0]  REG_RES_TAG_HI  = 12'h094;
  localparam [11:0]  REG_RES_POP     = 12'h098;

  // reset values
  localparam [31:0]  ID_VALUE        = 32'h4741_0100;
  localparam [31:0]  FE_DEC_RST      = 32'h2008_0201;
  localparam [31:0]  FE_QUANT_RST    = 32'd37;
  localparam [31:0]  IRQ_RESULT      = 32'h0000_0001;

  // job file words
  localparam integer JW_BASE_LO      = 0;
  localparam integer JW_BASE_HI      = 1;
  localparam integer JW_FE_IF        = 2;
  localparam integer JW_FE_DEC       = 3;
  localparam integer JW_FE_QUANT     = 4;
  localparam integer JW_PRN          = 5;
  localparam integer JW_G2           = 6;
  localparam integer JW_CENTRE       = 7;
  localparam integer JW_BINS         = 8;
  localparam integer JW_LEN          = 9;
  localparam integer JW_THRESH       = 10;
  localparam integer JW_SAMPLES      = 11;
  localparam integer JW_WINDOW       = 12;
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
  reg  [11:0] paddr = 12'd0;
  reg         psel = 1'b0;
  reg         penable = 1'b0;
  reg         pwrite = 1'b0;
  reg  [31:0] pwdata = 32'd0;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        irq;

  ga_acq dut (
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
    if (cycle >= cycle_limit) begin
      error_count = error_count + 1;
      $display("ERROR  cycle %0d  watchdog expired", cycle);
      finish_test;
    end
  end

  // Completer outputs are known in every cycle out of reset, and pready and
  // irq are low while rst_n is low.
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
  // Stimulus files
  // ---------------------------------------------------------------------------
  reg     [ 3:0] samples          [  0:SAMPLE_MAX-1];
  reg     [31:0] job              [   0:JOB_WORDS-1];
  reg     [31:0] expect_words     [0:6*WINDOW_MAX-1];
  reg     [47:0] fe_base = 48'd0;
  integer        sample_count = 0;
  integer        window = 0;
  string         gl_dir;

  task load_file(input string name, input integer kind);
    string  path;
    integer fd;
    begin
      path = {gl_dir, "/", name};
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        error_count = error_count + 1;
        $display("ERROR  cannot open %0s", path);
        finish_test;
      end
      $fclose(fd);
      case (kind)
        0: $readmemh(path, job);
        1: $readmemh(path, samples);
        default: $readmemh(path, expect_words);
      endcase
    end
  endtask

  task load_stimulus;
    integer n;
    begin
      if (!$value$plusargs("gl_dir=%s", gl_dir)) gl_dir = "build/gl";
      load_file("gl_job.hex", 0);
      for (n = 0; n < JOB_WORDS; n = n + 1) begin
        if (^job[n] === 1'bx) begin
          error_count = error_count + 1;
          $display("ERROR  gl_job.hex has no word %0d", n);
          finish_test;
        end
      end

      sample_count = job[JW_SAMPLES];
      window = job[JW_WINDOW];
      fe_base = {job[JW_BASE_HI][15:0], job[JW_BASE_LO]};
      if (sample_count < 1 || sample_count > SAMPLE_MAX || window < 1 || window > WINDOW_MAX) begin
        error_count = error_count + 1;
        $display("ERROR  gl_job.hex sizes %0d samples, window %0d", sample_count, window);
        finish_test;
      end

      load_file("gl_samples.hex", 1);
      load_file("gl_expect.hex", 2);
      if (^samples[sample_count-1] === 1'bx || ^expect_words[6*window-1] === 1'bx) begin
        error_count = error_count + 1;
        $display("ERROR  gl_samples.hex or gl_expect.hex is short");
        finish_test;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sample bus
  // ---------------------------------------------------------------------------
  // One sample in four cycles from time zero, random values between samples.
  reg     fe_run = 1'b0;
  integer fe_slot = 0;
  integer fe_next = 0;
  integer junk_seed = 7;

  always @(posedge clk) begin
    if (fe_run && fe_slot == 3 && fe_next < sample_count) begin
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
    fe_slot = (fe_slot + 1) % 4;
  end

  // ---------------------------------------------------------------------------
  // APB3 requester
  // ---------------------------------------------------------------------------
  integer apb_waits = 0;
  integer apb_fe_next = 0;
  integer apb_cycle = 0;
  reg     apb_err = 1'b0;

  task drive_edge;
    begin
      @(posedge clk);
      #(DRIVE_DELAY);
    end
  endtask

  // The transfer ends on the edge after the access cycle with pready high.
  task apb_access(input write, input [11:0] addr, input [31:0] wdata, output [31:0] rdata);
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
        if (pready !== 1'b0) begin
          error_count = error_count + 1;
          $display("ERROR  cycle %0d  pready %b in the access to 0x%03h", cycle, pready, addr);
          finish_test;
        end
        apb_waits = apb_waits + 1;
        if (apb_waits > APB_WAIT_LIMIT) begin
          error_count = error_count + 1;
          $display("ERROR  cycle %0d  access to 0x%03h never completed", cycle, addr);
          finish_test;
        end
        @(negedge clk);
      end
      rdata = prdata;
      apb_err = pslverr;
      apb_fe_next = fe_next;
      apb_cycle = cycle;
      check(pslverr === 1'b0 || pslverr === 1'b1, "pslverr unknown at the end of an access");
      if (!write) check(^prdata !== 1'bx, "prdata unknown at the end of a read");

      drive_edge;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = $random(junk_seed);
      paddr = $random(junk_seed);
      pwdata = $random(junk_seed);

      if (!write && addr >= REG_RES_INFO && addr <= REG_RES_TAG_HI)
        check(apb_waits <= RES_WAIT_MAX, "result read took more than 4 wait states");
      else check(apb_waits == 0, "access took a wait state");
    end
  endtask

  task reg_write(input [11:0] addr, input [31:0] data);
    reg [31:0] unused;
    begin
      apb_access(1'b1, addr, data, unused);
      check(apb_err === 1'b0, "register write gave pslverr");
    end
  endtask

  task reg_read(input [11:0] addr, output [31:0] data);
    begin
      apb_access(1'b0, addr, 32'd0, data);
      check(apb_err === 1'b0, "register read gave pslverr");
    end
  endtask

  task reg_expect(input string what, input [11:0] addr, input [31:0] expected);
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
  // rises 1 ns after an edge, the block leaves reset on the second edge that
  // samples it high, and the next cycle holds the setup phase of an access.
  task reset_and_first_access(input integer cycles, input write);
    reg [31:0] value;
    begin
      drive_edge;
      rst_n = 1'b0;
      #(DRIVE_DELAY);
      check(pready === 1'b0, "pready not low 1 ns after rst_n fell");
      check(irq === 1'b0, "irq not low 1 ns after rst_n fell");
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = REG_ID;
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
      paddr = write ? REG_IRQ_ENABLE : REG_ID;
      pwdata = 32'h0000_0005;
      drive_edge;
      penable = 1'b1;
      @(negedge clk);
      check(pready === 1'b1, "first access after the reset release not ready at once");
      check(pslverr === 1'b0, "first access after the reset release gave pslverr");
      if (!write) check_eq("ID read in the first cycle out of reset", prdata, ID_VALUE);
      drive_edge;
      psel = 1'b0;
      penable = 1'b0;
      if (write) begin
        reg_expect("IRQ_ENABLE written in the first cycle out of reset", REG_IRQ_ENABLE,
                   32'h0000_0005);
        reg_write(REG_IRQ_ENABLE, 32'd0);
      end
    end
  endtask

  // Reset values from the register map, RES_* read as zero with the result
  // RAM still at X.
  task reset_values;
    begin
      reg_expect("ID", REG_ID, ID_VALUE);
      reg_expect("CTRL", REG_CTRL, 32'd0);
      reg_expect("STATUS", REG_STATUS, 32'd0);
      reg_expect("IRQ_STATUS", REG_IRQ_STATUS, 32'd0);
      reg_expect("IRQ_ENABLE", REG_IRQ_ENABLE, 32'd0);
      reg_expect("FE_IF", REG_FE_IF, 32'd0);
      reg_expect("FE_OFFSET", REG_FE_OFFSET, 32'd0);
      reg_expect("FE_DEC", REG_FE_DEC, FE_DEC_RST);
      reg_expect("FE_QUANT", REG_FE_QUANT, FE_QUANT_RST);
      reg_expect("JOB_CODE", REG_JOB_CODE, 32'd0);
      reg_expect("JOB_DOPP", REG_JOB_DOPP, 32'd0);
      reg_expect("JOB_SEARCH", REG_JOB_SEARCH, 32'd0);
      reg_expect("RES_INFO", REG_RES_INFO, 32'd0);
      reg_expect("RES_PHASE", REG_RES_PHASE, 32'd0);
      reg_expect("RES_PEAK1", REG_RES_PEAK1, 32'd0);
      reg_expect("RES_PEAK2", REG_RES_PEAK2, 32'd0);
      reg_expect("RES_TAG_LO", REG_RES_TAG_LO, 32'd0);
      reg_expect("RES_TAG_HI", REG_RES_TAG_HI, 32'd0);
      check(irq === 1'b0, "irq not low after reset");
    end
  endtask

  // ---------------------------------------------------------------------------
  // gl_reset_x
  // ---------------------------------------------------------------------------
  task test_reset_x;
    begin
      cycle_limit = 2000;
      reset_and_first_access(8, 1'b0);
      reset_values;
      reset_and_first_access(3, 1'b1);
      reset_values;
    end
  endtask

  // ---------------------------------------------------------------------------
  // gl_single_bin
  // ---------------------------------------------------------------------------
  task read_result(output [31:0] info, output [31:0] phase, output [31:0] peak1,
                   output [31:0] peak2, output [31:0] tag_lo, output [31:0] tag_hi);
    begin
      reg_read(REG_RES_INFO, info);
      reg_read(REG_RES_PHASE, phase);
      reg_read(REG_RES_PEAK1, peak1);
      reg_read(REG_RES_PEAK2, peak2);
      reg_read(REG_RES_TAG_LO, tag_lo);
      reg_read(REG_RES_TAG_HI, tag_hi);
    end
  endtask

  task test_single_bin;
    reg [31:0] info, phase, peak1, peak2, tag_lo, tag_hi;
    reg [31:0] info2, phase2, peak1_2, peak2_2, tag_lo2, tag_hi2;
    reg [31:0] exp_info;
    reg [47:0] tag;
    integer push_next, push_cycle, offset, base;
    begin
      cycle_limit = 400_000;
      load_stimulus;
      fe_run = 1'b1;
      reset_and_first_access(8, 1'b0);

      // front end and job
      reg_write(REG_FE_IF, job[JW_FE_IF]);
      reg_write(REG_FE_OFFSET, 32'd0);
      reg_write(REG_FE_DEC, job[JW_FE_DEC]);
      reg_write(REG_FE_QUANT, job[JW_FE_QUANT]);
      reg_write(REG_IRQ_ENABLE, IRQ_RESULT);
      reg_write(REG_JOB_CODE, {6'd0, job[JW_G2][9:0], 8'd0, job[JW_PRN][7:0]});
      reg_write(REG_JOB_DOPP, job[JW_CENTRE]);
      reg_write(REG_JOB_SEARCH, {
                7'd0, 1'b1, job[JW_THRESH][7:0], 4'd0, job[JW_LEN][3:0], 2'd0, job[JW_BINS][5:0]});
      reg_write(REG_JOB_PUSH, $random(junk_seed));
      push_next  = apb_fe_next;
      push_cycle = apb_cycle;

      // result
      while (irq !== 1'b1) @(negedge clk);
      $display("LATENCY  %0d cycles from the push to irq", cycle - push_cycle);
      reg_expect("STATUS with one result", REG_STATUS, 32'h0000_100C);
      reg_expect("IRQ_STATUS with one result", REG_IRQ_STATUS, IRQ_RESULT);

      read_result(info, phase, peak1, peak2, tag_lo, tag_hi);
      read_result(info2, phase2, peak1_2, peak2_2, tag_lo2, tag_hi2);
      check(
          {info, phase, peak1, peak2, tag_lo, tag_hi} ===
            {info2, phase2, peak1_2, peak2_2, tag_lo2, tag_hi2},
          "second read of the head result differs from the first");

      // The capture starts at a sample shortly after the push, and the model
      // result for that start is taken from the window.
      tag = {tag_hi[15:0], tag_lo};
      offset = tag - fe_base;
      $display("NOTE   tag 0x%012h is sample %0d, %0d after the push", tag, offset,
               offset - push_next);
      check(tag_hi[31:16] === 16'd0, "RES_TAG_HI reserved bits set");
      check(tag >= fe_base + push_next && tag <= fe_base + push_next + TAG_SLACK,
            "time tag outside the 8 samples after the push");
      if (offset >= 0 && offset < window) begin
        base = 6 * offset;
        exp_info = {
          1'b0,
          expect_words[base+5][6:0],
          2'd0,
          expect_words[base+1][5:0],
          job[JW_PRN][7:0],
          5'd0,
          expect_words[base][0],
          2'd0
        };
        check_eq("RES_INFO", info, exp_info);
        check_eq("RES_PHASE", phase, expect_words[base+2]);
        check_eq("RES_PEAK1", peak1, expect_words[base+3]);
        check_eq("RES_PEAK2", peak2, expect_words[base+4]);
        $display("RESULT  detect %0d  bin %0d  phase %0d  peak1 %0d  peak2 %0d  exp %0d", info[2],
                 info[21:16], phase, peak1, peak2, info[30:24]);
        $display("MODEL   detect %0d  bin %0d  phase %0d  peak1 %0d  peak2 %0d  exp %0d",
                 expect_words[base], expect_words[base+1], expect_words[base+2],
                 expect_words[base+3], expect_words[base+4], expect_words[base+5]);
      end else begin
        check(1'b0, "time tag outside the window of model results");
      end

      // pop and clear
      reg_write(REG_RES_POP, $random(junk_seed));
      reg_expect("STATUS after the pop", REG_STATUS, 32'h0000_000C);
      reg_write(REG_IRQ_STATUS, IRQ_RESULT);
      @(negedge clk);
      check(irq === 1'b0, "irq still high after RESULT was cleared");
      reg_expect("RES_INFO after the pop", REG_RES_INFO, 32'd0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "gl_reset_x";
    $display("GL start  test %0s", test_name);
    if (test_name == "gl_reset_x") test_reset_x;
    else if (test_name == "gl_single_bin") test_single_bin;
    else begin
      error_count = error_count + 1;
      $display("ERROR  unknown test %0s", test_name);
    end
    finish_test;
  end

endmodule
