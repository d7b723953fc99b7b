// =============================================================================
// tb_tests_control.svh : queue, abort, error and reset tests
// =============================================================================

class tb_tests_control extends tb_tests_search;

  // ---------------------------------------------------------------------------
  // Constants and state
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer EXPECT_MODEL   = 0;
  localparam integer EXPECT_ABORTED = 1;
  localparam integer EXPECT_EITHER  = 2;
  localparam integer LOG_SIZE       = 8192;
  localparam integer PASS_CYCLES    = 1040;
  localparam integer SCAN_CYCLES    = 1040;
  localparam integer ABORT_POLL_MAX = 2 * GA_ABORT_BOUND;

  int     expect_q       [$];
  bit     irq_log        [LOG_SIZE];
  int     res_wait_count [5];
  bit     logger_on    = 1'b0;
  longint abort_worst  = -1;
  int     res_wait_max = 0;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Cycle bookkeeping
  // ---------------------------------------------------------------------------
  // irq is logged at every falling edge, when apb_access also samples prdata,
  // so a register value and the pin can be compared on the same cycle.
  task logger_start();
    if (logger_on) return;
    logger_on = 1'b1;
    fork
      forever begin
        @(negedge clk);
        irq_log[cycle%LOG_SIZE] = irq;
      end
    join_none
  endtask

  function longint irq_first(longint from, longint to);
    for (longint c = from; c <= to; c++) if (irq_log[c%LOG_SIZE]) return c;
    return -1;
  endfunction

  // Returns 1 ns after the edge that set cycle to edge_index.
  task at_cycle(longint edge_index);
    drive_edge();
    while (cycle < edge_index) drive_edge();
  endtask

  // The write of an access started at cycle n lands on edge n + 3.
  task write_at(longint edge_index, logic [11:0] addr, logic [31:0] data, output bit err);
    check(cycle < edge_index - 3, $sformatf(
          "write to 0x%03h planned for edge %0d started late at cycle %0d", addr, edge_index, cycle
          ));
    at_cycle(edge_index - 3);
    apb_write(addr, data, err);
    check_eq($sformatf("edge of the write to 0x%03h", addr), apb_cycle + 1, edge_index);
  endtask

  // A write and a read with no idle cycle between them, so the read samples
  // the block one cycle after the write edge. Neither may wait.
  task apb_pair(logic [11:0] write_addr, logic [31:0] data, logic [11:0] read_addr,
                output logic [31:0] rdata, output bit write_err, output bit read_err,
                output longint write_edge);
    drive_edge();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = write_addr;
    pwdata = data;
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    check(pready, $sformatf("write to 0x%03h had a wait state", write_addr));
    write_err  = pslverr;
    write_edge = cycle + 1;
    drive_edge();
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = read_addr;
    pwdata  = rng.next();
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    check(pready, $sformatf("read of 0x%03h had a wait state", read_addr));
    rdata = prdata;
    read_err = pslverr;
    apb_cycle = cycle;
    drive_edge();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Jobs and expected outcomes
  // ---------------------------------------------------------------------------
  function job_t quick_job(int prn, int bin_count, int len, bit capture);
    return job_new(prn, rng.next(), bin_count, len, rng.range(0, 255), capture);
  endfunction

  function void expect_clear();
    expect_q.delete();
  endfunction

  task push(job_t job, int expect_kind);
    job_push(job);
    expect_q.push_back(expect_kind);
  endtask

  task push_staged(job_t job, int expect_kind);
    job_push_staged(job);
    expect_q.push_back(expect_kind);
  endtask

  // A refused push must leave the staging registers and STATUS as they were.
  task push_refused(string why);
    logic [31:0] status_old, status_new, search_before, search_after, irq_status;
    bit err;
    reg_read(GA_REG_STATUS, status_old);
    reg_read(GA_REG_JOB_SEARCH, search_before);
    reg_write(GA_REG_IRQ_STATUS, IRQ_JOB_ERR_BIT);
    apb_write(GA_REG_JOB_PUSH, rng.next(), err);
    check(err, $sformatf("push %s gave no pslverr", why));
    reg_read(GA_REG_IRQ_STATUS, irq_status);
    check(irq_status[GA_IRQ_JOB_ERR], $sformatf("push %s left JOB_ERR clear", why));
    reg_read(GA_REG_STATUS, status_new);
    check_eq($sformatf("STATUS after the push %s", why), status_new, status_old);
    reg_read(GA_REG_JOB_SEARCH, search_after);
    check_eq($sformatf("JOB_SEARCH after the push %s", why), search_after, search_before);
    reg_write(GA_REG_IRQ_STATUS, IRQ_JOB_ERR_BIT);
  endtask

  function logic [31:0] aborted_info(int prn);
    return {16'd0, 8'(prn), 6'd0, GA_ST_ABORTED};
  endfunction

  task aborted_check(res_t res);
    job_t  job = sb_jobs.pop_front();
    string who;
    sb_results++;
    sb_seen.push_back(res);
    who = $sformatf("result %0d (PRN %0d)", sb_results, job.prn);
    check_eq({who, " RES_INFO of an ABORTED result"}, res.info, aborted_info(job.prn));
    check_eq({who, " RES_PHASE of an ABORTED result"}, res.phase, 0);
    check_eq({who, " RES_PEAK1 of an ABORTED result"}, res.peak1, 0);
    check_eq({who, " RES_PEAK2 of an ABORTED result"}, res.peak2, 0);
    check_eq({who, " RES_TAG_LO of an ABORTED result"}, res.tag_lo, 0);
    check_eq({who, " RES_TAG_HI of an ABORTED result"}, res.tag_hi, 0);
    $display("RESULT %0d  PRN %0d  ABORTED", sb_results, job.prn);
  endtask

  task outcome_check(res_t res);
    int expect_kind;
    if (expect_q.size() == 0 || sb_jobs.size() == 0) begin
      check(0, $sformatf("result 0x%08h without an accepted job", res.info));
      return;
    end
    expect_kind = expect_q.pop_front();
    if (expect_kind == EXPECT_ABORTED ||
        (expect_kind == EXPECT_EITHER && res.info[1:0] == GA_ST_ABORTED))
      aborted_check(res);
    else result_check(res);
  endtask

  task res_wait_note();
    int waits = apb_waits > 4 ? 4 : apb_waits;
    res_wait_count[waits]++;
    if (apb_waits > res_wait_max) res_wait_max = apb_waits;
  endtask

  // Pops count results in order and checks each against its job.
  task drain(int count, longint limit);
    logic   [31:0] status;
    res_t          res;
    int            got = 0;
    longint        progress = cycle;
    while (got < count) begin
      reg_read(GA_REG_STATUS, status);
      if (status[16:12] != 0) begin
        result_read(res);
        outcome_check(res);
        result_pop();
        got++;
        progress = cycle;
      end else begin
        idle(rng.range(0, 63));
        if (cycle - progress > limit) begin
          error_count++;
          $display("ERROR  cycle %0d  %0d of %0d results within %0d cycles", cycle, got, count,
                   limit);
          finish_test();
        end
      end
    end
  endtask

  task scoreboard_empty(string when);
    check_eq({"jobs without a result ", when}, sb_jobs.size(), 0);
    check_eq({"expected outcomes left ", when}, expect_q.size(), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Abort and its measurement
  // ---------------------------------------------------------------------------
  // Expects IRQ_ENABLE to hold ABORT_DONE alone and the bit to be clear.
  // STATUS is polled until ABORT_BUSY falls, and each poll is checked
  // against irq on its own cycle.
  // A cap_valid of 2 leaves the capture fields of STATUS unchecked.
  task abort_run(string phase, int results_after, int cap_valid, int cap_len, bit allow_idle,
                 output longint took);
    logic [31:0] status, value;
    bit err, read_err;
    longint write_edge, done_at;
    int polls = 0;
    bit busy_seen = 1'b0;

    apb_pair(GA_REG_CTRL, 32'd1, GA_REG_STATUS, status, err, read_err, write_edge);
    check(!err, {"CTRL write ", phase, " gave pslverr"});
    check(!read_err, {"STATUS read after the CTRL write ", phase, " gave pslverr"});
    check(
        status[1] || allow_idle, $sformatf(
        "abort %s: ABORT_BUSY low on the cycle after the CTRL write (STATUS 0x%08h)", phase, status
        ));

    forever begin
      if (polls > 0) reg_read(GA_REG_STATUS, status);
      polls++;
      if (status[1]) busy_seen = 1'b1;
      if (irq_log[apb_cycle%LOG_SIZE])
        check(!status[1], $sformatf(
              "abort %s: ABORT_BUSY high at cycle %0d with ABORT_DONE already set", phase, apb_cycle
              ));
      else
        check(status[1], $sformatf(
              "abort %s: ABORT_BUSY low at cycle %0d before ABORT_DONE", phase, apb_cycle));
      if (!status[1] || cycle - write_edge >= ABORT_POLL_MAX) break;
    end

    check(busy_seen || allow_idle, $sformatf("abort %s: ABORT_BUSY never seen high", phase));
    done_at = irq_first(write_edge, cycle - 1);
    check(done_at >= 0, $sformatf("abort %s: irq for ABORT_DONE never rose", phase));
    took = done_at - write_edge;
    check(took >= 0 && took <= GA_ABORT_BOUND, $sformatf(
          "abort %s: ABORT_DONE %0d cycles after the CTRL write", phase, took));
    if (took > abort_worst) abort_worst = took;
    $display("ABORT  %-28s done %0d cycles after the CTRL write, %0d polls", phase, took, polls);

    if (cap_valid > 1) begin
      reg_read(GA_REG_STATUS, value);
      check_eq({"STATUS after the abort ", phase, " with the capture fields masked"},
               value & ~32'h7C, status_word(0, 0, 0, 0, results_after));
    end else
      status_expect({"after the abort ", phase}, status_word(0, cap_valid, cap_len, 0, results_after
                    ));
    reg_read(GA_REG_IRQ_STATUS, value);
    check(value[GA_IRQ_ABORT], {"ABORT_DONE clear after the abort ", phase});
    if (allow_idle) check_eq({"IRQ_STATUS after the abort ", phase}, value, IRQ_ABORT_BIT);
    reg_write(GA_REG_IRQ_STATUS, IRQ_ABORT_BIT);
    reg_read(GA_REG_CTRL, value);
    check_eq({"CTRL after the abort ", phase}, value, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Unit watch
  // ---------------------------------------------------------------------------
  // The unit handshakes named in section 9 of the design specification are
  // read through the hierarchy, to tell which pass or unit an abort request
  // met and on which cycle each job was taken and its result written.
  // Nothing is driven through them, and no expected result value comes from
  // them.
  // verilog_format: off
  localparam integer MEET_CAPTURE    = 0;
  localparam integer MEET_CODE_LOAD  = 1;
  localparam integer MEET_CODE_STAGE = 2;
  localparam integer MEET_P0         = 3;
  localparam integer MEET_FORWARD    = 4;
  localparam integer MEET_PRODUCT    = 5;
  localparam integer MEET_INVERSE    = 6;
  localparam integer MEET_OUTPUT     = 7;
  localparam integer MEET_SCAN       = 8;
  localparam integer MEET_RESULT     = 9;
  localparam integer MEET_TAKE       = 10;
  localparam integer MEET_WOULD_TAKE = 11;
  localparam integer MEET_KINDS      = 12;
  localparam integer PASS_CODE_LOAD  = 32;
  localparam integer PASS_PRODUCT    = 10;
  localparam integer PASS_OUTPUT     = 20;
  localparam integer PASS_SETTLE     = 200;

  bit     watch_on        = 1'b0;
  int     watch_pass      = -1;
  longint watch_pass_at   = 0;
  int     watch_outputs   = 0;
  longint watch_scan_at   = -1;
  longint watch_cap_at    = -1;
  bit     watch_running   = 1'b0;
  bit     watch_scanning  = 1'b0;
  longint ctrl_at         = -1;
  int     ctrl_mask       = 0;
  longint watch_writes    [$];
  longint watch_takes     [$];
  longint meet_at         [$];
  longint meet_ctrl       [$];
  int     meet_mask       [$];
  string  meet_text       [$];
  int     meet_total      [MEET_KINDS];
  // verilog_format: on

  function string pass_label(int pass);
    if (pass == PASS_CODE_LOAD) return "code load";
    if (pass > PASS_CODE_LOAD) return $sformatf("code stage %0d", pass - PASS_CODE_LOAD);
    return $sformatf("P%0d", pass);
  endfunction

  function string meet_label(int kind);
    case (kind)
      MEET_CAPTURE:    return "capture";
      MEET_CODE_LOAD:  return "code load pass";
      MEET_CODE_STAGE: return "code stage pass";
      MEET_P0:         return "P0";
      MEET_FORWARD:    return "P1 to P9";
      MEET_PRODUCT:    return "P10";
      MEET_INVERSE:    return "P11 to P19";
      MEET_OUTPUT:     return "P20";
      MEET_SCAN:       return "peak scan";
      MEET_RESULT:     return "OK result offered";
      MEET_TAKE:       return "job taken";
      default:         return "job about to be taken";
    endcase
  endfunction

  // What an abort request on this cycle meets, before this cycle's pulses
  // move the watch on. A take is judged on the cycle of the CTRL write.
  function int meet_now(int from_ctrl, output string text);
    int mask = from_ctrl;
    int kind;
    text = "";
    if (`TB_DUT.cap_fe_run) mask |= 1 << MEET_CAPTURE;
    if (`TB_DUT.fft_busy && watch_pass >= 0) begin
      if (watch_pass == PASS_CODE_LOAD) kind = MEET_CODE_LOAD;
      else if (watch_pass > PASS_CODE_LOAD) kind = MEET_CODE_STAGE;
      else if (watch_pass == 0) kind = MEET_P0;
      else if (watch_pass < PASS_PRODUCT) kind = MEET_FORWARD;
      else if (watch_pass == PASS_PRODUCT) kind = MEET_PRODUCT;
      else if (watch_pass < PASS_OUTPUT) kind = MEET_INVERSE;
      else kind = MEET_OUTPUT;
      mask |= 1 << kind;
      text = {" ", pass_label(watch_pass)};
    end
    if (watch_scanning) mask |= 1 << MEET_SCAN;
    if (`TB_DUT.seq_res_valid && `TB_DUT.seq_res_status == GA_ST_OK) mask |= 1 << MEET_RESULT;
    if (`TB_DUT.job_valid && !`TB_DUT.seq_job_pop && !watch_running && !`TB_DUT.seq_abort_busy)
      mask |= 1 << MEET_WOULD_TAKE;
    for (int k = 0; k < MEET_KINDS; k++)
    if (mask[k] && !(k >= MEET_CODE_LOAD && k <= MEET_OUTPUT))
      text = {text, text == "" ? " " : ", ", meet_label(k)};
    if (text == "") text = " nothing";
    return mask;
  endfunction

  function void watch_sample();
    int    mask;
    string text;
    if (!rst_n) begin
      watch_pass = -1;
      watch_scan_at = -1;
      watch_cap_at = -1;
      watch_running = 1'b0;
      watch_scanning = 1'b0;
      return;
    end

    if (psel && penable && pready && pwrite && paddr == GA_REG_CTRL && pwdata[0]) begin
      ctrl_at   = cycle;
      ctrl_mask = `TB_DUT.seq_job_pop ? 1 << MEET_TAKE : 0;
    end

    if (`TB_DUT.reg_abort) begin
      mask = meet_now(ctrl_mask, text);
      ctrl_mask = 0;
      meet_at.push_back(cycle);
      meet_ctrl.push_back(ctrl_at);
      meet_mask.push_back(mask);
      meet_text.push_back(text);
      for (int k = 0; k < MEET_KINDS; k++) if (mask[k]) meet_total[k]++;
    end

    if (`TB_DUT.seq_job_pop) begin
      watch_takes.push_back(cycle);
      watch_running = 1'b1;
    end
    if (`TB_DUT.seq_res_valid && `TB_DUT.regs_res_ready) begin
      watch_writes.push_back(cycle);
      watch_running = 1'b0;
    end

    if (`TB_DUT.seq_fft_start) begin
      watch_pass = `TB_DUT.seq_fft_code ? PASS_CODE_LOAD : 0;
      watch_pass_at = cycle;
    end else if (`TB_DUT.fft_pass_done) begin
      if (`TB_DUT.fft_pass_id == PASS_OUTPUT) watch_outputs++;
      watch_pass = int'(`TB_DUT.fft_pass_id) + 1;
      watch_pass_at = cycle;
    end
    if (`TB_DUT.fft_done || `TB_DUT.seq_abort) watch_pass = -1;

    if (`TB_DUT.seq_scan_start) begin
      watch_scanning = 1'b1;
      watch_scan_at  = cycle;
    end
    if (`TB_DUT.peak_done || `TB_DUT.seq_abort) begin
      watch_scanning = 1'b0;
      watch_scan_at  = -1;
    end
    if (`TB_DUT.cap_fe_run && watch_cap_at < 0) watch_cap_at = cycle;
    if (!`TB_DUT.cap_fe_run) watch_cap_at = -1;
  endfunction

  task watch_start();
    if (watch_on) return;
    watch_on = 1'b1;
    fork
      forever begin
        @(negedge clk);
        watch_sample();
      end
    join_none
  endtask

  // Forgets writes and takes, with no job outstanding.
  function void watch_clear();
    watch_writes.delete();
    watch_takes.delete();
    watch_outputs = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Common set-up
  // ---------------------------------------------------------------------------
  sat_t sat;

  task setup(real if_hz, int limit, int fe_pattern);
    cycle_limit = limit;
    signal_begin(int'(test_seed), if_hz, 1.0);
    sat = sat_draw(rng.range(1, 32), CN0_TRUTH);
    sat_add(sat);
    fe_mode = fe_pattern;
    reset_dut(5);
    expect_clear();
    logger_start();
    fe_program(if_step(if_hz), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
  endtask

  function job_t sat_search(int bin_count, int len, bit capture);
    return job_new(sat.prn, carrier_word(sat.doppler_hz), bin_count, len, 8'h20, capture);
  endfunction

  // Cycles from the push to the result write, for a job on an idle engine
  task job_latency(job_t job, output longint took);
    longint push_edge;
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);
    job_stage(job);
    push_staged(job, EXPECT_MODEL);
    push_edge = apb_cycle + 1;
    wait_irq(400_000);
    took = cycle - push_edge;
    reg_write(GA_REG_IRQ_ENABLE, IRQ_ABORT_BIT);
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    drain(1, 1000);
  endtask

  // ---------------------------------------------------------------------------
  // top_abort
  // ---------------------------------------------------------------------------
  longint t_one_bin, t_two_bins, t_capture, cell_cycles, cell_start;
  int capture_deltas[$] = '{-400, -4, -2, -1, 0, 1, 2, 4, 400};

  // A running reuse job with queued jobs behind it, aborted at offset
  // cycles after its push, then one job to show a clean restart. A kind of
  // -1 leaves the pass unchecked, for points aimed at a pass boundary.
  task abort_search_at(string phase, int bin_count, longint offset, int queued, int kind);
    job_t job;
    longint push_edge, took;
    int meets = meet_at.size();

    job = sat_search(bin_count, 1, 1'b0);
    job_stage(job);
    push_staged(job, EXPECT_ABORTED);
    push_edge = apb_cycle + 1;
    for (int i = 0; i < queued; i++)
      push(quick_job(100 + i, rng.range(1, 3), 1, i % 2 == 1), EXPECT_ABORTED);
    check(cycle <= push_edge + offset - 4, $sformatf(
          "abort %s planned %0d cycles after the push started late", phase, offset));
    at_cycle(push_edge + offset - 3);
    abort_run(phase, queued + 1, 1'b1, 1, 1'b0, took);
    check_eq({"abort requests seen for the abort ", phase}, meet_at.size() - meets, 1);
    if (meet_at.size() > meets) begin
      $display("ABORT  %-28s met%s", phase, meet_text[meets]);
      if (kind >= 0)
        check(meet_mask[meets][kind], $sformatf(
              "abort %s met%s, not the %s", phase, meet_text[meets], meet_label(kind)));
    end
    drain(queued + 1, 1000);

    push(sat_search(1, 1, 1'b0), EXPECT_MODEL);
    drain(1, 100_000);
    scoreboard_empty({"after the abort ", phase});
  endtask

  // A capture job aborted delta cycles from the estimated end of its capture.
  // Well before the end no capture may remain, well after it the capture
  // must stay, and in between a capture left valid must be the complete one.
  task abort_capture_end(longint capture_cycles, int delta);
    job_t        job;
    res_t        res;
    logic [31:0] status;
    longint push_edge, took, tag, first_sample;
    string phase = $sformatf("capture end %0d", delta);

    job = sat_search(1, 1, 1'b1);
    job_stage(job);
    push_staged(job, EXPECT_ABORTED);
    push_edge = apb_cycle + 1;
    first_sample = apb_fe_next;
    at_cycle(push_edge + capture_cycles + delta - 3);
    abort_run(phase, 1, 2, 0, 1'b0, took);
    reg_read(GA_REG_STATUS, status);
    if (delta < -100) check_eq({phase, " CAP_VALID"}, status[2], 0);
    if (delta > 100) check_eq({phase, " CAP_VALID"}, status[2], 1);
    check_eq({phase, " CAP_LEN"}, status[6:3], status[2] ? 1 : 0);
    drain(1, 1000);

    push(sat_search(1, 1, 1'b0), EXPECT_MODEL);
    if (status[2]) begin
      results_reach(1, 100_000);
      result_read(res);
      tag = {res.tag_hi[15:0], res.tag_lo};
      check(tag >= first_sample && tag <= first_sample + TAG_SLACK, $sformatf(
            "%s: tag 0x%0h of the kept capture is not the aborted capture job's (0x%0h)",
            phase,
            tag,
            first_sample
            ));
      note($sformatf("%s: capture kept, tag 0x%0h", phase, tag));
      model_capture(tag, 1);
      sb_cap_valid = 1'b1;
      sb_cap_len   = 1;
      sb_cap_tag   = tag;
      outcome_check(res);
      result_pop();
    end else begin
      sb_cap_valid = 1'b0;
      drain(1, 1000);
    end
    $display("ABORT  %s  capture %s", phase, status[2] ? "kept" : "dropped");
  endtask

  task test_abort();
    job_t job;
    longint push_edge, took, result_edge;
    logic [31:0] value;
    bit          err;
    int kept = 0, lost = 0;

    setup(2.5e5, 4_000_000, FE_NOMINAL);
    watch_start();
    reg_write(GA_REG_IRQ_ENABLE, IRQ_ABORT_BIT);

    // nothing running, queue empty
    abort_run("idle", 0, 1'b0, 0, 1'b1, took);
    scoreboard_empty("after the idle abort");

    // capture waiting for its first sample
    fe_mode = FE_OFF;
    push(sat_search(1, 1, 1'b1), EXPECT_ABORTED);
    push(quick_job(201, 1, 1, 1'b0), EXPECT_ABORTED);
    idle(200);
    status_expect("with a capture waiting for samples", status_word(1, 0, 0, 1, 0));
    abort_run("capture waiting for samples", 2, 1'b0, 0, 1'b0, took);
    drain(2, 1000);
    fe_mode = FE_NOMINAL;

    // capture in progress, then a reuse job must find no capture
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    drain(1, 200_000);
    status_expect("with a capture held", status_word(0, 1, 1, 0, 0));
    push(sat_search(1, 1, 1'b1), EXPECT_ABORTED);
    push(quick_job(202, 2, 1, 1'b0), EXPECT_ABORTED);
    push(quick_job(203, 1, 1, 1'b1), EXPECT_ABORTED);
    idle(rng.range(20_000, 50_000));
    status_expect("during a capture", status_word(1, 0, 0, 2, 0));
    abort_run("capture in progress", 3, 1'b0, 0, 1'b0, took);
    sb_cap_valid = 1'b0;
    drain(3, 1000);
    push(quick_job(204, 1, 1, 1'b0), EXPECT_MODEL);
    drain(1, 1000);
    check_eq("status of a reuse job after an aborted capture", sb_seen[$].info[1:0],
             GA_ST_NO_CAPTURE);
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    drain(1, 200_000);
    scoreboard_empty("after the capture aborts");

    // timing of reuse jobs on an idle engine
    job_latency(sat_search(1, 1, 1'b0), t_one_bin);
    job_latency(sat_search(2, 1, 1'b0), t_two_bins);
    cell_cycles = t_two_bins - t_one_bin;
    cell_start  = t_one_bin - cell_cycles - SCAN_CYCLES;
    $display(
        "TIMING  one bin %0d  two bins %0d  cell %0d  first cell from %0d cycles after the push",
        t_one_bin, t_two_bins, cell_cycles, cell_start);
    check(cell_cycles > 20 * 1024 && cell_cycles < 26_000, $sformatf(
          "%0d cycles per bin, outside the cycle schedule", cell_cycles));

    // around the end of a capture
    job_latency(sat_search(1, 1, 1'b1), t_capture);
    $display("TIMING  capture job %0d  capture about %0d cycles", t_capture, t_capture - t_one_bin);
    foreach (capture_deltas[i]) abort_capture_end(t_capture - t_one_bin, capture_deltas[i]);
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    drain(1, 200_000);
    scoreboard_empty("after the capture end sweep");

    // the engine taking the job, the code program, then points of a cell
    abort_search_at("just after the take", 1, 4, 0, MEET_CODE_LOAD);
    abort_search_at("code program", 1, cell_start / 3, 3, MEET_CODE_STAGE);
    abort_search_at("code program end", 1, cell_start - 200, 1, MEET_CODE_STAGE);
    abort_search_at("cell P0", 1, cell_start + PASS_CYCLES / 2, 2, MEET_P0);
    abort_search_at("cell P5", 1, cell_start + 5 * PASS_CYCLES + PASS_CYCLES / 2, 1, MEET_FORWARD);
    abort_search_at("cell P9 to P10", 1, cell_start + 10 * PASS_CYCLES - 40, 2, -1);
    abort_search_at("cell P10", 1, cell_start + 10 * PASS_CYCLES + PASS_CYCLES, 1, MEET_PRODUCT);
    abort_search_at("cell P10 to P11", 1, cell_start + 12 * PASS_CYCLES, 2, -1);
    abort_search_at("cell P19", 1, cell_start + 20 * PASS_CYCLES + 600, 1, MEET_INVERSE);
    abort_search_at("cell P20", 1, cell_start + 21 * PASS_CYCLES + PASS_CYCLES / 2, 1, MEET_OUTPUT);
    abort_search_at("peak scan between bins", 2, cell_start + cell_cycles + SCAN_CYCLES / 2, 2,
                    MEET_SCAN);
    abort_search_at("second bin P0", 3, cell_start + cell_cycles + PASS_CYCLES / 3, 2, MEET_P0);

    // abort edge swept across the measured result write
    for (int delta = -4; delta <= 8; delta++) begin
      job = sat_search(1, 1, 1'b0);
      job_stage(job);
      push_staged(job, EXPECT_EITHER);
      push_edge = apb_cycle + 1;
      push(quick_job(210 + delta, 1, 1, 1'b0), EXPECT_ABORTED);
      push(quick_job(220 + delta, 2, 1, 1'b0), EXPECT_ABORTED);
      result_edge = push_edge + t_one_bin;
      at_cycle(result_edge + delta - 3);
      abort_run($sformatf("result write %0d", delta), 3, 1'b1, 1, 1'b0, took);
      reg_read(GA_REG_RES_INFO, value);
      if (value[1:0] == GA_ST_ABORTED) lost++;
      else kept++;
      if (delta >= 0)
        check(value[1:0] == GA_ST_OK, $sformatf(
              "abort %0d cycles after the result write lost the result (RES_INFO 0x%08h)",
              delta,
              value
              ));
      drain(3, 1000);
      push(sat_search(1, 1, 1'b0), EXPECT_MODEL);
      drain(1, 100_000);
    end
    $display("ABORT  result write sweep  kept %0d  aborted %0d", kept, lost);

    // A train of jobs without a capture ends one after another. Once one of
    // them ends ABORTED, every later one must too.
    for (int delta = 0; delta <= 18; delta += 2) begin
      job = sat_search(1, 1, 1'b0);
      job_stage(job);
      push_staged(job, EXPECT_MODEL);
      push_edge = apb_cycle + 1;
      for (int i = 0; i < GA_QUEUE_DEPTH; i++)
      push(quick_job(240 + i, rng.range(1, GA_BIN_MAX), rng.range(2, GA_CAP_MS_MAX), 1'b0),
           EXPECT_EITHER);
      at_cycle(push_edge + t_one_bin + delta - 3);
      abort_run($sformatf("train of results %0d", delta), GA_QUEUE_DEPTH + 1, 1'b1, 1, 1'b0, took);
      for (int i = 0; i <= GA_QUEUE_DEPTH; i++) begin
        res_t res;
        result_read(res);
        if (res.info[1:0] == GA_ST_ABORTED)
          for (int k = 1; k < expect_q.size(); k++) expect_q[k] = EXPECT_ABORTED;
        outcome_check(res);
        result_pop();
      end
      scoreboard_empty($sformatf("after the train of results %0d", delta));
    end
    push(sat_search(1, 1, 1'b0), EXPECT_MODEL);
    drain(1, 100_000);

    // idle again, after all of the above
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    abort_run("idle after traffic", 0, 1'b1, 1, 1'b1, took);
    check(took > 3, $sformatf("idle abort of %0d cycles leaves no room for the clear sweep", took));
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS after the last abort", value & IRQ_ABORT_BIT, 0);

    // ABORT_DONE cleared around the cycle it is set
    for (int delta = -4; delta <= 3; delta++) begin
      longint write_edge;
      reg_write(GA_REG_IRQ_STATUS, 32'h7);
      apb_write(GA_REG_CTRL, 32'd1, err);
      write_edge = apb_cycle + 1;
      write_at(write_edge + took + delta, GA_REG_IRQ_STATUS, IRQ_ABORT_BIT, err);
      idle(GA_ABORT_BOUND);
      reg_read(GA_REG_IRQ_STATUS, value);
      check_eq($sformatf("ABORT_DONE after a clear %0d cycles from the event", delta),
               value[GA_IRQ_ABORT], delta <= 0);
      @(negedge clk);
      check_eq($sformatf("irq after an ABORT_DONE clear %0d cycles from the event", delta), irq,
               delta <= 0);
    end

    scoreboard_empty("at the end");
    status_expect("at the end", status_word(0, 1, 1, 0, 0));
    $display("ABORT  worst case %0d cycles against the bound of %0d", abort_worst, GA_ABORT_BOUND);
  endtask

  // ---------------------------------------------------------------------------
  // top_abort_push
  // ---------------------------------------------------------------------------
  // One job running and seven queued are aborted. A push follows on the next
  // access and is repeated until ABORT_DONE. Each push is judged by irq on
  // the cycle the block samples it.
  task abort_push_round(string name, bit read_each, bit abort_twice);
    job_t        job;
    logic [31:0] value;
    bit err, done;
    longint write_edge, done_at, took;
    int refused = 0, accepted = 0, pushes = 0;

    push(sat_search(2, 1, 1'b0), EXPECT_ABORTED);
    for (int i = 0; i < 7; i++)
      push(quick_job(110 + i, rng.range(1, 3), rng.range(1, 2), i % 3 == 0), EXPECT_ABORTED);
    idle(rng.range(100, 3000));
    status_expect({name, " with one job running and seven queued"}, status_word(1, 1, 1, 7, 0));

    job = sat_search(1, 1, 1'b0);
    job_stage(job);
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    reg_write(GA_REG_IRQ_ENABLE, IRQ_ABORT_BIT);

    apb_write(GA_REG_CTRL, 32'd1, err);
    check(!err, "CTRL write gave pslverr");
    write_edge = apb_cycle + 1;
    do begin
      apb_write(GA_REG_JOB_PUSH, rng.next(), err);
      pushes++;
      done = irq_log[apb_cycle%LOG_SIZE];
      if (!done) begin
        check(err, $sformatf(
              "%s: push at cycle %0d, %0d cycles into the abort, was accepted",
              name,
              apb_cycle,
              apb_cycle - write_edge
              ));
        refused++;
      end else
        check(!err, $sformatf("%s: push at cycle %0d after ABORT_DONE was refused", name, apb_cycle
              ));
      if (!err) begin
        job.fe_at_push = apb_fe_next;
        job.cycle_at_push = apb_cycle;
        sb_jobs.push_back(job);
        expect_q.push_back(EXPECT_MODEL);
        accepted++;
      end
      if (read_each) begin
        reg_read(GA_REG_IRQ_STATUS, value);
        if (err) check(value[GA_IRQ_JOB_ERR], {name, ": refused push left JOB_ERR clear"});
        reg_write(GA_REG_IRQ_STATUS, IRQ_JOB_ERR_BIT);
      end
      if (abort_twice && pushes == 1) begin
        apb_write(GA_REG_CTRL, 32'd1, err);
        check(!err, "second CTRL write gave pslverr");
      end
    end while (!done && cycle - write_edge < ABORT_POLL_MAX);

    done_at = irq_first(write_edge, cycle - 1);
    took = done_at - write_edge;
    check(done_at >= 0 && took <= GA_ABORT_BOUND, $sformatf(
          "%s: ABORT_DONE %0d cycles after the CTRL write", name, took));
    if (took > abort_worst) abort_worst = took;
    $display("ABORT  %s  done %0d cycles after the CTRL write  pushes %0d  refused %0d", name,
             took, pushes, refused);
    check(refused > 0, {name, ": no push met the abort"});
    check_eq({name, " pushes accepted after ABORT_DONE"}, accepted, 1);

    reg_read(GA_REG_IRQ_STATUS, value);
    check(value[GA_IRQ_ABORT], {name, ": ABORT_DONE clear"});
    if (!read_each) check(value[GA_IRQ_JOB_ERR], {name, ": JOB_ERR clear after refused pushes"});
    status_expect({name, " after the abort"}, status_word(1, 1, 1, 0, 8));

    // no further ABORT_DONE, also after a CTRL write during the abort
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    idle(2 * GA_ABORT_BOUND);
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq({name, " IRQ_STATUS well after the abort"}, value, 0);
    status_expect({name, " well after the abort"}, status_word(1, 1, 1, 0, 8));

    drain(8 + accepted, 100_000);
    push(sat_search(1, 1, 1'b0), EXPECT_MODEL);
    drain(1, 100_000);
    scoreboard_empty({"after ", name});
  endtask

  // The CTRL write is followed with no idle cycle by pushes on every second
  // cycle, the first sampled on the cycle after the write. The staged job
  // ends without a capture, so pushes after ABORT_DONE are judged by the
  // credit alone.
  task abort_push_burst();
    job_t        job;
    logic [31:0] value;
    bit err, done = 1'b0;
    longint write_edge, took = -1;
    int refused = 0, accepted = 0, after_done = 0;

    push(sat_search(2, 1, 1'b0), EXPECT_ABORTED);
    for (int i = 0; i < 7; i++) push(quick_job(160 + i, rng.range(1, 3), 1, 1'b0), EXPECT_ABORTED);
    idle(rng.range(100, 3000));
    job = quick_job(170, 3, 4, 1'b0);
    job_stage(job);
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    reg_write(GA_REG_IRQ_ENABLE, IRQ_ABORT_BIT);

    drive_edge();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = GA_REG_CTRL;
    pwdata = 32'd1;
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    write_edge = cycle + 1;
    while (after_done < 3 && cycle - write_edge < ABORT_POLL_MAX) begin
      drive_edge();
      penable = 1'b0;
      paddr   = GA_REG_JOB_PUSH;
      pwdata  = rng.next();
      drive_edge();
      penable = 1'b1;
      @(negedge clk);
      check(pready, "push in a burst had a wait state");
      err = pslverr;
      if (!done && irq) begin
        done = 1'b1;
        took = cycle - write_edge;
      end
      if (!done) begin
        check(
            err, $sformatf(
            "push %0d cycles after the CTRL write, before ABORT_DONE, accepted", cycle - write_edge
            ));
        refused++;
      end else begin
        after_done++;
        if (accepted + 8 < GA_CREDIT)
          check(
              !err, $sformatf(
              "push %0d cycles after the CTRL write, after ABORT_DONE, refused", cycle - write_edge
              ));
      end
      if (!err) begin
        sb_jobs.push_back(job);
        expect_q.push_back(EXPECT_MODEL);
        accepted++;
      end
    end
    drive_edge();
    psel = 1'b0;
    penable = 1'b0;

    check(took >= 0 && took <= GA_ABORT_BOUND, $sformatf(
          "pushes on every second cycle: ABORT_DONE %0d cycles after the CTRL write", took));
    if (took > abort_worst) abort_worst = took;
    $display(
        "ABORT  pushes on every second cycle  done %0d cycles after the CTRL write  refused %0d  accepted %0d",
        took, refused, accepted);
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS after the push burst", value,
             IRQ_RESULT_BIT | IRQ_JOB_ERR_BIT | IRQ_ABORT_BIT);
    idle(50);
    status_expect("after the push burst", status_word(0, 1, 1, 0, 8 + accepted));
    drain(8 + accepted, 1000);
    push(sat_search(1, 1, 1'b0), EXPECT_MODEL);
    drain(1, 100_000);
    scoreboard_empty("after the push burst");
  endtask

  task test_abort_push();
    setup(2.5e5, 2_000_000, FE_NOMINAL);
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    drain(1, 200_000);
    abort_push_round("back-to-back pushes", 1'b0, 1'b0);
    abort_push_round("pushes with JOB_ERR reads", 1'b1, 1'b0);
    abort_push_round("pushes and a second abort", 1'b0, 1'b1);
    abort_push_burst();
    status_expect("at the end", status_word(0, 1, 1, 0, 0));
  endtask

  // ---------------------------------------------------------------------------
  // top_abort_units
  // ---------------------------------------------------------------------------
  // Two writes with gap idle cycles between the access phase of the first
  // and the setup phase of the second. Neither may wait.
  task write_pair(logic [11:0] first_addr, logic [31:0] first_data, logic [11:0] second_addr,
                  logic [31:0] second_data, int gap, output bit first_err, output bit second_err,
                  output longint first_edge, output longint second_edge);
    drive_edge();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = first_addr;
    pwdata = first_data;
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    check(pready, $sformatf("write to 0x%03h had a wait state", first_addr));
    first_err   = pslverr;
    first_edge  = cycle + 1;
    apb_fe_next = fe_next;
    apb_cycle   = cycle;

    if (gap > 0) begin
      drive_edge();
      psel = 1'b0;
      penable = 1'b0;
      repeat (gap - 1) drive_edge();
    end

    drive_edge();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = second_addr;
    pwdata = second_data;
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    check(pready, $sformatf("write to 0x%03h had a wait state", second_addr));
    second_err  = pslverr;
    second_edge = cycle + 1;
    drive_edge();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // The abort acts on the cycle after the CTRL write. A result is kept when
  // STATUS.RESULTS counts it by the second cycle after that one, and it is
  // counted from the cycle after its FIFO write. Every other job ends
  // ABORTED. Writes come in job order, so write k belongs to outstanding
  // job k after a watch_clear with no job outstanding.
  function void expect_from_writes(longint ctrl_cycle);
    longint acts = ctrl_cycle + 1;
    for (int i = 0; i < expect_q.size(); i++)
    expect_q[i] = i < watch_writes.size() && watch_writes[i] + 1 <= acts + 2 ?
        EXPECT_MODEL : EXPECT_ABORTED;
  endfunction

  function void meet_expect(string phase, int meets);
    check_eq({"abort requests seen for the abort ", phase}, meet_at.size() - meets, 1);
    if (meet_at.size() > meets) begin
      check(meet_ctrl[meets] >= 0, {"no CTRL write seen for the abort ", phase});
      expect_from_writes(meet_ctrl[meets]);
    end
  endfunction

  task unit_wait(string phase, int kind, int pass, int outputs_before);
    longint start = cycle;
    bit     ready;
    do begin
      @(negedge clk);
      case (kind)
        MEET_CAPTURE: ready = watch_cap_at >= 0 && cycle - watch_cap_at >= 5 * PASS_SETTLE;
        MEET_SCAN: ready = watch_scan_at >= 0 && cycle - watch_scan_at >= PASS_SETTLE;
        default:
        ready = `TB_DUT.fft_busy && watch_pass == pass && watch_outputs >= outputs_before &&
            cycle - watch_pass_at >= PASS_SETTLE;
      endcase
      if (cycle - start > 300_000) begin
        error_count++;
        $display("ERROR  cycle %0d  %s not reached within 300000 cycles", cycle, phase);
        finish_test();
      end
    end while (!ready);
  endtask

  // A reuse search, or a capture, with two jobs queued behind it, aborted
  // inside the named pass or unit, then a job to show a clean restart.
  task abort_unit(string phase, int kind, int pass, int bin_count, int outputs_before);
    longint took;
    int     meets = meet_at.size();
    bit     capture = kind == MEET_CAPTURE;

    watch_clear();
    push(sat_search(bin_count, 1, capture), EXPECT_ABORTED);
    push(quick_job(100, rng.range(1, 3), 1, 1'b0), EXPECT_ABORTED);
    push(quick_job(101, rng.range(1, 3), 1, 1'b1), EXPECT_ABORTED);
    unit_wait(phase, kind, pass, outputs_before);
    abort_run(phase, 3, capture ? 0 : 1, capture ? 0 : 1, 1'b0, took);
    meet_expect(phase, meets);
    if (meet_at.size() > meets) begin
      check(meet_mask[meets][kind], $sformatf(
            "abort %s met%s, not the %s", phase, meet_text[meets], meet_label(kind)));
      $display("UNITS  abort %-22s met%s", phase, meet_text[meets]);
    end
    drain(3, 1000);

    if (capture) begin
      sb_cap_valid = 1'b0;
      push(quick_job(102, 1, 1, 1'b0), EXPECT_MODEL);
      drain(1, 1000);
      check_eq("status of a reuse job after an aborted capture", sb_seen[$].info[1:0],
               GA_ST_NO_CAPTURE);
      push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
      drain(1, 200_000);
    end else begin
      push(sat_search(1, 1, 1'b0), EXPECT_MODEL);
      drain(1, 100_000);
    end
    scoreboard_empty({"after the abort ", phase});
  endtask

  // The abort request is swept across the write of an OK result, with two
  // jobs queued behind it. The cycle of that write decides each outcome.
  task abort_offer_sweep(longint latency);
    job_t job;
    longint push_edge, took;
    int meets, kept = 0, met = 0;

    for (int delta = -8; delta <= 4; delta++) begin
      string phase = $sformatf("offer %0d", delta);
      meets = meet_at.size();
      watch_clear();
      job = sat_search(1, 1, 1'b0);
      job_stage(job);
      push_staged(job, EXPECT_EITHER);
      push_edge = apb_cycle + 1;
      push(quick_job(110, 1, 1, 1'b0), EXPECT_EITHER);
      push(quick_job(111, 2, 1, 1'b0), EXPECT_EITHER);
      at_cycle(push_edge + latency + delta - 3);
      abort_run(phase, 3, 1'b1, 1, 1'b0, took);
      meet_expect(phase, meets);
      if (meet_at.size() > meets) begin
        if (meet_mask[meets][MEET_RESULT]) met++;
        $display("UNITS  abort %-22s met%s  first job %s  CTRL write %0d  request %0d", phase,
                 meet_text[meets], expect_q[0] == EXPECT_MODEL ? "kept" : "aborted",
                 meet_ctrl[meets], meet_at[meets]);
      end
      if (expect_q[0] == EXPECT_MODEL) kept++;
      drain(3, 1000);
      scoreboard_empty({"after the abort ", phase});
    end
    check(met > 0, "no abort request met an offered OK result");
    check(kept > 0 && kept < 13, $sformatf("offer sweep kept %0d of 13 results", kept));
  endtask

  // A job without a capture ends at once, so a CTRL write gap idle cycles
  // after its push meets it queued, taken, running or written.
  task abort_take_sweep();
    job_t job;
    logic [31:0] value;
    bit err_push, err_abort;
    longint push_edge, abort_edge, done_at;
    int meets;

    for (int gap = 0; gap <= 8; gap++) begin
      string phase = $sformatf("take gap %0d", gap);
      meets = meet_at.size();
      watch_clear();
      job = no_capture_job(120 + gap);
      job_stage(job);
      write_pair(GA_REG_JOB_PUSH, rng.next(), GA_REG_CTRL, 32'd1, gap, err_push, err_abort,
                 push_edge, abort_edge);
      check(!err_push, {phase, ": push refused"});
      check(!err_abort, {phase, ": CTRL write gave pslverr"});
      if (!err_push) begin
        job.fe_at_push = apb_fe_next;
        sb_jobs.push_back(job);
        expect_q.push_back(EXPECT_EITHER);
      end

      idle(GA_ABORT_BOUND + 8);
      done_at = irq_first(abort_edge, cycle - 1);
      check(done_at >= abort_edge && done_at - abort_edge <= GA_ABORT_BOUND, $sformatf(
            "%s: ABORT_DONE %0d cycles after the CTRL write", phase, done_at - abort_edge));
      reg_read(GA_REG_IRQ_STATUS, value);
      check(value[GA_IRQ_ABORT], {phase, ": ABORT_DONE clear"});
      reg_write(GA_REG_IRQ_STATUS, 32'h7);
      status_expect({"after the abort ", phase}, status_word(0, 1, 1, 0, 1));

      meet_expect(phase, meets);
      if (gap == 8 && watch_writes.size() > 0)
        $display(
            "UNITS  NO_CAPTURE result written %0d cycles after the push edge",
            watch_writes[0] - push_edge
        );
      if (meet_at.size() > meets)
        $display(
            "UNITS  abort %-22s met%s  job %s  CTRL write %0d  request %0d",
            phase,
            meet_text[meets],
            expect_q[0] == EXPECT_MODEL ? "kept" : "aborted",
            meet_ctrl[meets],
            meet_at[meets]
        );
      drain(1, 1000);
      scoreboard_empty({"after the abort ", phase});
    end
  endtask

  task test_abort_units();
    job_t job;
    longint push_edge, latency;
    int kinds[$];

    setup(2.5e5, 3_000_000, FE_NOMINAL);
    watch_start();
    reg_write(GA_REG_IRQ_ENABLE, IRQ_ABORT_BIT);
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    drain(1, 200_000);

    // every pass type, the capture and the scan
    abort_unit("capture", MEET_CAPTURE, 0, 1, 0);
    abort_unit("code load", MEET_CODE_LOAD, PASS_CODE_LOAD, 1, 0);
    abort_unit("code stage 1", MEET_CODE_STAGE, PASS_CODE_LOAD + 1, 1, 0);
    abort_unit("code stage 6", MEET_CODE_STAGE, PASS_CODE_LOAD + 6, 1, 0);
    abort_unit("code stage 11", MEET_CODE_STAGE, PASS_CODE_LOAD + 11, 1, 0);
    abort_unit("P0", MEET_P0, 0, 1, 0);
    abort_unit("P1", MEET_FORWARD, 1, 1, 0);
    abort_unit("P5", MEET_FORWARD, 5, 1, 0);
    abort_unit("P9", MEET_FORWARD, 9, 1, 0);
    abort_unit("P10", MEET_PRODUCT, PASS_PRODUCT, 1, 0);
    abort_unit("P11", MEET_INVERSE, 11, 1, 0);
    abort_unit("P15", MEET_INVERSE, 15, 1, 0);
    abort_unit("P19", MEET_INVERSE, 19, 1, 0);
    abort_unit("P20", MEET_OUTPUT, PASS_OUTPUT, 1, 0);
    abort_unit("peak scan", MEET_SCAN, 0, 2, 0);
    abort_unit("second bin P0", MEET_P0, 0, 2, 1);
    abort_unit("second bin P20", MEET_OUTPUT, PASS_OUTPUT, 3, 1);

    // offer of a result and the take of a job
    watch_clear();
    job = sat_search(1, 1, 1'b0);
    job_stage(job);
    push_staged(job, EXPECT_MODEL);
    push_edge = apb_cycle + 1;
    drain(1, 100_000);
    check_eq("result writes of one job", watch_writes.size(), 1);
    latency = watch_writes[0] - push_edge;
    $display("UNITS  result written %0d cycles after the push edge", latency);
    abort_offer_sweep(latency);
    abort_take_sweep();

    kinds = '{
        MEET_CAPTURE,
        MEET_CODE_LOAD,
        MEET_CODE_STAGE,
        MEET_P0,
        MEET_FORWARD,
        MEET_PRODUCT,
        MEET_INVERSE,
        MEET_OUTPUT,
        MEET_SCAN,
        MEET_RESULT,
        MEET_TAKE,
        MEET_WOULD_TAKE
    };
    foreach (kinds[i]) begin
      $display("UNITS  %-24s met by %0d abort requests", meet_label(kinds[i]),
               meet_total[kinds[i]]);
      check(meet_total[kinds[i]] > 0, {"no abort request met the ", meet_label(kinds[i])});
    end
    scoreboard_empty("at the end");
    status_expect("at the end", status_word(0, 1, 1, 0, 0));
  endtask

  // ---------------------------------------------------------------------------
  // top_abort_take
  // ---------------------------------------------------------------------------
  // Stages and pushes a job, then starts a second access gap cycles after
  // the push, with psel held when gap is 0. The second access ends in cycle
  // push_edge + gap + 1 and a write lands on the edge after it.
  task push_then(job_t job, bit write, logic [11:0] addr, logic [31:0] data, int gap,
                 output logic [31:0] rdata, output bit err, output longint push_edge);
    job_stage(job);
    drive_edge();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = GA_REG_JOB_PUSH;
    pwdata  = rng.next();
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    check(pready && !pslverr, $sformatf("push of PRN %0d waited or was refused", job.prn));
    push_edge         = cycle + 1;
    job.fe_at_push    = fe_next;
    job.cycle_at_push = cycle;
    sb_jobs.push_back(job);

    drive_edge();
    psel    = 1'b0;
    penable = 1'b0;
    repeat (gap) drive_edge();
    psel   = 1'b1;
    pwrite = write;
    paddr  = addr;
    pwdata = write ? data : rng.next();
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    check(pready, $sformatf("access to 0x%03h after a push had a wait state", addr));
    rdata     = prdata;
    err       = pslverr;
    apb_cycle = cycle;
    drive_edge();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // The cycle on which the engine takes a job is found from STATUS.QUEUED,
  // then a CTRL abort is written one cycle before it, on it and later. The
  // job must end ABORTED in the first two cases. Later aborts may find its
  // result being written, and once one keeps the result every later one must.
  task test_abort_take();
    logic [31:0] status, value;
    bit     err;
    longint push_edge;
    int     take_gap = -1;
    int     polls;
    bit     kept_seen = 1'b0;

    setup(2.5e5, 400_000, FE_NOMINAL);

    // No capture is held, so a job that is not aborted ends NO_CAPTURE
    for (int gap = 0; gap <= 8 && take_gap < 0; gap++) begin
      push_then(quick_job(160 + gap, 1, 1, 1'b0), 1'b0, GA_REG_STATUS, 32'd0, gap, status, err,
                push_edge);
      expect_q.push_back(EXPECT_MODEL);
      check(!err, "STATUS read after a push gave pslverr");
      if (status[11:8] == 4'd0) take_gap = gap;
      drain(1, 2000);
    end
    check(take_gap > 0, $sformatf("take gap %0d leaves no cycle before the take", take_gap));
    if (take_gap <= 0) finish_test();
    $display("ABORT  job taken in cycle push + %0d", take_gap);

    for (int gap = take_gap - 2; gap <= take_gap + 6; gap++) begin
      if (gap < 0) continue;
      push_then(quick_job(180 + gap, 1, 1, 1'b0), 1'b1, GA_REG_CTRL, 32'd1, gap, value, err,
                push_edge);
      check(!err, "CTRL write after a push gave pslverr");
      expect_q.push_back(gap + 1 <= take_gap ? EXPECT_ABORTED : EXPECT_EITHER);

      polls = 0;
      do begin
        reg_read(GA_REG_STATUS, status);
        polls++;
      end while (status[1] && polls < GA_ABORT_BOUND);
      check(!status[1], $sformatf("abort %0d cycles after the push never ended", gap + 1));

      reg_read(GA_REG_RES_INFO, value);
      $display("ABORT  in cycle push + %0d  result status %0d", gap + 1, value[1:0]);
      if (value[1:0] != GA_ST_ABORTED) kept_seen = 1'b1;
      else
        check(!kept_seen, $sformatf(
              "abort in cycle push + %0d aborted a job whose result an earlier abort kept", gap + 1
              ));
      drain(1, 2000);
      reg_write(GA_REG_IRQ_STATUS, 32'h7);
    end
    check(kept_seen, "no abort late enough to keep the result");
    scoreboard_empty("at the end");
  endtask

  // ---------------------------------------------------------------------------
  // top_queue
  // ---------------------------------------------------------------------------
  task results_reach(int count, longint limit);
    logic   [31:0] status;
    longint        start = cycle;
    do begin
      reg_read(GA_REG_STATUS, status);
      if (status[16:12] < count) idle(rng.range(0, 63));
    end while (status[16:12] < count && cycle - start < limit);
    check_eq($sformatf("STATUS.RESULTS within %0d cycles", limit), status[16:12], count);
  endtask

  // Pops results unread, then drops them from the scoreboard.
  task pop_unread(int count);
    for (int i = 0; i < count; i++) begin
      result_pop();
      void'(sb_jobs.pop_front());
      void'(expect_q.pop_front());
      sb_results++;
    end
  endtask

  function job_t no_capture_job(int prn);
    return quick_job(prn, rng.range(1, GA_BIN_MAX), rng.range(2, GA_CAP_MS_MAX), 1'b0);
  endfunction

  // A search job ends at a known edge with a job queued behind it. A push, a
  // pop or a RES_INFO read is placed delta cycles from its result write,
  // with unread results in the FIFO (empty_fifo clear) or none.
  task result_write_meet(string kind, int delta, bit empty_fifo, longint latency);
    job_t job, late;
    res_t        res;
    logic [31:0] value;
    bit          err;
    longint push_edge, target, read_at, pop_at;
    bit pop_err;
    int unread = empty_fifo ? 0 : 2;
    string what = $sformatf(
        "%s %0d cycles from a result write%s", kind, delta, empty_fifo ? " into an empty FIFO" : ""
    );

    for (int i = 0; i < unread; i++) push(no_capture_job(180 + i), EXPECT_MODEL);
    results_reach(unread, 1000);
    watch_clear();
    job = sat_search(1, 1, 1'b0);
    job_stage(job);
    push_staged(job, EXPECT_MODEL);
    push_edge = apb_cycle + 1;
    push(no_capture_job(190), EXPECT_MODEL);
    late = no_capture_job(191);
    job_stage(late);
    target = push_edge + latency + delta;

    case (kind)
      "push": begin
        write_at(target, GA_REG_JOB_PUSH, rng.next(), err);
        check(!err, {what, " refused"});
        if (!err) begin
          late.fe_at_push = apb_fe_next;
          sb_jobs.push_back(late);
          expect_q.push_back(EXPECT_MODEL);
        end
      end
      "pop": begin
        write_at(target, GA_REG_RES_POP, rng.next(), err);
        pop_at  = apb_cycle;
        pop_err = err;
        if (!empty_fifo) check(!err, {what, " gave pslverr"});
        if (!err) begin
          void'(sb_jobs.pop_front());
          void'(expect_q.pop_front());
          sb_results++;
        end
      end
      default: begin
        at_cycle(target - 3);
        reg_read(GA_REG_RES_INFO, value);
        res_wait_note();
        $display("MEET   %s  %0d wait states  RES_INFO 0x%08h", what, apb_waits, value);
        read_at = apb_cycle;
        if (!empty_fifo)
          check_eq({what, " RES_INFO"}, value, {16'd0, 8'(sb_jobs[0].prn), 8'(GA_ST_NO_CAPTURE)});
        else begin
          do reg_read(GA_REG_RES_INFO, res.info); while (res.info == 0 && cycle - target < 1000);
          check(value == 0 || value == res.info, $sformatf(
                "%s RES_INFO 0x%08h, neither empty nor the head 0x%08h", what, value, res.info));
          check(watch_writes.size() > 0, {what, ": no result write seen"});
          if (watch_writes.size() > 0)
            check_eq($sformatf(
                     "%s RES_INFO completed on cycle %0d, result written on cycle %0d",
                     what,
                     read_at,
                     watch_writes[0]
                     ), value, watch_writes[0] < read_at ? res.info : 0);
        end
      end
    endcase
    drain(sb_jobs.size(), 100_000);
    scoreboard_empty({"after a ", what});
    status_expect({"after a ", what}, status_word(0, 1, 1, 0, 0));

    // A pop on an empty FIFO is refused up to the cycle of the result write.
    if (kind == "pop" && empty_fifo) begin
      $display("MEET   %s  pop on cycle %0d  %s", what, pop_at, pop_err ? "refused" : "accepted");
      check(watch_writes.size() > 0, {what, ": no result write seen"});
      if (watch_writes.size() > 0)
        check_eq($sformatf(
                 "%s: pslverr of a pop on cycle %0d, result written on cycle %0d",
                 what,
                 pop_at,
                 watch_writes[0]
                 ), pop_err, watch_writes[0] >= pop_at);
    end
  endtask

  // Eight jobs without a capture queued behind a search end on consecutive
  // takes, so the result RAM sees a train of writes and takes. RES_INFO
  // reads start delta cycles from the first result write. A read returns the
  // FIFO as it stood at the start of the cycle in which it completes, so zero
  // up to the cycle of the first write and the search result after it.
  task result_train_read(int delta, longint latency);
    job_t          job;
    logic   [31:0] value;
    logic   [31:0] values                 [$];
    longint        read_cycles            [$];
    longint        push_edge;
    int            first = sb_seen.size();
    string         what;

    what = $sformatf("read %0d cycles from a train of result writes", delta);
    watch_clear();
    job = sat_search(1, 1, 1'b0);
    job_stage(job);
    push_staged(job, EXPECT_MODEL);
    push_edge = apb_cycle + 1;
    for (int i = 0; i < GA_QUEUE_DEPTH; i++) push(no_capture_job(230 + i), EXPECT_MODEL);
    at_cycle(push_edge + latency + delta - 3);
    for (int i = 0; i < 7; i++) begin
      reg_read(GA_REG_RES_INFO, value);
      res_wait_note();
      if (i == 0) $display("MEET   %s  %0d wait states  RES_INFO 0x%08h", what, apb_waits, value);
      values.push_back(value);
      read_cycles.push_back(apb_cycle);
    end
    drain(sb_jobs.size(), 100_000);
    scoreboard_empty({"after a ", what});

    check(watch_writes.size() == GA_QUEUE_DEPTH + 1, $sformatf(
          "%s: %0d result writes seen", what, watch_writes.size()));
    if (watch_writes.size() > 0)
      foreach (values[i])
        check_eq($sformatf(
                 "%s: RES_INFO completed on cycle %0d, first write on cycle %0d",
                 what,
                 read_cycles[i],
                 watch_writes[0]
                 ), values[i], watch_writes[0] < read_cycles[i] ? sb_seen[first].info : 0);
  endtask

  // A push lands delta cycles from the take that frees a slot of a full
  // queue, with a search running ahead of eight jobs without a capture. The
  // queue is counted at the start of the push cycle, so a push on the cycle
  // of the take is refused and one on any later cycle accepted.
  task full_queue_take(int delta, ref longint latency);
    job_t job, late;
    logic [31:0] value;
    bit err;
    longint push_edge, push_cycle, take;
    string what = $sformatf("push %0d cycles from the take out of a full queue", delta);

    watch_clear();
    job = sat_search(1, 1, 1'b0);
    job_stage(job);
    push_staged(job, EXPECT_MODEL);
    push_edge = apb_cycle + 1;
    for (int i = 0; i < GA_QUEUE_DEPTH; i++) push(no_capture_job(240 + i), EXPECT_MODEL);
    late = no_capture_job(250);
    job_stage(late);
    if (latency < 0) begin
      drain(GA_QUEUE_DEPTH + 1, 100_000);
      latency = watch_takes[1] - push_edge;
      $display("QUEUE  first take out of the full queue %0d cycles after the push edge", latency);
      return;
    end
    write_at(push_edge + latency + delta + 1, GA_REG_JOB_PUSH, rng.next(), err);
    push_cycle = apb_cycle;
    if (!err) begin
      late.fe_at_push = apb_fe_next;
      sb_jobs.push_back(late);
      expect_q.push_back(EXPECT_MODEL);
    end
    drain(sb_jobs.size(), 100_000);
    take = watch_takes.size() > 1 ? watch_takes[1] : -1;
    $display("QUEUE  %s  push on cycle %0d  take on cycle %0d  %s", what, push_cycle, take,
             err ? "refused" : "accepted");
    check(take >= 0, {what, ": no take out of the full queue seen"});
    check_eq($sformatf(
             "%s: pslverr of a push on cycle %0d with the take on cycle %0d", what, push_cycle, take
             ), err, push_cycle <= take);
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq({what, ": JOB_ERR"}, value[GA_IRQ_JOB_ERR], err);
    reg_write(GA_REG_IRQ_STATUS, IRQ_JOB_ERR_BIT);
    scoreboard_empty({"after a ", what});
    status_expect({"after a ", what}, status_word(0, 1, 1, 0, 0));
  endtask

  task test_queue();
    job_t job;
    logic [31:0] value, head;
    bit     err;
    int     prn = 120;
    longint latency;

    setup(2.5e5, 4_500_000, FE_NOMINAL);
    watch_start();
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    drain(1, 200_000);

    // eight queued behind a capture that waits for samples
    fe_mode = FE_OFF;
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    idle(50);
    status_expect("with a capture waiting", status_word(1, 0, 0, 0, 0));
    for (int i = 0; i < GA_QUEUE_DEPTH; i++) begin
      job = i < 2 ? sat_search(1, 1, 1'b0) : no_capture_job(prn + i);
      push(job, EXPECT_MODEL);
    end
    prn += GA_QUEUE_DEPTH;
    status_expect("with a full queue", status_word(1, 0, 0, 8, 0));
    job_stage(sat_search(1, 1, 1'b0));
    push_refused("with eight queued and one running");

    // results left unread use up the credit
    fe_mode = FE_NOMINAL;
    results_reach(9, 300_000);
    status_expect("with nine results", status_word(0, 1, 1, 0, 9));
    fe_mode = FE_OFF;
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    for (int i = 0; i < 6; i++) begin
      job = i == 0 ? sat_search(1, 1, 1'b0) : no_capture_job(prn + i);
      push(job, EXPECT_MODEL);
    end
    prn += 6;
    status_expect("with the credit used up", status_word(1, 0, 0, 6, 9));
    job = no_capture_job(prn++);
    job_stage(job);
    push_refused("with nine results, one running and six queued");
    drain(1, 1000);
    push_staged(job, EXPECT_MODEL);
    push_refused("with eight results, one running and seven queued");
    drain(1, 1000);
    push_staged(job, EXPECT_MODEL);
    drain(1, 1000);
    status_expect("with a full queue and free credit", status_word(1, 0, 0, 8, 6));
    push_refused("with a full queue and free credit");

    // drained while results arrive
    fe_mode = FE_NOMINAL;
    drain(15, 300_000);
    scoreboard_empty("after the credit steps");
    status_expect("after the credit steps", status_word(0, 1, 1, 0, 0));

    // back-to-back pushes of one staged job, then credit refusal
    job = no_capture_job(prn++);
    job_stage(job);
    for (int i = 0; i < GA_CREDIT; i++) push_staged(job, EXPECT_MODEL);
    idle(20);
    status_expect("after sixteen back-to-back pushes", status_word(0, 1, 1, 0, 16));
    push_refused("with sixteen results");

    // back-to-back pops, then the head must be the next job in order
    pop_unread(5);
    status_expect("after five back-to-back pops", status_word(0, 1, 1, 0, 11));
    drain(11, 1000);

    // pushes and pops alternating with a label per job
    for (int i = 0; i < 40; i++) begin
      reg_write(GA_REG_JOB_CODE, {16'd0, 8'd0, 8'(prn)});
      job.prn = prn++;
      job.g2  = 0;
      push_staged(job, EXPECT_MODEL);
      if (i % 3 != 0) begin
        reg_read(GA_REG_RES_INFO, head);
        check_eq("RES_INFO of the head between pushes", head, {
                 16'd0, 8'(sb_jobs[0].prn), 8'(GA_ST_NO_CAPTURE)});
        pop_unread(1);
      end
    end
    drain(sb_jobs.size(), 1000);

    // reads of the head while search results are written behind it
    push(sat_search(1, 1, 1'b0), EXPECT_MODEL);
    push(sat_search(2, 1, 1'b0), EXPECT_MODEL);
    for (int i = 0; i < 4; i++) push(no_capture_job(prn++), EXPECT_MODEL);
    drain(6, 100_000);

    // a push, a pop or a read meeting a result write
    job_latency(sat_search(1, 1, 1'b0), latency);
    for (int delta = -3; delta <= 5; delta++) begin
      result_write_meet("push", delta, 1'b0, latency);
      result_write_meet("push", delta, 1'b1, latency);
      result_write_meet("pop", delta, 1'b0, latency);
      result_write_meet("pop", delta, 1'b1, latency);
      result_write_meet("read", delta, 1'b0, latency);
      result_write_meet("read", delta, 1'b1, latency);
    end

    for (int delta = -2; delta <= 16; delta++) result_train_read(delta, latency);

    // a push against the take out of a full queue
    latency = -1;
    full_queue_take(0, latency);
    for (int delta = -3; delta <= 3; delta++) full_queue_take(delta, latency);

    // RESULT cleared around the cycle of the result write
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);
    for (int delta = -2; delta <= 2; delta++) begin
      longint push_edge;
      job = sat_search(1, 1, 1'b0);
      job_stage(job);
      push_staged(job, EXPECT_MODEL);
      push_edge = apb_cycle + 1;
      write_at(push_edge + latency + delta, GA_REG_IRQ_STATUS, IRQ_RESULT_BIT, err);
      idle(20);
      reg_read(GA_REG_IRQ_STATUS, value);
      check_eq($sformatf("RESULT after a clear %0d cycles from the result write", delta),
               value[GA_IRQ_RESULT], delta <= 0);
      @(negedge clk);
      check_eq($sformatf("irq after a RESULT clear %0d cycles from the result write", delta), irq,
               delta <= 0);
      drain(1, 1000);
      reg_write(GA_REG_IRQ_STATUS, IRQ_RESULT_BIT);
    end
    reg_write(GA_REG_IRQ_ENABLE, 32'd0);

    scoreboard_empty("at the end");
    status_expect("at the end", status_word(0, 1, 1, 0, 0));
    apb_write(GA_REG_RES_POP, 32'd0, err);
    check(err, "RES_POP on an empty FIFO gave no pslverr");
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS JOB_ERR at the end", value[GA_IRQ_JOB_ERR], 0);
    $display("MEET   result read wait states: max %0d  histogram %0d %0d %0d %0d %0d",
             res_wait_max, res_wait_count[0], res_wait_count[1], res_wait_count[2],
             res_wait_count[3], res_wait_count[4]);
  endtask

  // ---------------------------------------------------------------------------
  // top_apb_random
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer BIT_CLEAR     = 0;
  localparam integer BIT_SET       = 1;
  localparam integer BIT_UNKNOWN   = 2;
  localparam integer RANDOM_CYCLES = 600_000;
  // verilog_format: on

  // verilog_format: off
  logic [31:0] shadow         [logic [11:0]];
  logic [31:0] shadow_mask    [logic [11:0]];
  logic [31:0] head_probe     [logic [11:0]];
  logic [11:0] rw_addrs       [$];
  int          epoch_q        [$];
  bit          window_accepts [$];
  int          op_count       [string];
  int          seen_status    [4];

  int          accepted           = 0;
  int          popped             = 0;
  int          aborts             = 0;
  int          results_floor      = 0;
  int          queued_last        = 0;
  bit          abort_active       = 1'b0;
  bit          cleared_in_abort   = 1'b0;
  bit          job_err_bit        = 1'b0;
  int          abort_bit          = BIT_CLEAR;
  longint      abort_edge         = 0;
  int          written_pre_clear  = 0;
  int          written_post_clear = 0;
  int          credit_refusals    = 0;
  int          queue_unsure       = 0;
  int          window_pushes      = 0;
  int          result_bit_checks  = 0;
  // verilog_format: on

  function void trace(string what);
    if ($test$plusargs("trace")) $display("TRACE  cycle %0d  %s", cycle, what);
  endfunction

  function void op_note(string name);
    if (op_count.exists(name)) op_count[name]++;
    else op_count[name] = 1;
  endfunction

  function void shadow_set(logic [11:0] addr, logic [31:0] mask, logic [31:0] value);
    shadow_mask[addr] = mask;
    shadow[addr] = value & mask;
    rw_addrs.push_back(addr);
  endfunction

  // Reads STATUS, checks it against the counts and returns the results written.
  task status_sample(output int written);
    logic [31:0] status;
    int queued, results, busy;
    reg_read(GA_REG_STATUS, status);
    queued  = status[11:8];
    results = status[16:12];
    busy    = status[0];
    check_eq("STATUS reserved bits", status & ~32'h0001_FF7F, 0);
    check_eq("STATUS capture fields", status[6:2], {4'd1, 1'b1});
    check(queued <= GA_QUEUE_DEPTH && results <= GA_RESULT_DEPTH, $sformatf(
          "STATUS 0x%08h counts out of range", status));
    check_eq($sformatf("STATUS 0x%08h QUEUED + BUSY + RESULTS against jobs outstanding", status),
             queued + busy + results, accepted - popped);
    check(results >= results_floor, $sformatf(
          "STATUS.RESULTS %0d below the %0d results seen before", results, results_floor));
    trace($sformatf(
          "STATUS 0x%05h at %0d  abort_active %0d  bit %0d",
          status,
          apb_cycle,
          abort_active,
          abort_bit
          ));
    results_floor = results;
    queued_last = queued;
    written = popped + results;

    if (status[1]) begin
      check(abort_active, $sformatf(
            "ABORT_BUSY high with no abort requested (STATUS 0x%08h)", status));
      check(cycle - abort_edge <= GA_ABORT_BOUND + 4, $sformatf(
            "ABORT_BUSY high %0d cycles after the CTRL write", cycle - abort_edge));
      foreach (window_accepts[i])
      check(!window_accepts[i], "push accepted while ABORT_BUSY was high before and after it");
      window_accepts.delete();
    end else if (abort_active) begin
      abort_active = 1'b0;
      window_accepts.delete();
      if (!cleared_in_abort) abort_bit = BIT_SET;
    end
  endtask

  function job_t staged_job();
    logic [31:0] code = shadow[GA_REG_JOB_CODE];
    logic [31:0] search = shadow[GA_REG_JOB_SEARCH];
    job_t job = job_new(
        code[7:0], shadow[GA_REG_JOB_DOPP], search[5:0], search[11:8], search[23:16], search[24]
    );
    job.g2 = code[25:16];
    return job;
  endfunction

  task shadow_write(logic [11:0] addr, logic [31:0] value);
    reg_write(addr, value);
    shadow[addr] = value & shadow_mask[addr];
  endtask

  task rnd_push();
    logic [31:0] search;
    int          kind = rng.range(0, 99);
    int bin_total, len, written, pending_long = 0;
    bit err, must_refuse = 1'b0, must_accept = 1'b0, in_window;
    job_t job;

    foreach (sb_jobs[i]) if (sb_jobs[i].len == 1) pending_long++;
    if (kind < 20) begin
      op_note("push out of range");
      bin_total = rng.range(0, 1) ? 0 : rng.range(GA_BIN_MAX + 1, 63);
      len = rng.range(1, GA_CAP_MS_MAX);
      if (rng.range(0, 1)) begin
        bin_total = rng.range(1, GA_BIN_MAX);
        len = rng.range(0, 1) ? 0 : rng.range(GA_CAP_MS_MAX + 1, 15);
      end
      must_refuse = 1'b1;
    end else if (kind < 50 && pending_long == 0) begin
      op_note("push search");
      bin_total = rng.range(1, 2);
      len = 1;
    end else begin
      op_note("push without capture");
      bin_total = rng.range(1, GA_BIN_MAX);
      len = rng.range(2, GA_CAP_MS_MAX);
    end
    if (rng.range(0, 3) == 0)
      shadow_write(GA_REG_JOB_CODE, rng.range(0, 1) ? rng.next() : {6'd0, 10'(ga_mdl_g2_for_prn(
                   rng.range(1, 32))), 8'd0, 8'(rng.range(1, 255))});
    if (rng.range(0, 3) == 0) shadow_write(GA_REG_JOB_DOPP, rng.next());
    search = rng.next() & ~32'h010F_003F;
    search[11:8] = 4'(len);
    search[5:0] = 6'(bin_total);
    shadow_write(GA_REG_JOB_SEARCH, search);
    job = staged_job();

    in_window = abort_active;
    if (!must_refuse && accepted - popped >= GA_CREDIT) begin
      must_refuse = 1'b1;
      credit_refusals++;
    end else if (!must_refuse && !in_window) begin
      if (accepted - popped < GA_QUEUE_DEPTH) must_accept = 1'b1;
      else begin
        status_sample(written);
        in_window   = abort_active;
        must_accept = !in_window && queued_last < GA_QUEUE_DEPTH;
        if (!in_window && !must_accept) queue_unsure++;
      end
    end
    if (in_window) window_pushes++;

    apb_write(GA_REG_JOB_PUSH, rng.next(), err);
    if (must_refuse)
      check(err, $sformatf(
            "push of BINS %0d LEN %0d with %0d outstanding accepted",
            job.bin_count,
            job.len,
            accepted - popped
            ));
    if (must_accept)
      check(!err, $sformatf(
            "push of BINS %0d LEN %0d with %0d outstanding refused",
            job.bin_count,
            job.len,
            accepted - popped
            ));
    if (in_window) window_accepts.push_back(!err);
    if (err) job_err_bit = 1'b1;
    else begin
      job.fe_at_push = apb_fe_next;
      job.cycle_at_push = apb_cycle;
      sb_jobs.push_back(job);
      expect_q.push_back(EXPECT_MODEL);
      epoch_q.push_back(aborts);
      accepted++;
    end
  endtask

  task rnd_head_pop();
    res_t        res;
    logic [31:0] probe;
    logic [11:0] addr;
    int          epoch;
    result_read(res);
    res_wait_note();
    if (head_probe.first(addr))
      do begin
        case (addr)
          GA_REG_RES_INFO:   probe = res.info;
          GA_REG_RES_PHASE:  probe = res.phase;
          GA_REG_RES_PEAK1:  probe = res.peak1;
          GA_REG_RES_PEAK2:  probe = res.peak2;
          GA_REG_RES_TAG_LO: probe = res.tag_lo;
          default:           probe = res.tag_hi;
        endcase
        check_eq($sformatf("earlier read of 0x%03h against the head", addr), head_probe[addr],
                 probe);
      end while (head_probe.next(
          addr
      ));
    head_probe.delete();

    epoch = epoch_q.pop_front();
    if (expect_q.size() > 0 && expect_q[0] != EXPECT_MODEL && res.info[1:0] == GA_ST_ABORTED)
      for (int i = 1; i < expect_q.size(); i++)
        if (epoch_q[i-1] == epoch) expect_q[i] = EXPECT_ABORTED;
    seen_status[res.info[1:0]]++;
    outcome_check(res);
    result_pop();
    popped++;
    results_floor--;
  endtask

  task rnd_irq_read();
    logic [31:0] value;
    int written_before, written_after, abort_expected;
    bit err;
    status_sample(written_before);
    abort_expected = abort_bit;
    apb_read(GA_REG_IRQ_STATUS, value, err);
    check(!err, "IRQ_STATUS read gave pslverr");
    trace($sformatf("IRQ_STATUS 0x%0h at %0d", value, apb_cycle));
    check_eq("irq against IRQ_STATUS and the enables", irq_log[apb_cycle%LOG_SIZE],
             (value & shadow[GA_REG_IRQ_ENABLE]) != 0);
    status_sample(written_after);
    check_eq("IRQ_STATUS reserved bits", value & ~32'h7, 0);
    check_eq("IRQ_STATUS.JOB_ERR", value[GA_IRQ_JOB_ERR], job_err_bit);
    if (abort_expected != BIT_UNKNOWN)
      check_eq("IRQ_STATUS.ABORT_DONE", value[GA_IRQ_ABORT], abort_expected);
    if (written_before > written_post_clear) begin
      check(value[GA_IRQ_RESULT], "IRQ_STATUS.RESULT clear after a result was written");
      result_bit_checks++;
    end
    if (written_after == written_pre_clear) begin
      check(!value[GA_IRQ_RESULT], "IRQ_STATUS.RESULT set with no result written since its clear");
      result_bit_checks++;
    end
  endtask

  task rnd_irq_clear();
    logic [31:0] bits = rng.range(1, 7);
    int written_before, written_after;
    status_sample(written_before);
    reg_write(GA_REG_IRQ_STATUS, bits | (rng.next() & 32'hFFFF_FFF8));
    trace($sformatf("IRQ_STATUS clear 0x%0h at edge %0d", bits, apb_cycle + 1));

    // the abort state of the read before the clear decides ABORT_DONE
    if (bits[GA_IRQ_JOB_ERR]) job_err_bit = 1'b0;
    if (bits[GA_IRQ_ABORT]) begin
      if (abort_active) begin
        abort_bit = BIT_UNKNOWN;
        cleared_in_abort = 1'b1;
      end else abort_bit = BIT_CLEAR;
    end
    status_sample(written_after);
    if (bits[GA_IRQ_RESULT]) begin
      written_pre_clear  = written_before;
      written_post_clear = written_after;
    end
  endtask

  task rnd_abort();
    bit err;
    foreach (expect_q[i]) if (expect_q[i] == EXPECT_MODEL) expect_q[i] = EXPECT_EITHER;
    apb_write(GA_REG_CTRL, 32'd1 | (rng.next() & 32'hFFFF_FFFE), err);
    check(!err, "CTRL write gave pslverr");
    aborts++;
    trace($sformatf("abort written at edge %0d", apb_cycle + 1));
    abort_active = 1'b1;
    abort_edge = apb_cycle + 1;
    cleared_in_abort = 1'b0;
    if (abort_bit != BIT_SET) abort_bit = BIT_UNKNOWN;
    window_accepts.delete();
  endtask

  function logic [11:0] unmapped_addr();
    logic [11:0] addr;
    if (rng.range(0, 1)) begin
      addr = reg_map[rng.range(0, reg_map.size()-1)].addr;
      return addr + 12'(rng.range(1, 3));
    end
    do addr = 12'(rng.next()); while (is_mapped(addr));
    return addr;
  endfunction

  task test_apb_random();
    logic [31:0] value;
    logic [11:0] addr;
    bit err, fill = 1'b1;
    int written, pick, start_cycle;
    string name;

    setup(2.5e5, 1_500_000, FE_NOMINAL);
    reg_map_build();
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    epoch_q.push_back(0);
    accepted = 1;
    drain(1, 200_000);
    void'(epoch_q.pop_front());
    popped = 1;
    written_pre_clear = 1;
    written_post_clear = 1;
    reg_write(GA_REG_IRQ_STATUS, 32'h7);

    shadow_set(GA_REG_IRQ_ENABLE, 32'h0000_0007, 32'h0);
    shadow_set(GA_REG_FE_IF, 32'hFFFF_FFFF, fe_if_reg);
    shadow_set(GA_REG_FE_OFFSET, 32'hFFFF_FFFF, fe_offset_reg);
    shadow_set(GA_REG_FE_DEC, 32'hFFFF_FFFF, fe_dec_reg);
    shadow_set(GA_REG_FE_QUANT, 32'h0000_03FF, fe_quant_reg);
    shadow_set(GA_REG_JOB_CODE, 32'h03FF_00FF, 32'h0);
    shadow_set(GA_REG_JOB_DOPP, 32'hFFFF_FFFF, 32'h0);
    shadow_set(GA_REG_JOB_SEARCH, 32'h01FF_0F3F, 32'h0);
    foreach (rw_addrs[i]) reg_write(rw_addrs[i], shadow[rw_addrs[i]]);

    start_cycle = cycle;
    while (cycle - start_cycle < RANDOM_CYCLES) begin
      if (rng.range(0, 49) == 0) fill = !fill;
      pick = rng.range(0, 999);
      if (pick < 220) rnd_push();
      else if (pick < 330) begin
        if (results_floor > 0 && (!fill || rng.range(0, 3) == 0)) begin
          op_note("head read and pop");
          rnd_head_pop();
        end else begin
          op_note("STATUS read");
          status_sample(written);
        end
      end else if (pick < 400) begin
        op_note("STATUS read");
        status_sample(written);
      end else if (pick < 460) begin
        op_note("IRQ_STATUS read");
        rnd_irq_read();
      end else if (pick < 510) begin
        op_note("IRQ_STATUS clear");
        rnd_irq_clear();
      end else if (pick < 590) begin
        op_note("read-write register write");
        addr = rw_addrs[rng.range(0, rw_addrs.size()-1)];
        shadow_write(addr, rng.next());
      end else if (pick < 670) begin
        op_note("read-write register read");
        addr = rw_addrs[rng.range(0, rw_addrs.size()-1)];
        reg_read(addr, value);
        check_eq($sformatf("read of 0x%03h against its last write", addr), value, shadow[addr]);
      end else if (pick < 710) begin
        op_note("read-only register write");
        do pick = rng.range(0, reg_map.size() - 1); while (reg_map[pick].writable);
        apb_write(reg_map[pick].addr, rng.next(), err);
        check(err, $sformatf("write of read-only %s gave no pslverr", reg_map[pick].name));
      end else if (pick < 770) begin
        op_note("unmapped access");
        addr = unmapped_addr();
        if (rng.range(0, 1)) begin
          apb_write(addr, rng.next(), err);
          check(err, $sformatf("write of unmapped 0x%03h gave no pslverr", addr));
        end else begin
          apb_read(addr, value, err);
          check(err, $sformatf("read of unmapped 0x%03h gave no pslverr", addr));
          check_eq($sformatf("read of unmapped 0x%03h", addr), value, 0);
        end
      end else if (pick < 800) begin
        op_note("ID and write-only reads");
        case (rng.range(
            0, 3
        ))
          0: begin
            reg_read(GA_REG_ID, value);
            check_eq("ID", value, GA_ID_VALUE);
          end
          1: begin
            reg_read(GA_REG_CTRL, value);
            check_eq("read of CTRL", value, 0);
          end
          2: begin
            reg_read(GA_REG_JOB_PUSH, value);
            check_eq("read of JOB_PUSH", value, 0);
          end
          default: begin
            reg_read(GA_REG_RES_POP, value);
            check_eq("read of RES_POP", value, 0);
          end
        endcase
      end else if (pick < 850) begin
        op_note("result register read");
        addr = GA_REG_RES_INFO + 12'(4 * rng.range(0, 5));
        reg_read(addr, value);
        res_wait_note();
        if (accepted == popped) check_eq($sformatf("read of 0x%03h with no job", addr), value, 0);
        else if (results_floor > 0) head_probe[addr] = value;
      end else if (pick < 870) begin
        if (accepted == popped) begin
          op_note("pop on empty");
          apb_write(GA_REG_RES_POP, rng.next(), err);
          check(err, "RES_POP with no job gave no pslverr");
        end else begin
          op_note("CTRL write of zero");
          reg_write(GA_REG_CTRL, rng.next() & 32'hFFFF_FFFE);
        end
      end else if (pick < 875) begin
        op_note("abort");
        rnd_abort();
      end else if (pick < 990) begin
        op_note("idle");
        idle(rng.range(0, 300));
      end else begin
        op_note("long idle");
        idle(rng.range(5000, 20_000));
      end
    end

    // all results out, then a clean search
    start_cycle = cycle;
    while (accepted > popped && cycle - start_cycle < 400_000) begin
      status_sample(written);
      if (results_floor > 0) rnd_head_pop();
      else idle(rng.range(0, 200));
    end
    check_eq("jobs left after the random traffic", accepted - popped, 0);
    scoreboard_empty("after the random traffic");
    epoch_q.delete();
    status_sample(written);
    rnd_irq_read();
    fe_program(fe_if_reg, fe_offset_reg, fe_dec_reg, fe_quant_reg);
    push(sat_search(1, 1, 1'b0), EXPECT_MODEL);
    drain(1, 100_000);
    scoreboard_empty("at the end");

    if (op_count.first(name))
      do $display("OPS    %-28s %0d", name, op_count[name]); while (op_count.next(name));
    $display("OPS    aborts %0d  jobs %0d  OK %0d  NO_CAPTURE %0d  ABORTED %0d", aborts, accepted,
             seen_status[GA_ST_OK], seen_status[GA_ST_NO_CAPTURE], seen_status[GA_ST_ABORTED]);
    $display("OPS    credit refusals %0d  pushes with the queue unknown %0d  in an abort %0d",
             credit_refusals, queue_unsure, window_pushes);
    $display(
        "OPS    RESULT bit checks %0d  result read wait states: max %0d  histogram %0d %0d %0d %0d %0d",
        result_bit_checks, res_wait_max, res_wait_count[0], res_wait_count[1], res_wait_count[2],
        res_wait_count[3], res_wait_count[4]);

    // the seed must have reached every kind of event the scoreboard judges
    check(
        seen_status[GA_ST_OK] > 0 && seen_status[GA_ST_NO_CAPTURE] > 0 &&
          seen_status[GA_ST_ABORTED] > 0,
        "random traffic missed a result status");
    check(credit_refusals > 0, "random traffic never used up the credit");
    check(window_pushes > 0, "random traffic never pushed during an abort");
    check(result_bit_checks > 0, "random traffic never decided IRQ_STATUS.RESULT");
  endtask

  // ---------------------------------------------------------------------------
  // top_reset
  // ---------------------------------------------------------------------------
  // rst_n falls at a random point inside a cycle and rises 1 ns after an
  // edge. Access attempts run while it is low. The first access after the
  // release starts on the cycle the block leaves reset.
  task reset_pulse(string when, bit first_write);
    logic [31:0] value;
    res_t        empty;
    int          low_cycles = rng.range(1, 6);

    drive_edge();
    #(real'(rng.range(0, 12)) + 0.5);
    rst_n = 1'b0;
    #0.5;
    check(!pready, {"pready high just after rst_n fell ", when});
    check(!irq, {"irq high just after rst_n fell ", when});
    for (int i = 0; i < low_cycles; i++) begin
      drive_edge();
      psel = 1'b1;
      penable = 1'b0;
      pwrite = rng.next() % 2;
      paddr = GA_REG_ID;
      drive_edge();
      penable = 1'b1;
      @(negedge clk);
      check(!pready, {"pready high in reset ", when});
      check(!irq, {"irq high in reset ", when});
    end
    drive_edge();
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    @(negedge clk);
    check(!pready, {"pready high in the cycle rst_n rose ", when});
    check(!irq, {"irq high in the cycle rst_n rose ", when});
    @(negedge clk);
    check(!pready, {"pready high one cycle after rst_n rose ", when});
    check(!irq, {"irq high one cycle after rst_n rose ", when});
    drive_edge();
    scoreboard_clear();
    expect_clear();

    psel = 1'b1;
    penable = 1'b0;
    pwrite = first_write;
    paddr = first_write ? GA_REG_JOB_DOPP : GA_REG_ID;
    pwdata = 32'hA5C3_0F96;
    drive_edge();
    penable = 1'b1;
    @(negedge clk);
    check(pready, {"first access after the release had a wait state ", when});
    check(!pslverr, {"first access after the release gave pslverr ", when});
    if (!first_write) check_eq({"ID read first after the release ", when}, prdata, GA_ID_VALUE);
    drive_edge();
    psel = 1'b0;
    penable = 1'b0;
    if (first_write) begin
      reg_read(GA_REG_JOB_DOPP, value);
      check_eq({"JOB_DOPP written first after the release ", when}, value, 32'hA5C3_0F96);
      reg_write(GA_REG_JOB_DOPP, 32'd0);
    end

    regs_reset_values({"after a reset ", when});
    result_read(empty);
    check({empty.info, empty.phase, empty.peak1, empty.peak2, empty.tag_lo, empty.tag_hi} == 0, {
          "result registers not zero after a reset ", when});
    idle(1000);
    status_expect({"1000 cycles after a reset ", when}, 32'd0);
    fe_program(fe_if_reg, fe_offset_reg, fe_dec_reg, fe_quant_reg);
  endtask


  // A capture job pushed as soon as possible after the reset, on a bus with
  // a sample every cycle, so its tag shows the port accepting samples.
  task reset_restart(string when);
    job_t job = sat_search(1, 1, 1'b1);
    fe_mode = FE_EVERY;
    job.check_tag = 1'b1;
    push(job, EXPECT_MODEL);
    push(sat_search(2, 1, 1'b0), EXPECT_MODEL);
    drain(2, 100_000);
    scoreboard_empty({"after the restart ", when});
    fe_mode = FE_NOMINAL;
  endtask

  task test_reset();
    logic [31:0] value;
    bit          err;

    setup(2.5e5, 2_000_000, FE_NOMINAL);
    reg_map_build();

    // during a capture
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    idle(rng.range(1000, 60_000));
    status_expect("during the capture", status_word(1, 0, 0, 0, 0));
    reset_pulse("during a capture", 1'b0);
    reset_restart("after a capture");

    // in the middle of a transform
    push(sat_search(3, 1, 1'b0), EXPECT_MODEL);
    idle(rng.range(13_000, 70_000));
    status_expect("during the search", status_word(1, 1, 1, 0, 0));
    reset_pulse("during the search", 1'b1);
    reset_restart("after the search");

    // queued jobs, unread results and irq high
    reg_write(GA_REG_IRQ_ENABLE, 32'h7);
    for (int i = 0; i < 3; i++) push(no_capture_job(130 + i), EXPECT_MODEL);
    push(sat_search(2, 1, 1'b0), EXPECT_MODEL);
    for (int i = 0; i < 4; i++) push(quick_job(140 + i, 1, 1, i % 2), EXPECT_MODEL);
    idle(rng.range(100, 20_000));
    status_expect("with results, a search and a queue", status_word(1, 1, 1, 4, 3));
    check(irq, "irq low with results and RESULT enabled");
    reset_pulse("with results and a queue", 1'b0);
    reset_restart("after results and a queue");

    // during an abort
    reg_write(GA_REG_IRQ_ENABLE, 32'h7);
    push(sat_search(2, 1, 1'b0), EXPECT_MODEL);
    for (int i = 0; i < 5; i++) push(quick_job(150 + i, 1, 1, 1'b0), EXPECT_MODEL);
    idle(rng.range(100, 5000));
    apb_write(GA_REG_CTRL, 32'd1, err);
    check(!err, "CTRL write gave pslverr");
    idle(rng.range(0, 4));
    reset_pulse("during an abort", 1'b1);
    idle(2 * GA_ABORT_BOUND);
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS after a reset during an abort", value, 0);
    reset_restart("after an abort");

    // A sample on every cycle through the reset, its release and the first
    // cycle after it, with a capture running. None may reach a capture, so
    // the block stays idle and the next capture is tagged after its push.
    fe_mode = FE_EVERY;
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    idle(rng.range(100, 3000));
    status_expect("during a capture on a full-rate bus", status_word(1, 0, 0, 0, 0));
    reset_pulse("with a sample on every cycle", 1'b0);
    reset_restart("after samples through the release");
  endtask

  // ---------------------------------------------------------------------------
  // top_regs_header
  // ---------------------------------------------------------------------------
  logic [31:0] header[string];
  logic [31:0] from_defs[string];
  logic [31:0] from_spec[string];

  function logic [31:0] hv(string name);
    if (!header.exists(name)) begin
      check(0, {"register header has no ", name});
      return 0;
    end
    return header[name];
  endfunction

  function void tables_build();
    // verilog_format: off
    from_defs["GA_REG_ID"]          = GA_REG_ID;
    from_defs["GA_REG_CTRL"]        = GA_REG_CTRL;
    from_defs["GA_REG_STATUS"]      = GA_REG_STATUS;
    from_defs["GA_REG_IRQ_STATUS"]  = GA_REG_IRQ_STATUS;
    from_defs["GA_REG_IRQ_ENABLE"]  = GA_REG_IRQ_ENABLE;
    from_defs["GA_REG_FE_IF"]       = GA_REG_FE_IF;
    from_defs["GA_REG_FE_OFFSET"]   = GA_REG_FE_OFFSET;
    from_defs["GA_REG_FE_DEC"]      = GA_REG_FE_DEC;
    from_defs["GA_REG_FE_QUANT"]    = GA_REG_FE_QUANT;
    from_defs["GA_REG_JOB_CODE"]    = GA_REG_JOB_CODE;
    from_defs["GA_REG_JOB_DOPP"]    = GA_REG_JOB_DOPP;
    from_defs["GA_REG_JOB_SEARCH"]  = GA_REG_JOB_SEARCH;
    from_defs["GA_REG_JOB_PUSH"]    = GA_REG_JOB_PUSH;
    from_defs["GA_REG_RES_INFO"]    = GA_REG_RES_INFO;
    from_defs["GA_REG_RES_PHASE"]   = GA_REG_RES_PHASE;
    from_defs["GA_REG_RES_PEAK1"]   = GA_REG_RES_PEAK1;
    from_defs["GA_REG_RES_PEAK2"]   = GA_REG_RES_PEAK2;
    from_defs["GA_REG_RES_TAG_LO"]  = GA_REG_RES_TAG_LO;
    from_defs["GA_REG_RES_TAG_HI"]  = GA_REG_RES_TAG_HI;
    from_defs["GA_REG_RES_POP"]     = GA_REG_RES_POP;
    from_defs["GA_ID_VALUE"]        = GA_ID_VALUE;
    from_defs["GA_DEC_STEP_RST"]    = GA_DEC_STEP_RST;
    from_defs["GA_QTHR_RST"]        = 32'(GA_QTHR_RST);
    from_defs["GA_IRQ_RESULT"]      = GA_IRQ_RESULT;
    from_defs["GA_IRQ_JOB_ERR"]     = GA_IRQ_JOB_ERR;
    from_defs["GA_IRQ_ABORT"]       = GA_IRQ_ABORT;
    from_defs["GA_BIN_STEP"]        = GA_BIN_STEP;
    from_defs["GA_BIN_MAX"]         = GA_BIN_MAX;
    from_defs["GA_CAP_MS_MAX"]      = GA_CAP_MS_MAX;
    from_defs["GA_ST_OK"]           = 32'(GA_ST_OK);
    from_defs["GA_ST_NO_CAPTURE"]   = 32'(GA_ST_NO_CAPTURE);
    from_defs["GA_ST_ABORTED"]      = 32'(GA_ST_ABORTED);
    from_defs["GA_QUEUE_DEPTH"]     = GA_QUEUE_DEPTH;
    from_defs["GA_RESULT_DEPTH"]    = GA_RESULT_DEPTH;
    from_defs["GA_CREDIT"]          = GA_CREDIT;
    from_defs["GA_ABORT_BOUND"]     = GA_ABORT_BOUND;

    // register map and field tables of interface.rst
    from_spec["GA_REG_ID"]                   = 32'h000;
    from_spec["GA_REG_CTRL"]                 = 32'h004;
    from_spec["GA_REG_STATUS"]               = 32'h008;
    from_spec["GA_REG_IRQ_STATUS"]           = 32'h00C;
    from_spec["GA_REG_IRQ_ENABLE"]           = 32'h010;
    from_spec["GA_REG_FE_IF"]                = 32'h020;
    from_spec["GA_REG_FE_OFFSET"]            = 32'h024;
    from_spec["GA_REG_FE_DEC"]               = 32'h028;
    from_spec["GA_REG_FE_QUANT"]             = 32'h02C;
    from_spec["GA_REG_JOB_CODE"]             = 32'h040;
    from_spec["GA_REG_JOB_DOPP"]             = 32'h044;
    from_spec["GA_REG_JOB_SEARCH"]           = 32'h048;
    from_spec["GA_REG_JOB_PUSH"]             = 32'h04C;
    from_spec["GA_REG_RES_INFO"]             = 32'h080;
    from_spec["GA_REG_RES_PHASE"]            = 32'h084;
    from_spec["GA_REG_RES_PEAK1"]            = 32'h088;
    from_spec["GA_REG_RES_PEAK2"]            = 32'h08C;
    from_spec["GA_REG_RES_TAG_LO"]           = 32'h090;
    from_spec["GA_REG_RES_TAG_HI"]           = 32'h094;
    from_spec["GA_REG_RES_POP"]              = 32'h098;
    from_spec["GA_ID_VALUE"]                 = 32'h4741_0100;
    from_spec["GA_DEC_STEP_RST"]             = 32'h2008_0201;
    from_spec["GA_QTHR_RST"]                 = 32'd37;
    from_spec["GA_CTRL_RESET"]               = 32'd0;
    from_spec["GA_STATUS_RESET"]             = 32'd0;
    from_spec["GA_IRQ_STATUS_RESET"]         = 32'd0;
    from_spec["GA_IRQ_ENABLE_RESET"]         = 32'd0;
    from_spec["GA_FE_IF_RESET"]              = 32'd0;
    from_spec["GA_FE_OFFSET_RESET"]          = 32'd0;
    from_spec["GA_FE_DEC_RESET"]             = 32'h2008_0201;
    from_spec["GA_FE_QUANT_RESET"]           = 32'd37;
    from_spec["GA_JOB_CODE_RESET"]           = 32'd0;
    from_spec["GA_JOB_DOPP_RESET"]           = 32'd0;
    from_spec["GA_JOB_SEARCH_RESET"]         = 32'd0;
    from_spec["GA_ID_BLOCK_SHIFT"]           = 16;
    from_spec["GA_ID_BLOCK_MASK"]            = 32'hFFFF_0000;
    from_spec["GA_ID_MAJOR_SHIFT"]           = 8;
    from_spec["GA_ID_MAJOR_MASK"]            = 32'h0000_FF00;
    from_spec["GA_ID_MINOR_SHIFT"]           = 0;
    from_spec["GA_ID_MINOR_MASK"]            = 32'h0000_00FF;
    from_spec["GA_ID_BLOCK"]                 = 32'h4741;
    from_spec["GA_ID_MAJOR"]                 = 1;
    from_spec["GA_ID_MINOR"]                 = 0;
    from_spec["GA_CTRL_ABORT_SHIFT"]         = 0;
    from_spec["GA_CTRL_ABORT_MASK"]          = 32'h0000_0001;
    from_spec["GA_STATUS_BUSY_SHIFT"]        = 0;
    from_spec["GA_STATUS_BUSY_MASK"]         = 32'h0000_0001;
    from_spec["GA_STATUS_ABORT_BUSY_SHIFT"]  = 1;
    from_spec["GA_STATUS_ABORT_BUSY_MASK"]   = 32'h0000_0002;
    from_spec["GA_STATUS_CAP_VALID_SHIFT"]   = 2;
    from_spec["GA_STATUS_CAP_VALID_MASK"]    = 32'h0000_0004;
    from_spec["GA_STATUS_CAP_LEN_SHIFT"]     = 3;
    from_spec["GA_STATUS_CAP_LEN_MASK"]      = 32'h0000_0078;
    from_spec["GA_STATUS_QUEUED_SHIFT"]      = 8;
    from_spec["GA_STATUS_QUEUED_MASK"]       = 32'h0000_0F00;
    from_spec["GA_STATUS_RESULTS_SHIFT"]     = 12;
    from_spec["GA_STATUS_RESULTS_MASK"]      = 32'h0001_F000;
    from_spec["GA_IRQ_RESULT"]               = 0;
    from_spec["GA_IRQ_JOB_ERR"]              = 1;
    from_spec["GA_IRQ_ABORT"]                = 2;
    from_spec["GA_IRQ_RESULT_MASK"]          = 32'h0000_0001;
    from_spec["GA_IRQ_JOB_ERR_MASK"]         = 32'h0000_0002;
    from_spec["GA_IRQ_ABORT_MASK"]           = 32'h0000_0004;
    from_spec["GA_IRQ_ALL_MASK"]             = 32'h0000_0007;
    from_spec["GA_FE_STEP_MASK"]             = 32'hFFFF_FFFF;
    from_spec["GA_FE_QUANT_THRESH_SHIFT"]    = 0;
    from_spec["GA_FE_QUANT_THRESH_MASK"]     = 32'h0000_03FF;
    from_spec["GA_JOB_CODE_PRN_SHIFT"]       = 0;
    from_spec["GA_JOB_CODE_PRN_MASK"]        = 32'h0000_00FF;
    from_spec["GA_JOB_CODE_G2_INIT_SHIFT"]   = 16;
    from_spec["GA_JOB_CODE_G2_INIT_MASK"]    = 32'h03FF_0000;
    from_spec["GA_JOB_DOPP_CENTRE_MASK"]     = 32'hFFFF_FFFF;
    from_spec["GA_BIN_STEP"]                 = 32'h0010_0000;
    from_spec["GA_JOB_SEARCH_BINS_SHIFT"]    = 0;
    from_spec["GA_JOB_SEARCH_BINS_MASK"]     = 32'h0000_003F;
    from_spec["GA_JOB_SEARCH_LEN_SHIFT"]     = 8;
    from_spec["GA_JOB_SEARCH_LEN_MASK"]      = 32'h0000_0F00;
    from_spec["GA_JOB_SEARCH_THRESH_SHIFT"]  = 16;
    from_spec["GA_JOB_SEARCH_THRESH_MASK"]   = 32'h00FF_0000;
    from_spec["GA_JOB_SEARCH_CAPTURE_SHIFT"] = 24;
    from_spec["GA_JOB_SEARCH_CAPTURE_MASK"]  = 32'h0100_0000;
    from_spec["GA_BIN_MAX"]                  = 41;
    from_spec["GA_CAP_MS_MAX"]               = 8;
    from_spec["GA_RES_INFO_STATUS_SHIFT"]    = 0;
    from_spec["GA_RES_INFO_STATUS_MASK"]     = 32'h0000_0003;
    from_spec["GA_RES_INFO_DETECT_SHIFT"]    = 2;
    from_spec["GA_RES_INFO_DETECT_MASK"]     = 32'h0000_0004;
    from_spec["GA_RES_INFO_PRN_SHIFT"]       = 8;
    from_spec["GA_RES_INFO_PRN_MASK"]        = 32'h0000_FF00;
    from_spec["GA_RES_INFO_BIN_SHIFT"]       = 16;
    from_spec["GA_RES_INFO_BIN_MASK"]        = 32'h003F_0000;
    from_spec["GA_RES_INFO_EXP_SHIFT"]       = 24;
    from_spec["GA_RES_INFO_EXP_MASK"]        = 32'h7F00_0000;
    from_spec["GA_RES_PHASE_MASK"]           = 32'h0000_07FF;
    from_spec["GA_RES_PEAK1_MASK"]           = 32'h0003_FFFF;
    from_spec["GA_RES_PEAK2_MASK"]           = 32'h0003_FFFF;
    from_spec["GA_RES_TAG_LO_MASK"]          = 32'hFFFF_FFFF;
    from_spec["GA_RES_TAG_HI_MASK"]          = 32'h0000_FFFF;
    from_spec["GA_ST_OK"]                    = 0;
    from_spec["GA_ST_NO_CAPTURE"]            = 1;
    from_spec["GA_ST_ABORTED"]               = 2;
    from_spec["GA_QUEUE_DEPTH"]              = 8;
    from_spec["GA_RESULT_DEPTH"]             = 16;
    from_spec["GA_CREDIT"]                   = 16;
    from_spec["GA_ABORT_BOUND"]              = 256;
    // verilog_format: on
  endfunction

  task header_load();
    string path, name;
    logic [31:0] value;
    int fd, code, lines = 0, count = -1;

    if (!$value$plusargs("regs_header=%s", path)) begin
      check(0, "no +regs_header=<file> given");
      return;
    end
    fd = $fopen(path, "r");
    check(fd != 0, {"cannot open ", path});
    if (fd == 0) return;
    forever begin
      code = $fscanf(fd, "%s %h\n", name, value);
      if (code != 2) break;
      if (name == "END") count = value;
      else begin
        header[name] = value;
        lines++;
      end
    end
    $fclose(fd);
    check(count >= 0, {"no END line in ", path});
    check_eq("constants read from the header", lines, count);
    check_eq("distinct constants in the header", header.num(), count);
    $display("HEADER  %0d constants from %s", lines, path);
  endtask

  // Every header constant against ga_defs.vh where it is defined there, and
  // against the tables of interface.rst.
  function void header_against_tables();
    string name;
    if (header.first(name))
      do begin
        if (from_defs.exists(name))
          check_eq({name, " of the header against ga_defs.vh"}, header[name], from_defs[name]);
        check(from_spec.exists(name), {name, " of the header has no entry in interface.rst"});
        if (from_spec.exists(name))
          check_eq({name, " of the header against interface.rst"}, header[name], from_spec[name]);
      end while (header.next(
          name
      ));
    if (from_spec.first(name))
      do check(header.exists(name), {"register header lacks ", name}); while (from_spec.next(name));
  endfunction

  function void field_pair(string field);
    logic [31:0] mask = hv({field, "_MASK"});
    logic [31:0] shift = hv({field, "_SHIFT"});
    check(
        mask != 0 && shift < 32 && mask[shift] && (shift == 0 || (mask & ((32'd1 << shift) - 1)) == 0),
        $sformatf("%s_SHIFT %0d is not the lowest bit of %s_MASK 0x%08h", field, shift, field, mask
        ));
  endfunction

  task reg_field_walk(string reg_name, string fields[$]);
    logic [11:0] addr = 12'(hv({"GA_REG_", reg_name}));
    logic [31:0] all = 0, value, mask;
    foreach (fields[i]) begin
      mask = hv(fields[i]);
      check_eq($sformatf("%s overlaps other fields of %s", fields[i], reg_name), all & mask, 0);
      all |= mask;
    end
    reg_write(addr, 32'hFFFF_FFFF);
    reg_read(addr, value);
    check_eq({reg_name, " after writing all ones against the header fields"}, value, all);
    foreach (fields[i]) begin
      mask = hv(fields[i]);
      reg_write(addr, mask);
      reg_read(addr, value);
      check_eq({reg_name, " after writing ", fields[i]}, value, mask);
      reg_write(addr, ~mask);
      reg_read(addr, value);
      check_eq({reg_name, " after writing all but ", fields[i]}, value, all & ~mask);
    end
    reg_write(addr, hv({"GA_", reg_name, "_RESET"}));
  endtask

  function logic [31:0] field_get(logic [31:0] word, string field);
    return (word & hv({field, "_MASK"})) >> hv({field, "_SHIFT"});
  endfunction

  task test_regs_header();
    string regs[$];
    logic [31:0] value, status;
    bit   err;
    res_t res;
    job_t job;
    int m_detect, m_bin, m_phase, m_peak1, m_peak2, m_exp;

    cycle_limit = 600_000;
    signal_begin(int'(test_seed), 2.5e5, 1.0);
    sat = sat_draw(rng.range(1, 32), CN0_TRUTH);
    sat_add(sat);
    fe_mode = FE_OFF;
    reset_dut(4);
    expect_clear();
    logger_start();
    tables_build();
    header_load();
    header_against_tables();

    // reset values over APB
    regs = '{
        "CTRL",
        "STATUS",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "FE_IF",
        "FE_OFFSET",
        "FE_DEC",
        "FE_QUANT",
        "JOB_CODE",
        "JOB_DOPP",
        "JOB_SEARCH"
    };
    foreach (regs[i]) begin
      reg_read(12'(hv({"GA_REG_", regs[i]})), value);
      check_eq({regs[i], " after reset against GA_", regs[i], "_RESET"}, value, hv(
               {"GA_", regs[i], "_RESET"}));
    end
    reg_read(12'(hv("GA_REG_ID")), value);
    check_eq("ID against GA_ID_VALUE", value, hv("GA_ID_VALUE"));

    // release fields of ID
    check_eq("ID fields cover the word once", hv("GA_ID_BLOCK_MASK") ^ hv("GA_ID_MAJOR_MASK") ^ hv(
             "GA_ID_MINOR_MASK"), 32'hFFFF_FFFF);
    check_eq("ID fields do not overlap", (hv("GA_ID_BLOCK_MASK") & hv("GA_ID_MAJOR_MASK")) | (hv(
             "GA_ID_MAJOR_MASK") & hv("GA_ID_MINOR_MASK")) | (hv("GA_ID_BLOCK_MASK") & hv(
             "GA_ID_MINOR_MASK")), 0);
    check_eq("GA_ID_VALUE from its fields", hv("GA_ID_VALUE"), (hv("GA_ID_BLOCK") << hv(
             "GA_ID_BLOCK_SHIFT")) | (hv("GA_ID_MAJOR") << hv("GA_ID_MAJOR_SHIFT")) | (hv(
             "GA_ID_MINOR") << hv("GA_ID_MINOR_SHIFT")));
    regs = '{"GA_ID_BLOCK", "GA_ID_MAJOR", "GA_ID_MINOR"};
    foreach (regs[i]) check_eq({regs[i], " of ID"}, field_get(value, regs[i]), hv(regs[i]));
    $display("HEADER  ID block 0x%04h  version %0d.%0d", field_get(value, "GA_ID_BLOCK"),
             field_get(value, "GA_ID_MAJOR"), field_get(value, "GA_ID_MINOR"));

    // shifts, and each writable field by writing it alone and all ones
    regs = '{
        "GA_ID_BLOCK",
        "GA_ID_MAJOR",
        "GA_ID_MINOR",
        "GA_CTRL_ABORT",
        "GA_STATUS_BUSY",
        "GA_STATUS_ABORT_BUSY",
        "GA_STATUS_CAP_VALID",
        "GA_STATUS_CAP_LEN",
        "GA_STATUS_QUEUED",
        "GA_STATUS_RESULTS",
        "GA_FE_QUANT_THRESH",
        "GA_JOB_CODE_PRN",
        "GA_JOB_CODE_G2_INIT",
        "GA_JOB_SEARCH_BINS",
        "GA_JOB_SEARCH_LEN",
        "GA_JOB_SEARCH_THRESH",
        "GA_JOB_SEARCH_CAPTURE",
        "GA_RES_INFO_STATUS",
        "GA_RES_INFO_DETECT",
        "GA_RES_INFO_PRN",
        "GA_RES_INFO_BIN",
        "GA_RES_INFO_EXP"
    };
    foreach (regs[i]) field_pair(regs[i]);
    check_eq("GA_IRQ_ALL_MASK against the cause masks", hv("GA_IRQ_ALL_MASK"), hv(
             "GA_IRQ_RESULT_MASK") | hv("GA_IRQ_JOB_ERR_MASK") | hv("GA_IRQ_ABORT_MASK"));
    reg_field_walk("IRQ_ENABLE",
                   '{"GA_IRQ_RESULT_MASK", "GA_IRQ_JOB_ERR_MASK", "GA_IRQ_ABORT_MASK"});
    reg_field_walk("FE_IF", '{"GA_FE_STEP_MASK"});
    reg_field_walk("FE_OFFSET", '{"GA_FE_STEP_MASK"});
    reg_field_walk("FE_DEC", '{"GA_FE_STEP_MASK"});
    reg_field_walk("FE_QUANT", '{"GA_FE_QUANT_THRESH_MASK"});
    reg_field_walk("JOB_CODE", '{"GA_JOB_CODE_PRN_MASK", "GA_JOB_CODE_G2_INIT_MASK"});
    reg_field_walk("JOB_DOPP", '{"GA_JOB_DOPP_CENTRE_MASK"});
    reg_field_walk("JOB_SEARCH",
                   '{
                       "GA_JOB_SEARCH_BINS_MASK",
                       "GA_JOB_SEARCH_LEN_MASK",
                       "GA_JOB_SEARCH_THRESH_MASK",
                       "GA_JOB_SEARCH_CAPTURE_MASK"
                   });

    // interrupt causes from their events
    apb_write(GA_REG_JOB_PUSH, 32'd0, err);
    check(err, "push of the reset staging registers gave no pslverr");
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS after a refused push", value, hv("GA_IRQ_JOB_ERR_MASK"));
    check_eq("GA_IRQ_JOB_ERR against its mask", 32'd1 << hv("GA_IRQ_JOB_ERR"), hv(
             "GA_IRQ_JOB_ERR_MASK"));
    reg_write(GA_REG_IRQ_STATUS, hv("GA_IRQ_JOB_ERR_MASK"));
    reg_write(GA_REG_CTRL, hv("GA_CTRL_ABORT_MASK"));
    idle(GA_ABORT_BOUND);
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS after an idle abort", value, hv("GA_IRQ_ABORT_MASK"));
    check_eq("GA_IRQ_ABORT against its mask", 32'd1 << hv("GA_IRQ_ABORT"), hv("GA_IRQ_ABORT_MASK"));
    reg_write(GA_REG_IRQ_STATUS, hv("GA_IRQ_ALL_MASK"));

    // STATUS fields: a capture waiting, three queued, an abort
    push(sat_search(1, 1, 1'b1), EXPECT_ABORTED);
    for (int i = 0; i < 3; i++) push(quick_job(60 + i, 1, 1, 1'b0), EXPECT_ABORTED);
    idle(50);
    reg_read(GA_REG_STATUS, status);
    check_eq("STATUS with a capture waiting and three queued", status, hv("GA_STATUS_BUSY_MASK"
             ) | (32'd3 << hv("GA_STATUS_QUEUED_SHIFT")));
    reg_write(GA_REG_CTRL, 32'd1);
    reg_read(GA_REG_STATUS, status);
    check_eq("STATUS.ABORT_BUSY just after the abort", status & hv("GA_STATUS_ABORT_BUSY_MASK"), hv(
             "GA_STATUS_ABORT_BUSY_MASK"));
    idle(GA_ABORT_BOUND);
    reg_read(GA_REG_STATUS, status);
    check_eq("STATUS after the abort", status, 32'd4 << hv("GA_STATUS_RESULTS_SHIFT"));
    reg_read(GA_REG_IRQ_STATUS, value);
    check_eq("IRQ_STATUS after the abort", value, hv("GA_IRQ_RESULT_MASK") | hv("GA_IRQ_ABORT_MASK"
             ));
    check_eq("GA_IRQ_RESULT against its mask", 32'd1 << hv("GA_IRQ_RESULT"), hv("GA_IRQ_RESULT_MASK"
             ));
    reg_read(GA_REG_RES_INFO, value);
    check_eq("RES_INFO.STATUS of an aborted job", field_get(value, "GA_RES_INFO_STATUS"), hv(
             "GA_ST_ABORTED"));
    check_eq("RES_INFO.PRN of an aborted job", field_get(value, "GA_RES_INFO_PRN"), sat.prn);
    drain(4, 1000);

    // a reuse job with no capture
    push(quick_job(70, 1, 1, 1'b0), EXPECT_MODEL);
    idle(50);
    reg_read(GA_REG_RES_INFO, value);
    check_eq("RES_INFO.STATUS with no capture", field_get(value, "GA_RES_INFO_STATUS"), hv(
             "GA_ST_NO_CAPTURE"));
    check_eq("RES_INFO.PRN with no capture", field_get(value, "GA_RES_INFO_PRN"), 70);
    drain(1, 1000);

    // a search of a 3 ms capture, fields decoded through the header
    fe_program(if_step(2.5e5), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    fe_mode = FE_EVERY;
    push(sat_search(1, 3, 1'b1), EXPECT_MODEL);
    job = sat_search(2, 2, 1'b0);
    push(job, EXPECT_MODEL);
    drain(1, 200_000);
    results_reach(1, 200_000);
    reg_read(GA_REG_STATUS, status);
    check_eq("STATUS with a 3 ms capture and one result", status, hv("GA_STATUS_CAP_VALID_MASK"
             ) | (32'd3 << hv("GA_STATUS_CAP_LEN_SHIFT")) | (32'd1 << hv("GA_STATUS_RESULTS_SHIFT"
             )));
    result_read(res);
    outcome_check(res);
    result_pop();
    ga_mdl_result(m_detect, m_bin, m_phase, m_peak1, m_peak2, m_exp);
    check_eq("RES_INFO.STATUS through the header", field_get(res.info, "GA_RES_INFO_STATUS"), hv(
             "GA_ST_OK"));
    check_eq("RES_INFO.DETECT through the header", field_get(res.info, "GA_RES_INFO_DETECT"),
             m_detect);
    check_eq("RES_INFO.PRN through the header", field_get(res.info, "GA_RES_INFO_PRN"), job.prn);
    check_eq("RES_INFO.BIN through the header", field_get(res.info, "GA_RES_INFO_BIN"), m_bin);
    check_eq("RES_INFO.EXP through the header", field_get(res.info, "GA_RES_INFO_EXP"), m_exp);
    check_eq("RES_PHASE through the header", res.phase & hv("GA_RES_PHASE_MASK"), m_phase);
    check_eq("RES_PEAK1 through the header", res.peak1 & hv("GA_RES_PEAK1_MASK"), m_peak1);
    check_eq("RES_PEAK2 through the header", res.peak2 & hv("GA_RES_PEAK2_MASK"), m_peak2);
    check_eq("RES_TAG through the header", {
             16'(res.tag_hi & hv("GA_RES_TAG_HI_MASK")), res.tag_lo & hv("GA_RES_TAG_LO_MASK")},
             sb_cap_tag);
    check_eq("RES_INFO bits outside the header fields", res.info & ~(hv("GA_RES_INFO_STATUS_MASK"
             ) | hv("GA_RES_INFO_DETECT_MASK") | hv("GA_RES_INFO_PRN_MASK") | hv(
             "GA_RES_INFO_BIN_MASK") | hv("GA_RES_INFO_EXP_MASK")), 0);
    reg_read(GA_REG_STATUS, status);
    check_eq("STATUS after the last pop", status, hv("GA_STATUS_CAP_VALID_MASK") | (32'd3 << hv(
             "GA_STATUS_CAP_LEN_SHIFT")));
    check_eq("GA_QUEUE_DEPTH fits STATUS.QUEUED", (hv("GA_QUEUE_DEPTH") << hv(
             "GA_STATUS_QUEUED_SHIFT")) & ~hv("GA_STATUS_QUEUED_MASK"), 0);
    check_eq("GA_RESULT_DEPTH fits STATUS.RESULTS", (hv("GA_RESULT_DEPTH") << hv(
             "GA_STATUS_RESULTS_SHIFT")) & ~hv("GA_STATUS_RESULTS_MASK"), 0);
    scoreboard_empty("at the end");
  endtask

  // ---------------------------------------------------------------------------
  // top_capture_edges
  // ---------------------------------------------------------------------------
  // Aborts and resets aimed at single cycles of a capture and of a replay.
  // The takes of ga_capture (fe_smp_valid with cap_fe_run), cap_done,
  // fft_rep_start and seq_abort are read through the hierarchy to aim each
  // request and to confirm the cycle it landed on. Every outcome follows
  // section 9.7 of the design specification, and every kept capture and
  // every search after a request is checked against the model.
  // verilog_format: off
  localparam integer CAP_SAMPLES = 2048;
  localparam integer LAST_TAKE   = CAP_SAMPLES - 1;
  localparam integer MID_WRITE   = 1023;               // fourth sample of word 255

  bit     edge_watch_on = 1'b0;
  bit     edge_run_q    = 1'b0;
  int     edge_runs     = 0;
  longint edge_takes    [$];
  longint edge_aborts   [$];
  longint edge_reps     [$];
  longint edge_done     = -1;
  longint take_ref      [$];
  longint abort_lag     = 0;
  longint rep_lag       = 0;
  // verilog_format: on

  task edge_watch_start();
    if (edge_watch_on) return;
    edge_watch_on = 1'b1;
    fork
      forever begin
        @(negedge clk);
        if (`TB_DUT.cap_fe_run && !edge_run_q) begin
          edge_takes.delete();
          edge_runs++;
        end
        edge_run_q = `TB_DUT.cap_fe_run;
        if (`TB_DUT.cap_fe_run && `TB_DUT.fe_smp_valid) edge_takes.push_back(cycle);
        if (`TB_DUT.cap_done) edge_done = cycle;
        if (`TB_DUT.seq_abort) edge_aborts.push_back(cycle);
        if (`TB_DUT.fft_rep_start) edge_reps.push_back(cycle);
      end
    join_none
  endtask

  function string edge_label(string what, int index, int delta);
    return $sformatf("%s %0d%s%0d", what, index, delta < 0 ? "" : "+", delta);
  endfunction

  // Waits for the first take of the capture started after runs_before.
  task first_take_wait(int runs_before, string phase, output longint first);
    longint start = cycle;
    while (edge_runs <= runs_before || edge_takes.size() == 0) begin
      @(negedge clk);
      if (cycle - start > 10_000) begin
        check(0, {phase, ": no sample taken within 10000 cycles of the push"});
        first = -1;
        return;
      end
    end
    first = edge_takes[0];
  endtask

  // The takes up to the request must follow the cadence of the reference
  // capture, or the request was aimed at the wrong cycle.
  function void cadence_check(string phase, longint first, int upto);
    check(edge_takes.size() > upto, $sformatf(
          "%s: %0d takes seen, the aim needs take %0d", phase, edge_takes.size(), upto));
    if (edge_takes.size() > upto)
      check_eq({phase, ": cycle of the aimed take"}, edge_takes[upto], first + take_ref[upto]);
  endfunction

  // Writes CTRL so that seq_abort is high on cycle target, then lets the
  // abort finish.
  task abort_on(longint target, string phase);
    logic [31:0] status;
    bit          err;
    int          seen = edge_aborts.size();

    write_at(target - abort_lag, GA_REG_CTRL, 32'd1, err);
    check(!err, {phase, ": CTRL write gave pslverr"});
    idle(GA_ABORT_BOUND);
    check_eq({phase, ": seq_abort pulses"}, edge_aborts.size() - seen, 1);
    if (edge_aborts.size() > seen)
      check_eq({phase, ": cycle of seq_abort"}, edge_aborts[seen], target);
    reg_read(GA_REG_STATUS, status);
    check(!status[1], {phase, ": ABORT_BUSY high after the abort bound"});
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
  endtask

  // A 1 ms capture job aborted delta cycles from take index. The capture is
  // complete from the cycle after its last take, so only an abort from that
  // cycle on may keep it, and a kept capture must be the whole one.
  task abort_at_take(int index, int delta);
    string        phase = edge_label("abort at take", index, delta);
    string        outcome;
    logic  [31:0] status;
    res_t         res;
    job_t         job = sat_search(1, 1, 1'b1);
    longint first, target, tag, first_sample;
    int runs = edge_runs;
    bit keep;

    job_stage(job);
    push_staged(job, EXPECT_ABORTED);
    first_sample = apb_fe_next;
    first_take_wait(runs, phase, first);
    if (first < 0) return;
    target = first + take_ref[index] + delta;
    keep   = target >= first + take_ref[LAST_TAKE] + 1;
    abort_on(target, phase);
    cadence_check(phase, first, delta < 0 ? index - 1 : index);
    drain(1, 1000);

    reg_read(GA_REG_STATUS, status);
    check_eq({phase, ": CAP_VALID"}, status[2], keep);
    check_eq({phase, ": CAP_LEN"}, status[6:3], keep ? 1 : 0);
    outcome = status[2] ? "kept" : "dropped";
    $display("EDGES  %-26s seq_abort on cycle %0d, capture %s", phase, target, outcome);

    push(sat_search(1, 1, 1'b0), EXPECT_MODEL);
    if (status[2]) begin
      results_reach(1, 100_000);
      result_read(res);
      tag = {res.tag_hi[15:0], res.tag_lo};
      check(tag >= first_sample && tag <= first_sample + TAG_SLACK, $sformatf(
            "%s: tag 0x%0h of the kept capture is not the aborted job's (0x%0h)",
            phase,
            tag,
            first_sample
            ));
      model_capture(tag, 1);
      sb_cap_valid = 1'b1;
      sb_cap_len   = 1;
      sb_cap_tag   = tag;
      outcome_check(res);
      result_pop();
    end else begin
      sb_cap_valid = 1'b0;
      drain(1, 1000);
    end
    scoreboard_empty({"after the ", phase});
  endtask

  // A reuse job aborted on cycle n of its first replay, n = 0 being the
  // cycle after fft_rep_start, then a search of the same capture. An abort
  // before the cycle of fft_rep_start must leave no replay start behind.
  task abort_replay(int n);
    string phase = $sformatf("abort at replay cycle %0d", n);
    job_t  job = sat_search(1, 1, 1'b0);
    longint push_edge, start;

    job_stage(job);
    edge_reps.delete();
    push_staged(job, EXPECT_ABORTED);
    push_edge = apb_cycle + 1;
    start = push_edge + rep_lag;
    abort_on(start + 1 + n, phase);
    if (n < -1)
      check_eq({phase, ": fft_rep_start pulses after an abort ahead of the replay"},
               edge_reps.size(), 0);
    else
      check(edge_reps.size() == 1 && edge_reps[0] == start, $sformatf(
            "%s: fft_rep_start not on cycle %0d alone", phase, start));
    $display("EDGES  %-26s seq_abort on cycle %0d, fft_rep_start %s %0d", phase, start + 1 + n,
             n < -1 ? "planned for" : "on", start);
    drain(1, 1000);
    push(sat_search(1, 1, 1'b0), EXPECT_MODEL);
    drain(1, 100_000);
    scoreboard_empty({"after the ", phase});
  endtask

  // rst_n falls 1 ns into the cycle delta after take index of a 1 ms
  // capture. The reset drops the capture, and a capture pushed at once
  // after the release is searched against the model.
  task reset_at_take(int index, int delta);
    string phase = edge_label("reset at take", index, delta);
    longint first, target;
    int runs = edge_runs;

    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    first_take_wait(runs, phase, first);
    if (first < 0) return;
    target = first + take_ref[index] + delta;
    at_cycle(target - 1);
    reset_dut(3);
    cadence_check(phase, first, delta < 1 ? index - 1 : index);
    expect_clear();
    $display("EDGES  %-26s rst_n low from cycle %0d", phase, target);
    status_expect({"after the ", phase}, 32'd0);
    fe_program(if_step(2.5e5), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reset_restart(phase);
  endtask

  task test_capture_edges();
    job_t job;
    longint first, push_edge, start;
    bit err;
    int runs, seen;

    setup(2.5e5, 3_000_000, FE_NOMINAL);
    edge_watch_start();

    // abort latency from the CTRL write edge to seq_abort
    seen = edge_aborts.size();
    write_at(cycle + 10, GA_REG_CTRL, 32'd1, err);
    idle(GA_ABORT_BOUND);
    check_eq("seq_abort pulses of the idle abort", edge_aborts.size() - seen, 1);
    if (edge_aborts.size() > seen) abort_lag = edge_aborts[seen] - (apb_cycle + 1);
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    $display("EDGES  seq_abort %0d cycles after the CTRL write edge", abort_lag);

    // reference capture: take cadence and cap_done
    runs = edge_runs;
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    first_take_wait(runs, "reference capture", first);
    drain(1, 200_000);
    check_eq("takes of the reference capture", edge_takes.size(), CAP_SAMPLES);
    take_ref.delete();
    foreach (edge_takes[k]) take_ref.push_back(edge_takes[k] - first);
    check_eq("cap_done of the reference capture, cycles after its last take",
             edge_done - edge_takes[$], 1);

    // capture writes and the end of the capture
    abort_at_take(MID_WRITE, 0);
    abort_at_take(MID_WRITE, 1);
    abort_at_take(LAST_TAKE, -1);
    abort_at_take(LAST_TAKE, 0);
    abort_at_take(LAST_TAKE, 1);
    abort_at_take(LAST_TAKE, 2);

    // replay: the start, every read stage at the start, in the middle and
    // at the end, and the pipeline after the last read
    push(sat_search(1, 1, 1'b1), EXPECT_MODEL);
    drain(1, 200_000);
    job = sat_search(1, 1, 1'b0);
    job_stage(job);
    edge_reps.delete();
    push_staged(job, EXPECT_MODEL);
    push_edge = apb_cycle + 1;
    drain(1, 100_000);
    check(edge_reps.size() == 1, "reuse job of one cell without exactly one fft_rep_start");
    if (edge_reps.size() > 0) rep_lag = edge_reps[0] - push_edge;
    $display("EDGES  fft_rep_start %0d cycles after the push edge", rep_lag);
    for (int n = -2; n <= 4; n++) abort_replay(n);
    for (int n = 514; n <= 517; n++) abort_replay(n);
    for (int n = 1019; n <= 1027; n++) abort_replay(n);

    // reset on a write request, on the cycle its write reaches the RAM, and
    // at the end of the capture
    reset_at_take(MID_WRITE, 0);
    reset_at_take(MID_WRITE, 1);
    reset_at_take(LAST_TAKE, 0);
    reset_at_take(LAST_TAKE, 1);

    scoreboard_empty("at the end");
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "top_abort": test_abort();
      "top_abort_push": test_abort_push();
      "top_abort_units": test_abort_units();
      "top_abort_take": test_abort_take();
      "top_queue": test_queue();
      "top_apb_random": test_apb_random();
      "top_apb_random_2": test_apb_random();
      "top_reset": test_reset();
      "top_regs_header": test_regs_header();
      "top_capture_edges": test_capture_edges();
      default: super.run(name);
    endcase
  endtask

endclass
