// =============================================================================
// tb_tests.svh : top-level tests of ga_acq
// =============================================================================

class tb_tests extends tb_env;

  // ---------------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam real         CN0_ACCEPT      = 45.0;
  localparam real         CN0_TRUTH       = 50.0;
  localparam integer      NO_FLIP         = -1;
  localparam logic [31:0] IRQ_RESULT_BIT  = 32'd1 << GA_IRQ_RESULT;
  localparam logic [31:0] IRQ_JOB_ERR_BIT = 32'd1 << GA_IRQ_JOB_ERR;
  localparam logic [31:0] IRQ_ABORT_BIT   = 32'd1 << GA_IRQ_ABORT;
  // verilog_format: on

  typedef struct {
    int  prn;
    real doppler_hz;
    real phase_samples;
    real cn0;
  } sat_t;

  function sat_t sat_draw(int prn, real cn0);
    sat_t sat;
    sat.prn = prn;
    sat.doppler_hz = 500.0 * rng.range(-10, 10);
    sat.phase_samples = real'(rng.range(0, 2047)) + real'(rng.range(0, 99)) / 100.0;
    sat.cn0 = cn0;
    return sat;
  endfunction

  task sat_add(sat_t sat);
    ga_sig_add(ga_mdl_g2_for_prn(sat.prn), sat.doppler_hz, sat.phase_samples, sat.cn0, NO_FLIP);
    note($sformatf(
         "satellite PRN %0d  doppler %.1f Hz  phase %.2f samples  %.1f dB-Hz",
         sat.prn,
         sat.doppler_hz,
         sat.phase_samples,
         sat.cn0
         ));
  endtask

  // Job on one satellite whose true Doppler is bin truth_bin of the grid.
  function job_t sat_job(sat_t sat, int bin_count, int len, int thresh, bit capture, int truth_bin);
    real  centre_hz = sat.doppler_hz - 500.0 * (truth_bin - bin_count / 2);
    job_t job = job_new(sat.prn, carrier_word(centre_hz), bin_count, len, thresh, capture);
    job.truth_phase = sat.phase_samples;
    job.truth_doppler = sat.doppler_hz;
    job.truth_bin = truth_bin;
    return job;
  endfunction

  task status_expect(string what, logic [31:0] expected);
    logic [31:0] status;
    reg_read(GA_REG_STATUS, status);
    check_eq({"STATUS ", what}, status, expected);
  endtask

  function logic [31:0] status_word(bit busy, bit cap_valid, int cap_len, int queued, int results);
    return {15'd0, 5'(results), 4'(queued), 1'b0, 4'(cap_len), cap_valid, 1'b0, busy};
  endfunction

  // ---------------------------------------------------------------------------
  // top_single_bin
  // ---------------------------------------------------------------------------
  task test_single_bin();
    real           if_hz = 2.5e5;
    sat_t          sat;
    job_t          job;
    longint        push_cycle;
    logic   [31:0] value;
    res_t          res;
    res_t          again;

    cycle_limit = 400_000;
    signal_begin(int'(test_seed), if_hz, 1.0);
    sat = sat_draw(rng.range(1, 32), CN0_ACCEPT);
    sat_add(sat);
    fe_mode = FE_NOMINAL;
    reset_dut(8);

    fe_program(if_step(if_hz), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    job = sat_job(sat, 1, 1, 8'h20, 1'b1, 0);
    job.check_tag = 1'b1;
    job_push(job);
    push_cycle = apb_cycle;

    wait_irq(300_000);
    $display("LATENCY  %0d cycles from the push to irq", cycle - push_cycle);

    status_expect("with one result", status_word(0, 1, 1, 0, 1));
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS with one result", value, IRQ_RESULT_BIT);

    result_read(res);
    result_read(again);
    check(
        res.info == again.info && res.phase == again.phase && res.peak1 == again.peak1 &&
              res.peak2 == again.peak2 && res.tag_lo == again.tag_lo && res.tag_hi == again.tag_hi,
        "second read of the head result differs from the first");
    result_check(res);
    result_pop();

    status_expect("after the pop", status_word(0, 1, 1, 0, 0));
    reg_write(GA_REG_IRQ_STATUS, IRQ_RESULT_BIT);
    @(negedge clk);
    check(!irq, "irq still high after RESULT was cleared");
    result_read(res);
    check_eq("RES_INFO after the pop", res.info, 0);
  endtask

  // ---------------------------------------------------------------------------
  // top_regs
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    bit          writable;
    string       name;
  } reg_t;

  reg_t reg_map[$];

  function void reg_map_build();
    // verilog_format: off
    // address, reset value, read-write mask, writable, name
    reg_map = '{
      '{GA_REG_ID,         GA_ID_VALUE,          32'h0000_0000, 0, "ID"},
      '{GA_REG_CTRL,       32'h0,                32'h0000_0000, 1, "CTRL"},
      '{GA_REG_STATUS,     32'h0,                32'h0000_0000, 0, "STATUS"},
      '{GA_REG_IRQ_STATUS, 32'h0,                32'h0000_0000, 1, "IRQ_STATUS"},
      '{GA_REG_IRQ_ENABLE, 32'h0,                32'h0000_0007, 1, "IRQ_ENABLE"},
      '{GA_REG_FE_IF,      32'h0,                32'hFFFF_FFFF, 1, "FE_IF"},
      '{GA_REG_FE_OFFSET,  32'h0,                32'hFFFF_FFFF, 1, "FE_OFFSET"},
      '{GA_REG_FE_DEC,     GA_DEC_STEP_RST,      32'hFFFF_FFFF, 1, "FE_DEC"},
      '{GA_REG_FE_QUANT,   {22'd0, GA_QTHR_RST}, 32'h0000_03FF, 1, "FE_QUANT"},
      '{GA_REG_JOB_CODE,   32'h0,                32'h03FF_00FF, 1, "JOB_CODE"},
      '{GA_REG_JOB_DOPP,   32'h0,                32'hFFFF_FFFF, 1, "JOB_DOPP"},
      '{GA_REG_JOB_SEARCH, 32'h0,                32'h01FF_0F3F, 1, "JOB_SEARCH"},
      '{GA_REG_JOB_PUSH,   32'h0,                32'h0000_0000, 1, "JOB_PUSH"},
      '{GA_REG_RES_INFO,   32'h0,                32'h0000_0000, 0, "RES_INFO"},
      '{GA_REG_RES_PHASE,  32'h0,                32'h0000_0000, 0, "RES_PHASE"},
      '{GA_REG_RES_PEAK1,  32'h0,                32'h0000_0000, 0, "RES_PEAK1"},
      '{GA_REG_RES_PEAK2,  32'h0,                32'h0000_0000, 0, "RES_PEAK2"},
      '{GA_REG_RES_TAG_LO, 32'h0,                32'h0000_0000, 0, "RES_TAG_LO"},
      '{GA_REG_RES_TAG_HI, 32'h0,                32'h0000_0000, 0, "RES_TAG_HI"},
      '{GA_REG_RES_POP,    32'h0,                32'h0000_0000, 1, "RES_POP"}
    };
    // verilog_format: on
  endfunction

  function bit is_mapped(logic [11:0] addr);
    foreach (reg_map[i]) if (reg_map[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // Write-only registers are read as zero without an error.
  task regs_reset_values(string when);
    logic [31:0] value;
    foreach (reg_map[i]) begin
      reg_read(reg_map[i].addr, value);
      check_eq($sformatf("%s %s", reg_map[i].name, when), value, reg_map[i].reset);
    end
    check(!irq, {"irq high ", when});
  endtask

  task regs_read_write();
    logic [31:0] value, pattern;
    foreach (reg_map[i]) begin
      if (reg_map[i].mask == 0) continue;
      for (int round = 0; round < 6; round++) begin
        case (round)
          0: pattern = 32'hFFFF_FFFF;
          1: pattern = 32'h0;
          2: pattern = 32'hAAAA_AAAA;
          3: pattern = 32'h5555_5555;
          default: pattern = rng.next();
        endcase
        reg_write(reg_map[i].addr, pattern);
        reg_read(reg_map[i].addr, value);
        check_eq($sformatf("%s read back of 0x%08h", reg_map[i].name, pattern), value,
                 pattern & reg_map[i].mask);
      end
      reg_write(reg_map[i].addr, reg_map[i].reset);
    end
    status_expect("after the register writes", 32'd0);
    check(!irq, "irq high after the register writes");
  endtask

  task regs_unmapped();
    logic [11:0] list[$] = '{
        12'h014,
        12'h018,
        12'h01C,
        12'h030,
        12'h03C,
        12'h050,
        12'h060,
        12'h07C,
        12'h09C,
        12'h0A0,
        12'h0C0,
        12'h100,
        12'h420,
        12'h820,
        12'h880,
        12'hFFC
    };
    logic [31:0] value;
    logic [11:0] addr;
    bit err;

    while (list.size() < 28) begin
      addr = 12'((rng.next() % 1024) * 4);
      if (!is_mapped(addr)) list.push_back(addr);
    end
    foreach (reg_map[i]) list.push_back(reg_map[i].addr + 12'(1 + i % 3));

    foreach (list[i]) begin
      apb_read(list[i], value, err);
      check(err, $sformatf("read of unmapped 0x%03h gave no pslverr", list[i]));
      check_eq($sformatf("read of unmapped 0x%03h", list[i]), value, 0);
      apb_write(list[i], 32'hFFFF_FFFF, err);
      check(err, $sformatf("write of unmapped 0x%03h gave no pslverr", list[i]));
    end

    // unaligned writes must not reach the register
    regs_reset_values("after writes to unmapped addresses");
  endtask

  task regs_read_only();
    bit err;
    foreach (reg_map[i]) begin
      if (reg_map[i].writable) continue;
      apb_write(reg_map[i].addr, 32'hFFFF_FFFF, err);
      check(err, $sformatf("write of read-only %s gave no pslverr", reg_map[i].name));
    end
    regs_reset_values("after writes to read-only registers");
  endtask

  task regs_result_empty();
    bit          err;
    logic [31:0] value;
    for (logic [11:0] addr = GA_REG_RES_INFO; addr <= GA_REG_RES_TAG_HI; addr += 4) begin
      apb_read(addr, value, err);
      check(!err, $sformatf("read of 0x%03h with no result gave pslverr", addr));
      check_eq($sformatf("read of 0x%03h with no result", addr), value, 0);
    end
    apb_write(GA_REG_RES_POP, 32'hFFFF_FFFF, err);
    check(err, "RES_POP with no result gave no pslverr");
    status_expect("after RES_POP with no result", 32'd0);
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS after RES_POP with no result", value, 0);
  endtask

  task regs_push_refused();
    int   bins_list[7] = '{0, 42, 63, 1, 1, 0, 41};
    int   len_list [7] = '{1, 1, 1, 0, 9, 15, 9};
    job_t job;
    bit   err;
    logic [31:0] value, staged;

    for (int i = 0; i < 7; i++) begin
      job = job_new(200 + i, rng.next(), bins_list[i], len_list[i], rng.range(0, 255), i % 2);
      job_stage(job);
      reg_read(GA_REG_JOB_SEARCH, staged);
      apb_write(GA_REG_JOB_PUSH, rng.next(), err);
      check(err, $sformatf("push with BINS %0d LEN %0d gave no pslverr", job.bin_count, job.len));
      reg_read(GA_REG_IRQ_STATUS, value);
      check_eq($sformatf("IRQ_STATUS after a push with BINS %0d LEN %0d", job.bin_count, job.len),
               value, IRQ_JOB_ERR_BIT);
      reg_read(GA_REG_JOB_SEARCH, value);
      check_eq("JOB_SEARCH after a refused push", value, staged);
      status_expect("after a refused push", 32'd0);
      reg_write(GA_REG_IRQ_STATUS, IRQ_JOB_ERR_BIT);
      reg_read(GA_REG_IRQ_STATUS, value);
      check_eq("IRQ_STATUS after clearing JOB_ERR", value, 0);
    end

    // range limits are accepted and end at once without a capture
    job_push(job_new(210, rng.next(), 41, 8, 8'h20, 1'b0));
    job_push(job_new(211, rng.next(), 1, 1, 8'h20, 1'b0));
    results_collect(2, 2000);
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
  endtask

  // Sets all three causes, then walks the enables and the W1C clears.
  task regs_irq();
    logic [31:0] value, expected_status;
    bit   err;
    int   waited;
    res_t res;

    reg_write(GA_REG_IRQ_ENABLE, 32'd0);
    job_push(job_new(220, 32'd0, 1, 1, 8'h10, 1'b0));
    repeat (50) @(posedge clk);
    job_stage(job_new(221, 32'd0, 0, 1, 8'h10, 1'b0));
    apb_write(GA_REG_JOB_PUSH, 32'd0, err);
    check(err, "push with BINS 0 gave no pslverr");

    reg_write(GA_REG_CTRL, 32'd1);
    waited = 0;
    do begin
      reg_read(GA_REG_IRQ_STATUS, value);
      waited += 3;
    end while (!(value & IRQ_ABORT_BIT) && waited < GA_ABORT_BOUND + 16);
    check(waited <= GA_ABORT_BOUND + 3, $sformatf("idle abort took %0d cycles", waited));
    check_eq("IRQ_STATUS with all causes", value, IRQ_RESULT_BIT | IRQ_JOB_ERR_BIT | IRQ_ABORT_BIT);
    status_expect("after an idle abort", status_word(0, 0, 0, 0, 1));
    reg_read(GA_REG_CTRL, value);
    check_eq("CTRL after the abort", value, 0);

    expected_status = 32'h7;
    for (int enable = 0; enable < 8; enable++) begin
      reg_write(GA_REG_IRQ_ENABLE, enable);
      @(negedge clk);
      check_eq($sformatf("irq with IRQ_STATUS 0x7 and IRQ_ENABLE 0x%0h", enable), irq, enable != 0);
    end

    reg_write(GA_REG_IRQ_STATUS, 32'd0);
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS after writing 0", value, expected_status);

    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      for (int enable = 0; enable < 8; enable++) begin
        reg_write(GA_REG_IRQ_ENABLE, enable);
        @(negedge clk);
        check_eq($sformatf("irq with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h", expected_status, enable
                 ), irq, (expected_status & enable) != 0);
      end
      reg_write(GA_REG_IRQ_STATUS, 32'd1 << bit_index);
      expected_status &= ~(32'd1 << bit_index);
      reg_read(GA_REG_IRQ_STATUS, value);
      check_eq($sformatf("IRQ_STATUS after clearing bit %0d", bit_index), value, expected_status);
    end
    reg_write(GA_REG_IRQ_ENABLE, 32'h7);
    @(negedge clk);
    check(!irq, "irq with IRQ_STATUS 0");

    result_read(res);
    result_check(res);
    result_pop();
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    reg_write(GA_REG_IRQ_ENABLE, 32'h0);
    status_expect("after the interrupt walk", 32'd0);
  endtask

  // The result FIFO and the credit: 16 results are held, the 17th push is refused.
  task regs_credit();
    logic [31:0] value;
    bit          err;

    for (int i = 0; i < GA_CREDIT; i++) job_push(job_new(100 + i, rng.next(), 1, 1, 8'h20, 1'b0));
    repeat (200) @(posedge clk);
    status_expect("with 16 results", status_word(0, 0, 0, 0, 16));

    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    job_stage(job_new(130, rng.next(), 1, 1, 8'h20, 1'b0));
    apb_write(GA_REG_JOB_PUSH, 32'd0, err);
    check(err, "push with 16 results held gave no pslverr");
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS after a push with no credit", value, IRQ_JOB_ERR_BIT);
    status_expect("after a push with no credit", status_word(0, 0, 0, 0, 16));

    results_collect(1, 1000);
    job_push(job_new(131, rng.next(), 1, 1, 8'h20, 1'b0));
    results_collect(GA_CREDIT, 4000);
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    status_expect("after the credit test", 32'd0);
  endtask

  // A capture job waits for samples, so the queue behind it fills; reset clears it.
  task regs_queue_full();
    logic [31:0] value;
    bit          err;
    int          prn = 140;

    fe_mode = FE_OFF;
    job_push(job_new(prn++, rng.next(), 1, 1, 8'h20, 1'b1));
    repeat (20) @(posedge clk);
    status_expect("with a capture waiting", status_word(1, 0, 0, 0, 0));
    for (int i = 0; i < GA_QUEUE_DEPTH; i++)
      job_push(job_new(prn++, rng.next(), 1, 1, 8'h20, 1'b0));
    status_expect("with a full queue", status_word(1, 0, 0, 8, 0));
    job_stage(job_new(prn++, rng.next(), 1, 1, 8'h20, 1'b0));
    apb_write(GA_REG_JOB_PUSH, 32'd0, err);
    check(err, "push with a full queue gave no pslverr");
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS after a push with a full queue", value, IRQ_JOB_ERR_BIT);
    status_expect("after a push with a full queue", status_word(1, 0, 0, 8, 0));

    reset_dut(4);
    regs_reset_values("after a reset with a full queue");
    fe_mode = FE_NOMINAL;
    repeat (2000) @(posedge clk);
    status_expect("with samples after the reset", 32'd0);
    fe_mode = FE_OFF;
  endtask

  // The block leaves reset on the second edge that samples rst_n high, and an
  // access that starts on the next cycle must complete with no wait state.
  task regs_reset_release(bit write);
    logic [31:0] value;

    drive_edge();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    @(negedge clk);
    check(!pready, "pready high in the cycle rst_n rose");
    @(posedge clk);
    @(negedge clk);
    check(!pready, "pready high one cycle after rst_n rose");
    drive_edge();
    scoreboard_clear();

    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = write ? GA_REG_IRQ_ENABLE : GA_REG_ID;
    pwdata = 32'h5;
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    check(pready, "first access after the reset release had a wait state");
    check(!pslverr, "first access after the reset release gave pslverr");
    if (!write) check_eq("ID read on the first cycle after the reset release", prdata, GA_ID_VALUE);
    drive_edge();
    psel = 1'b0;
    penable = 1'b0;
    if (write) begin
      reg_read(GA_REG_IRQ_ENABLE, value);
      check_eq("IRQ_ENABLE written on the first cycle after the reset release", value, 32'h5);
      reg_write(GA_REG_IRQ_ENABLE, 32'h0);
    end
  endtask

  // Asserts rst_n in the middle of an access phase with irq high.
  task regs_async_reset();
    bit err;

    reg_write(GA_REG_IRQ_ENABLE, IRQ_JOB_ERR_BIT);
    job_stage(job_new(1, 32'd0, 0, 0, 0, 1'b0));
    apb_write(GA_REG_JOB_PUSH, 32'd0, err);
    @(negedge clk);
    check(irq, "irq low with JOB_ERR set and enabled");

    drive_edge();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = GA_REG_ID;
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    check(pready, "read of ID had a wait state");
    #1;
    rst_n = 1'b0;
    #1;
    check(!pready, "pready high 1 ns after rst_n fell");
    check(!irq, "irq high 1 ns after rst_n fell");
    drive_edge();
    psel = 1'b0;
    penable = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    scoreboard_clear();
  endtask

  task test_regs();
    cycle_limit = 200_000;
    reg_map_build();
    signal_begin(int'(test_seed), 0.0, 1.0);
    fe_mode = FE_OFF;
    reset_dut(5);

    regs_reset_values("after reset");
    regs_read_write();
    regs_unmapped();
    regs_read_only();
    regs_result_empty();
    regs_push_refused();
    regs_irq();
    regs_credit();
    regs_queue_full();
    regs_reset_release(1'b0);
    regs_reset_values("after a read on the first cycle out of reset");
    regs_reset_release(1'b1);
    regs_async_reset();
    regs_reset_values("after an asynchronous reset");
  endtask

  // ---------------------------------------------------------------------------
  // top_no_capture
  // ---------------------------------------------------------------------------
  task test_no_capture();
    sat_t sat;
    job_t job;
    int peak1, peak2, threshold;

    cycle_limit = 700_000;
    signal_begin(int'(test_seed), 0.0, 1.0);
    sat = sat_draw(rng.range(1, 32), CN0_TRUTH);
    sat_add(sat);
    fe_mode = FE_NOMINAL;
    reset_dut(6);
    fe_program(if_step(0.0), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    job = job_new(sat.prn == 1 ? 2 : 1, carrier_word(1000.0), 1, 1, 8'h20, 1'b0);
    job_push(job);
    job_push(sat_job(sat, 1, 1, 8'h20, 1'b1, 0));
    job_push(sat_job(sat, 1, 2, 8'h20, 1'b0, 0));
    job_push(sat_job(sat, 3, 1, 8'h18, 1'b0, 1));
    status_expect("after four pushes", status_word(1, 0, 0, 2, 1));

    results_collect(4, 300_000);
    check_eq("results left in the scoreboard", sb_jobs.size(), 0);
    status_expect("after four jobs", status_word(0, 1, 1, 0, 0));

    // detection boundary: 16 * PEAK1 >= THRESH * PEAK2 holds at t, fails at t + 1
    peak1 = sb_seen[1].peak1[17:0];
    peak2 = sb_seen[1].peak2[17:0];
    threshold = peak2 == 0 ? 255 : (16 * peak1) / peak2;
    check(threshold < 255, $sformatf(
          "PEAK1 %0d and PEAK2 %0d leave no threshold to probe", peak1, peak2));
    if (threshold < 255) begin
      job_push(sat_job(sat, 1, 1, threshold, 1'b0, 0));
      job_push(sat_job(sat, 1, 1, threshold + 1, 1'b0, 0));
      results_collect(2, 200_000);
      check_eq($sformatf("DETECT at THRESH %0d", threshold), sb_seen[4].info[2], 1);
      check_eq($sformatf("DETECT at THRESH %0d", threshold + 1), sb_seen[5].info[2], 0);
      check_eq("PEAK1 of the repeated job", sb_seen[4].peak1, sb_seen[1].peak1);
    end
    status_expect("at the end", status_word(0, 1, 1, 0, 0));
  endtask

  // ---------------------------------------------------------------------------
  // top_two_prn
  // ---------------------------------------------------------------------------
  task test_two_prn();
    sat_t sat_a, sat_b;
    int prn_b;

    cycle_limit = 4_000_000;
    signal_begin(int'(test_seed), 2.5e5, 1.0);
    sat_a = sat_draw(rng.range(1, 32), 50.0);
    do prn_b = rng.range(1, 32); while (prn_b == sat_a.prn);
    sat_b = sat_draw(prn_b, 48.0);
    sat_add(sat_a);
    sat_add(sat_b);
    fe_mode = FE_NOMINAL;
    reset_dut(5);
    fe_program(if_step(2.5e5), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    job_push(sat_job(sat_a, 5, 2, 8'h20, 1'b1, 0));
    job_push(sat_job(sat_b, 5, 2, 8'h20, 1'b0, 3));
    results_collect(2, 800_000);
    status_expect("after two jobs", status_word(0, 1, 2, 0, 0));

    // longest capture, searched for both satellites
    job_push(sat_job(sat_b, 7, 8, 8'h20, 1'b1, 5));
    job_push(sat_job(sat_a, 3, 5, 8'h20, 1'b0, 1));
    results_collect(2, 2_500_000);
    status_expect("at the end", status_word(0, 1, 8, 0, 0));
  endtask

  // ---------------------------------------------------------------------------
  // top_sample_rates
  // ---------------------------------------------------------------------------
  task test_sample_rates();
    real  if_hz = 2.5e5;
    sat_t sat;
    job_t job;

    cycle_limit = 1_200_000;
    signal_begin(int'(test_seed), if_hz, 1.0);
    sat = sat_draw(rng.range(1, 32), CN0_TRUTH);
    sat_add(sat);
    fe_mode = FE_EVERY;
    reset_dut(5);
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    // one sample per cycle, IF split between FE_IF and FE_OFFSET
    fe_program(if_step(if_hz - 1.0e4), if_step(1.0e4), GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    job_push(sat_job(sat, 1, 1, 8'h20, 1'b1, 0));
    results_collect(1, 200_000);

    // random gaps, denser than nominal; a new capture invalidates the old one
    fe_mode = FE_RANDOM;
    fe_duty = 60;
    fe_program(if_step(if_hz), 32'd0, GA_DEC_STEP_RST, 32'd30);
    status_expect("before the second capture", status_word(0, 1, 1, 0, 0));
    job_push(sat_job(sat, 3, 2, 8'h20, 1'b1, 2));
    repeat (2000) @(posedge clk);
    status_expect("during the second capture", status_word(1, 0, 0, 0, 0));

    // front end writes during a capture take effect with the next one
    reg_write(GA_REG_FE_DEC, 32'h1E00_0000);
    reg_write(GA_REG_FE_QUANT, 32'd40);
    results_collect(1, 400_000);
    fe_dec_reg = 32'h1E00_0000;
    fe_quant_reg = 32'd40;

    // sparse random gaps and a longer decimation window; no truth at this rate
    fe_duty = 20;
    job = sat_job(sat, 1, 1, 8'h20, 1'b1, 0);
    job.truth_phase = -1.0;
    job.truth_bin = -1;
    job_push(job);
    results_collect(1, 300_000);

    // windows of 24 samples, the longest allowed, with a negative offset and
    // both extremes of the requantizer threshold
    fe_mode = FE_EVERY;
    fe_program(if_step(if_hz), 32'hFFFF_0000, 32'h0AAA_AAAB, 32'd0);
    job_push(job);
    results_collect(1, 300_000);
    fe_program(if_step(if_hz), 32'hFFFF_0000, 32'h0AAA_AAAB, 32'd1023);
    job_push(job);
    results_collect(1, 300_000);
  endtask

  // ---------------------------------------------------------------------------
  // top_full_grid
  // ---------------------------------------------------------------------------
  // The largest job on the longest capture, then the same grid on noise alone
  // with a centre whose bins wrap through 2^31.
  task test_full_grid();
    sat_t sat;
    job_t job;
    int   prn_absent;

    cycle_limit = 20_000_000;
    signal_begin(int'(test_seed), 2.5e5, 1.0);
    sat = sat_draw(rng.range(1, 32), 44.0);
    sat_add(sat);
    do prn_absent = rng.range(1, 32); while (prn_absent == sat.prn);
    fe_mode = FE_NOMINAL;
    reset_dut(5);
    fe_program(if_step(2.5e5), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    job_push(sat_job(sat, GA_BIN_MAX, GA_CAP_MS_MAX, 8'h20, 1'b1, 33));
    job = job_new(prn_absent, 32'h7FF0_0000, GA_BIN_MAX, GA_CAP_MS_MAX, 8'h20, 1'b0);
    job_push(job);
    results_collect(2, 10_000_000);
    status_expect("at the end", status_word(0, 1, 8, 0, 0));
  endtask

  // ---------------------------------------------------------------------------
  // top_reset_midjob
  // ---------------------------------------------------------------------------
  // Reset during a capture and during the search, then check that the next
  // jobs see no capture and compute from fresh data only.
  task test_reset_midjob();
    sat_t sat;

    cycle_limit = 900_000;
    signal_begin(int'(test_seed), 2.5e5, 1.0);
    sat = sat_draw(rng.range(1, 32), CN0_TRUTH);
    sat_add(sat);
    fe_mode = FE_NOMINAL;
    reset_dut(5);
    fe_program(if_step(2.5e5), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    // reset in the middle of a 2 ms capture
    job_push(sat_job(sat, 3, 2, 8'h20, 1'b1, 1));
    repeat (60_000) @(posedge clk);
    status_expect("during the capture", status_word(1, 0, 0, 0, 0));
    reset_dut(3);
    status_expect("after a reset during a capture", 32'd0);
    fe_program(if_step(2.5e5), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    job_push(sat_job(sat, 1, 1, 8'h20, 1'b0, 0));
    results_collect(1, 2000);

    // reset during the search of a full capture
    job_push(sat_job(sat, 3, 2, 8'h20, 1'b1, 1));
    repeat (131_000 + 40_000) @(posedge clk);
    status_expect("during the search", status_word(1, 1, 2, 0, 0));
    reset_dut(3);
    status_expect("after a reset during the search", 32'd0);
    fe_program(if_step(2.5e5), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);
    job_push(sat_job(sat, 1, 2, 8'h20, 1'b0, 0));
    job_push(sat_job(sat, 3, 1, 8'h20, 1'b1, 1));
    results_collect(2, 300_000);
    status_expect("at the end", status_word(0, 1, 1, 0, 0));
  endtask

  // ---------------------------------------------------------------------------
  // top_meetings
  // ---------------------------------------------------------------------------
  function logic [31:0] no_capture_info(int prn);
    return {16'd0, 8'(prn), 8'(GA_ST_NO_CAPTURE)};
  endfunction

  task results_wait(int count);
    logic   [31:0] status;
    longint        start = cycle;
    do begin
      reg_read(GA_REG_STATUS, status);
      check(cycle - start < 1000, $sformatf("%0d results not seen within 1000 cycles", count));
    end while (status[16:12] < count && cycle - start < 1000);
  endtask

  // NO_CAPTURE jobs end within a few cycles of the push, so a sweep of the
  // gap between the push and the next access lands the result write on
  // every cycle of that access.
  task test_meetings();
    job_t        job;
    res_t        res;
    logic [31:0] value;
    bit          err;

    cycle_limit = 100_000;
    signal_begin(int'(test_seed), 0.0, 1.0);
    fe_mode = FE_OFF;
    reset_dut(5);

    // result write against RES_INFO reads
    for (int gap = 0; gap < 8; gap++) begin
      job = job_new(10 + gap, 32'd0, 1, 1, 8'h20, 1'b0);
      job_stage(job);
      job_push_staged(job);
      repeat (gap) @(posedge clk);
      for (int i = 0; i < 6; i++) begin
        reg_read(GA_REG_RES_INFO, value);
        check(value == 0 || value == no_capture_info(job.prn), $sformatf(
              "RES_INFO 0x%08h while the result of PRN %0d was written", value, job.prn));
      end
      check_eq("RES_INFO after the result write", value, no_capture_info(job.prn));
      results_collect(1, 1000);
    end

    // result write against RES_POP of the previous result
    for (int gap = 0; gap < 8; gap++) begin
      job_push(job_new(30 + gap, 32'd0, 1, 1, 8'h20, 1'b0));
      results_wait(1);
      result_read(res);
      result_check(res);
      job = job_new(50 + gap, 32'd0, 1, 1, 8'h20, 1'b0);
      job_stage(job);
      job_push_staged(job);
      repeat (gap) @(posedge clk);
      result_pop();
      repeat (20) @(posedge clk);
      status_expect($sformatf("after a pop %0d cycles after a push", gap), status_word(0, 0, 0, 0, 1
                    ));
      results_collect(1, 1000);
    end

    // pushes against the engine taking the job before
    for (int first_gap = 0; first_gap < 4; first_gap++) begin
      for (int second_gap = 0; second_gap < 4; second_gap++) begin
        job = job_new(70 + 4 * first_gap + second_gap, 32'd0, 1, 1, 8'h20, 1'b0);
        job_stage(job);
        job_push_staged(job);
        repeat (first_gap) @(posedge clk);
        job_push_staged(job);
        repeat (second_gap) @(posedge clk);
        job_push_staged(job);
        results_collect(3, 1000);
      end
    end
    status_expect("after the push sweep", 32'd0);

    // the credit is still exactly 16
    for (int i = 0; i < GA_CREDIT; i++) job_push(job_new(100 + i, 32'd0, 1, 1, 8'h20, 1'b0));
    results_wait(GA_CREDIT);
    job_stage(job_new(120, 32'd0, 1, 1, 8'h20, 1'b0));
    apb_write(GA_REG_JOB_PUSH, 32'd0, err);
    check(err, "push with 16 results held gave no pslverr");
    results_collect(GA_CREDIT, 2000);
    status_expect("at the end", 32'd0);
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "top_single_bin": test_single_bin();
      "top_regs": test_regs();
      "top_no_capture": test_no_capture();
      "top_two_prn": test_two_prn();
      "top_sample_rates": test_sample_rates();
      "top_meetings": test_meetings();
      "top_reset_midjob": test_reset_midjob();
      "top_full_grid": test_full_grid();
      default: begin
        error_count++;
        $display("ERROR  unknown test %s", name);
      end
    endcase
  endtask

endclass
