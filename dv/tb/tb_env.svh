// =============================================================================
// tb_env.svh : APB requester, scoreboard and model hooks
// =============================================================================

class tb_env;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function void check(bit ok, string what);
    check_count++;
    if (!ok) begin
      error_count++;
      $display("ERROR  cycle %0d  %s", cycle, what);
    end
  endfunction

  function void check_eq(string what, longint seen, longint expected);
    check(seen == expected, $sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  function void note(string what);
    $display("NOTE   cycle %0d  %s", cycle, what);
  endfunction

  function bit history_has(longint count);
    return count >= longint'(fe_first) && count < longint'(fe_next) &&
        longint'(fe_next) - count <= HIST_SIZE;
  endfunction

  function int history_at(longint count);
    logic [47:0] index = count;
    return int'(history[index[HIST_AW-1:0]]);
  endfunction

  // ---------------------------------------------------------------------------
  // Drive timing and reset
  // ---------------------------------------------------------------------------
  // Inputs change 1 ns after the edge, so the block takes them on the next one.
  task drive_edge();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // Reset also forgets every pending job and the capture.
  task reset_dut(int cycles);
    drive_edge();
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    scoreboard_clear();
  endtask

  // ---------------------------------------------------------------------------
  // APB3 requester
  // ---------------------------------------------------------------------------
  int            apb_waits;
  logic   [47:0] apb_fe_next;
  longint        apb_cycle;

  function bit is_res_addr(logic [11:0] addr);
    return addr >= GA_REG_RES_INFO && addr <= GA_REG_RES_POP && addr[1:0] == 2'b00;
  endfunction

  // The transfer ends on the edge after the last access cycle; apb_fe_next and
  // apb_cycle are taken just before that edge.
  task apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                  output logic [31:0] rdata, output bit err);
    int waits = 0;

    drive_edge();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : rng.next();

    drive_edge();
    penable = 1'b1;

    forever begin
      @(negedge clk);
      if (pready) break;
      waits++;
      if (waits > APB_WAIT_LIMIT) begin
        error_count++;
        $display("ERROR  cycle %0d  APB access to 0x%03h never completed", cycle, addr);
        finish_test();
      end
    end
    rdata = prdata;
    err = pslverr;
    apb_fe_next = fe_next;
    apb_cycle = cycle;

    drive_edge();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = rng.next() % 2;
    paddr = rng.next();
    pwdata = rng.next();

    apb_waits = waits;
    if (!write && is_res_addr(addr))
      check(waits <= RES_WAIT_MAX, $sformatf("read of 0x%03h took %0d wait states", addr, waits));
    else check(waits == 0, $sformatf("access to 0x%03h took %0d wait states", addr, waits));
  endtask

  task apb_write(input logic [11:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused, err);
  endtask

  task apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    apb_access(1'b0, addr, 32'd0, data, err);
  endtask

  // Accesses that must not be refused
  task reg_write(input logic [11:0] addr, input logic [31:0] data);
    bit err;
    apb_write(addr, data, err);
    check(!err, $sformatf("write of 0x%08h to 0x%03h gave pslverr", data, addr));
  endtask

  task reg_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_read(addr, data, err);
    check(!err, $sformatf("read of 0x%03h gave pslverr", addr));
  endtask

  task wait_irq(longint limit);
    longint start = cycle;
    do begin
      @(negedge clk);
      if (cycle - start > limit) begin
        error_count++;
        $display("ERROR  cycle %0d  no irq within %0d cycles", cycle, limit);
        finish_test();
      end
    end while (!irq);
  endtask

  // ---------------------------------------------------------------------------
  // Front end set-up
  // ---------------------------------------------------------------------------
  // Shadow of the front end registers, handed to the model at each capture.
  logic   [31:0] fe_if_reg     = 32'd0;
  logic   [31:0] fe_offset_reg = 32'd0;
  logic   [31:0] fe_dec_reg    = GA_DEC_STEP_RST;
  logic   [31:0] fe_quant_reg  = {22'd0, GA_QTHR_RST};
  longint        fe_base       = 0;

  function logic [31:0] if_step(real if_hz);
    return 32'(longint'(if_hz * TWO_32 / FS_PORT));
  endfunction

  function logic [31:0] carrier_word(real doppler_hz);
    return 32'(longint'(doppler_hz * TWO_32 / FS_CAP));
  endfunction

  task fe_program(logic [31:0] if_word, logic [31:0] offset, logic [31:0] dec, logic [31:0] quant);
    reg_write(GA_REG_FE_IF, if_word);
    reg_write(GA_REG_FE_OFFSET, offset);
    reg_write(GA_REG_FE_DEC, dec);
    reg_write(GA_REG_FE_QUANT, quant);
    fe_if_reg = if_word;
    fe_offset_reg = offset;
    fe_dec_reg = dec;
    fe_quant_reg = quant;
  endtask

  // Start the generator with its sample 0 at count fe_base.
  task signal_begin(int seed, real if_hz, real sigma);
    ga_sig_init(seed, if_hz, sigma);
    fe_base  = {16'(rng.next()), rng.next()};
    fe_base  = fe_base & 48'h7FFF_FFFF_FFFF;
    fe_next  = fe_base;
    fe_first = fe_base;
  endtask

  // ---------------------------------------------------------------------------
  // Jobs and scoreboard
  // ---------------------------------------------------------------------------
  job_t   sb_jobs     [$];
  bit     sb_cap_valid     = 1'b0;
  int     sb_cap_len       = 0;
  longint sb_cap_tag       = 0;
  longint sb_last_tag      = -1;
  int     sb_results       = 0;
  res_t   sb_seen     [$];

  function void scoreboard_clear();
    sb_jobs.delete();
    sb_cap_valid = 1'b0;
    sb_cap_len   = 0;
  endfunction

  function job_t job_new(int prn, logic [31:0] dopp, int bin_count, int len, int thresh,
                         bit capture);
    job_t job;
    job.prn = prn;
    job.g2 = ga_mdl_g2_for_prn(prn);
    job.dopp = dopp;
    job.bin_count = bin_count;
    job.len = len;
    job.thresh = thresh;
    job.capture = capture;
    job.check_tag = 1'b0;
    job.truth_phase = -1.0;
    job.truth_doppler = 0.0;
    job.truth_bin = -1;
    return job;
  endfunction

  task job_stage(job_t job);
    reg_write(GA_REG_JOB_CODE, {6'd0, 10'(job.g2), 8'd0, 8'(job.prn)});
    reg_write(GA_REG_JOB_DOPP, job.dopp);
    reg_write(GA_REG_JOB_SEARCH, {
              7'd0, job.capture, 8'(job.thresh), 4'd0, 4'(job.len), 2'd0, 6'(job.bin_count)});
  endtask

  task job_push(job_t job);
    job_stage(job);
    job_push_staged(job);
  endtask

  // Push of a job already in the staging registers
  task job_push_staged(job_t job);
    bit err;
    apb_write(GA_REG_JOB_PUSH, rng.next(), err);
    check(!err, $sformatf("push of PRN %0d was refused", job.prn));
    job.fe_at_push = apb_fe_next;
    job.cycle_at_push = apb_cycle;
    if (!err) sb_jobs.push_back(job);
  endtask

  task result_read(output res_t res);
    reg_read(GA_REG_RES_INFO, res.info);
    res.cycle = apb_cycle;
    reg_read(GA_REG_RES_PHASE, res.phase);
    reg_read(GA_REG_RES_PEAK1, res.peak1);
    reg_read(GA_REG_RES_PEAK2, res.peak2);
    reg_read(GA_REG_RES_TAG_LO, res.tag_lo);
    reg_read(GA_REG_RES_TAG_HI, res.tag_hi);
  endtask

  // Replays the port samples from the tag into the model's own capture.
  task model_capture(longint tag, int len);
    int done = 0;
    longint count = tag;
    ga_mdl_fe_config(fe_if_reg, fe_offset_reg, fe_dec_reg, fe_quant_reg);
    ga_mdl_capture_begin(len);
    while (!done) begin
      if (!history_has(count)) begin
        check(0, $sformatf(
              "capture at tag 0x%0h needs sample 0x%0h, which was never driven", tag, count));
        return;
      end
      ga_mdl_port_sample(history_at(count));
      count++;
      done = ga_mdl_capture_done();
    end
    note($sformatf(
         "model capture of %0d ms used %0d port samples from tag 0x%0h", len, count - tag, tag));
  endtask

  // Compares one result against the head job and the model.
  task result_check(res_t res);
    job_t   job;
    longint tag = {res.tag_hi[15:0], res.tag_lo};
    int     status = res.info[1:0];
    int     detect = res.info[2];
    int     prn = res.info[15:8];
    int     bin = res.info[21:16];
    int     exponent = res.info[30:24];
    int     phase = res.phase[10:0];
    int     peak1 = res.peak1[17:0];
    int     peak2 = res.peak2[17:0];
    bit     expect_ok;
    int m_detect, m_bin, m_phase, m_peak1, m_peak2, m_exp, m_status;
    string who;

    if (sb_jobs.size() == 0) begin
      check(0, "result without a pending job");
      return;
    end
    job = sb_jobs.pop_front();
    sb_results++;
    sb_seen.push_back(res);
    who = $sformatf("result %0d (PRN %0d)", sb_results, job.prn);

    check_eq({who, " reserved bits of RES_INFO"}, res.info & 32'h80C0_00F8, 0);
    check_eq({who, " reserved bits of RES_PHASE"}, res.phase & 32'hFFFF_F800, 0);
    check_eq({who, " reserved bits of RES_PEAK1"}, res.peak1 & 32'hFFFC_0000, 0);
    check_eq({who, " reserved bits of RES_PEAK2"}, res.peak2 & 32'hFFFC_0000, 0);
    check_eq({who, " reserved bits of RES_TAG_HI"}, res.tag_hi & 32'hFFFF_0000, 0);
    check_eq({who, " PRN"}, prn, job.prn);

    if (job.capture) begin
      expect_ok = 1'b1;
      if (job.check_tag) begin
        note($sformatf("tag is %0d samples after the push", tag - job.fe_at_push));
        check(tag >= job.fe_at_push && tag <= job.fe_at_push + TAG_SLACK, $sformatf(
              "%s tag 0x%0h outside 0x%0h .. 0x%0h (next sample at the push)",
              who,
              tag,
              job.fe_at_push,
              job.fe_at_push + TAG_SLACK
              ));
      end
      check(tag > sb_last_tag, $sformatf(
            "%s tag 0x%0h not after the previous capture 0x%0h", who, tag, sb_last_tag));
      sb_cap_valid = 1'b1;
      sb_cap_len   = job.len;
      sb_cap_tag   = tag;
      sb_last_tag  = tag;
      model_capture(tag, job.len);
    end else begin
      expect_ok = sb_cap_valid && sb_cap_len >= job.len;
      if (expect_ok) check_eq({who, " tag of the reused capture"}, tag, sb_cap_tag);
    end

    if (!expect_ok) begin
      check_eq({who, " status"}, status, GA_ST_NO_CAPTURE);
      check_eq({who, " DETECT"}, detect, 0);
      check_eq({who, " BIN"}, bin, 0);
      check_eq({who, " EXP"}, exponent, 0);
      check_eq({who, " PHASE"}, phase, 0);
      check_eq({who, " PEAK1"}, peak1, 0);
      check_eq({who, " PEAK2"}, peak2, 0);
      check_eq({who, " TAG"}, tag, 0);
      $display("RESULT %0d  PRN %0d  NO_CAPTURE", sb_results, job.prn);
      return;
    end

    m_status = ga_mdl_job(0, job.g2, job.dopp, job.bin_count, job.len, job.thresh);
    ga_mdl_result(m_detect, m_bin, m_phase, m_peak1, m_peak2, m_exp);
    check_eq({who, " model status"}, m_status, GA_ST_OK);
    check_eq({who, " status"}, status, GA_ST_OK);
    check_eq({who, " DETECT"}, detect, m_detect);
    check_eq({who, " BIN"}, bin, m_bin);
    check_eq({who, " PHASE"}, phase, m_phase);
    check_eq({who, " PEAK1"}, peak1, m_peak1);
    check_eq({who, " PEAK2"}, peak2, m_peak2);
    check_eq({who, " EXP"}, exponent, m_exp);
    check(bin < job.bin_count, $sformatf("%s BIN %0d not below BINS %0d", who, bin, job.bin_count));
    check(peak2 <= peak1, $sformatf("%s PEAK2 %0d above PEAK1 %0d", who, peak2, peak1));

    $display(
        "RESULT %0d  PRN %0d  detect %0d  bin %0d  phase %0d  peak1 %0d  peak2 %0d  exp %0d  tag 0x%0h",
        sb_results, job.prn, detect, bin, phase, peak1, peak2, exponent, tag);
    $display("MODEL  %0d  PRN %0d  detect %0d  bin %0d  phase %0d  peak1 %0d  peak2 %0d  exp %0d",
             sb_results, job.prn, m_detect, m_bin, m_phase, m_peak1, m_peak2, m_exp);

    if (job.truth_bin >= 0) check_eq({who, " BIN against the generator"}, bin, job.truth_bin);
    if (job.truth_phase >= 0.0) begin
      real truth = truth_phase_at(job.truth_phase, job.truth_doppler, tag);
      real offset = circular_distance(real'(phase), truth);
      check(offset <= 1.0, $sformatf(
            "%s PHASE %0d is %.2f samples from the generator's %.2f", who, phase, offset, truth));
    end
  endtask

  // Code phase at the capture's sample 0, in captured samples. The generator
  // starts code epoch 0 at phase_samples / 2.048 MHz and runs the code at
  // 1.023 MHz scaled by the Doppler, which moves the phase by up to 0.2
  // samples over 30 ms. A captured sample is the mean of its window while a
  // code sample holds the chip at the start of its interval, so the peak
  // falls half a sample before the epoch.
  function real truth_phase_at(real phase_samples, real doppler_hz, longint tag);
    real chip_rate = 1.023e6 * (1.0 + doppler_hz / 1575.42e6);
    real start = real'(tag - fe_base) / FS_PORT;
    real chips = (start - phase_samples / FS_CAP) * chip_rate;
    real ahead = 1023.0 - (chips - 1023.0 * $floor(chips / 1023.0));
    real cap = ahead / chip_rate * FS_CAP - 0.5;
    return cap - 2048.0 * $floor(cap / 2048.0);
  endfunction

  function real circular_distance(real a, real b);
    real d = a - b;
    d = d - 2048.0 * $floor(d / 2048.0);
    return d > 1024.0 ? 2048.0 - d : d;
  endfunction

  task result_pop();
    bit err;
    apb_write(GA_REG_RES_POP, rng.next(), err);
    check(!err, "RES_POP with a result present gave pslverr");
  endtask

  // Waits for count results, checks and pops each. RES_INFO is polled at
  // random gaps as well as irq, so the task also works with the interrupt
  // disabled and some polls meet the result write. A present result never
  // reads as zero because every job carries a PRN label above zero.
  task results_collect(int count, longint limit);
    logic   [31:0] status;
    logic   [31:0] polled;
    res_t          res;
    int            got = 0;
    int            idle;
    int            pause;
    longint        progress = cycle;
    while (got < count) begin
      reg_read(GA_REG_RES_INFO, polled);
      if (polled != 0) begin
        reg_read(GA_REG_STATUS, status);
        check(status[16:12] != 0, $sformatf("RES_INFO 0x%08h with STATUS.RESULTS 0", polled));
        result_read(res);
        check_eq("RES_INFO of the poll against the head result", res.info, polled);
        result_check(res);
        result_pop();
        got++;
        progress = cycle;
      end else begin
        idle  = 0;
        pause = rng.range(0, 15);
        while (!irq && idle < pause) begin
          @(negedge clk);
          idle++;
        end
        if (irq) reg_write(GA_REG_IRQ_STATUS, 32'd1 << GA_IRQ_RESULT);
        if (cycle - progress > limit) begin
          error_count++;
          $display("ERROR  cycle %0d  %0d of %0d results within %0d cycles", cycle, got, count,
                   limit);
          finish_test();
        end
      end
    end
  endtask

endclass
