// =============================================================================
// tb_tests_search.svh : search, budget and corner-case tests
// =============================================================================

`include "ga_model_dpi_ext.svh"

// Instance whose accumulator is probed. The four-instance top sets its own.
`ifndef TB_DUT
`define TB_DUT dut
`endif

class tb_tests_search extends tb_tests;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer LANE_MAX       = 4;
  localparam integer SWEEP_JOBS     = 8;
  localparam integer SWEEP_BINS     = 41;
  localparam integer CELL_BUDGET    = 24_576;
  localparam integer THRESH_NORMAL  = 8'h20;
  localparam integer THRESH_MAX     = 255;
  localparam integer ACC_ROWS       = 512;
  localparam integer ACC_PER_ROW    = 4;
  localparam integer ACC_BINS       = 3;
  localparam integer ACC_LEN        = 4;
  localparam real    IF_HZ          = 2.5e5;
  localparam real    CN0_SEARCH     = 48.0;
  localparam real    SATURATE_SIGMA = 1.0e12;
  localparam real    SATURATE_CN0   = 250.0;
  localparam logic [31:0] DEC_LONGEST = 32'h0AAA_AAAB;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Each instance on the bus gets its own scoreboard object. Accesses made
  // through a lane go to the instance chosen last with lane_select.
  // verilog_format: off
  tb_tests_search lanes[$];
  int             lane_expect[LANE_MAX];
  longint         arrival[LANE_MAX][GA_RESULT_DEPTH+1];
  // verilog_format: on

  virtual function int lane_count();
    return 1;
  endfunction

  virtual function void lane_select(int index);
  endfunction

  virtual function bit lane_irq(int index);
    return irq;
  endfunction

  function void lanes_build(int count);
    tb_tests_search lane;
    lanes.delete();
    for (int i = 0; i < count; i++) begin
      lane = new();
      lane.fe_base = fe_base;
      lanes.push_back(lane);
      lane_expect[i] = 0;
    end
  endfunction

  task lanes_program(logic [31:0] if_word);
    foreach (lanes[i]) begin
      lane_select(i);
      lanes[i].fe_program(if_word, 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
      lanes[i].reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);
    end
  endtask

  // Waits until every lane holds lane_expect results. The RESULT interrupt
  // of each lane is cleared as soon as it is seen, so arrival[lane][n] is
  // the cycle at which irq showed result n, within the few cycles of the
  // clearing access when two results land close together.
  task lanes_wait(longint limit);
    int            seen          [LANE_MAX];
    logic   [31:0] status;
    int            results;
    longint        seen_cycle;
    longint        start = cycle;
    bit            waiting;

    foreach (seen[i]) seen[i] = 0;
    forever begin
      waiting = 1'b0;
      foreach (lanes[i]) if (seen[i] < lane_expect[i]) waiting = 1'b1;
      if (!waiting) break;

      @(negedge clk);
      foreach (lanes[i]) begin
        if (!lane_irq(i)) continue;
        seen_cycle = cycle;
        lane_select(i);
        lanes[i].reg_write(GA_REG_IRQ_STATUS, IRQ_RESULT_BIT);
        lanes[i].reg_read(GA_REG_STATUS, status);
        results = status[16:12];
        check(results <= lane_expect[i], $sformatf(
              "lane %0d holds %0d results, %0d expected", i, results, lane_expect[i]));
        for (int n = seen[i] + 1; n <= results && n <= GA_RESULT_DEPTH; n++) begin
          arrival[i][n] = seen_cycle;
        end
        if (results > seen[i]) seen[i] = results;
      end

      if (cycle - start > limit) begin
        error_count++;
        $display("ERROR  cycle %0d  lanes still short of results after %0d cycles", cycle, limit);
        foreach (lanes[i]) begin
          $display("ERROR  lane %0d  %0d of %0d results", i, seen[i], lane_expect[i]);
        end
        finish_test();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function sat_t sat_make(int prn, real doppler_hz, real phase_samples, real cn0);
    sat_t sat;
    sat.prn = prn;
    sat.doppler_hz = doppler_hz;
    sat.phase_samples = phase_samples;
    sat.cn0 = cn0;
    return sat;
  endfunction

  function int prn_other(int taken[$]);
    int prn;
    do prn = rng.range(1, 32); while (prn inside {taken});
    return prn;
  endfunction

  // Restarts the generator at the next count, so fe_count runs on without a
  // jump and the sample history stays valid.
  task signal_restart(int seed, real if_hz, real sigma);
    ga_sig_init(seed, if_hz, sigma);
    fe_base = fe_next;
  endtask

  // Captures pushed while the bus is idle all start on the sample returned.
  task samples_resume(int mode, output longint first);
    first   = fe_next;
    fe_mode = mode;
  endtask

  // Every driven sample from first on, masked, equals value.
  function void history_expect(longint first, int mask, int value, string what);
    int     bad = 0;
    longint where = -1;
    for (longint count = first; count < longint'(fe_next); count++) begin
      if ((history_at(count) & mask) != value) begin
        if (where < 0) where = count;
        bad++;
      end
    end
    check(bad == 0 && longint'(fe_next) > first, $sformatf(
          "%s: %0d of %0d port samples differ, first at 0x%0h", what, bad, fe_next - first, where));
  endfunction

  // Checks PEAK1 of the model's last job, which tells whether a case reached
  // the corner it was built for.
  function void model_peak1_expect(int expected, string what);
    int detect, bin, phase, peak1, peak2, exponent;
    ga_mdl_result(detect, bin, phase, peak1, peak2, exponent);
    check_eq({what, " model PEAK1"}, peak1, expected);
  endfunction

  function bit detect_rule(int peak1, int peak2, int thresh);
    return peak1 != 0 && 16 * longint'(peak1) >= longint'(thresh) * longint'(peak2);
  endfunction

  // Checks DETECT of the newest result against the rule of the specification.
  function void detect_expect(int thresh, string what);
    res_t res = sb_seen[$];
    check_eq({what, " DETECT against the ratio rule"}, res.info[2], detect_rule(
             res.peak1[17:0], res.peak2[17:0], thresh));
  endfunction

  // ---------------------------------------------------------------------------
  // top_sweep4, top_sweep4_ci
  // ---------------------------------------------------------------------------
  // Eight jobs of 41 bins at 1 ms per instance, the first capturing. Two of
  // the eight PRNs of each instance are present in the signal.
  function job_t sweep_job(int prn, bit capture, sat_t sats[$]);
    int truth;
    foreach (sats[i]) begin
      if (sats[i].prn != prn) continue;
      truth = SWEEP_BINS / 2 + int'(sats[i].doppler_hz / 500.0);
      return sat_job(sats[i], SWEEP_BINS, 1, THRESH_NORMAL, capture, truth);
    end
    return job_new(prn, 32'd0, SWEEP_BINS, 1, THRESH_NORMAL, capture);
  endfunction

  task test_sweep(int lane_total);
    // verilog_format: off
    sat_t   sats[$];
    longint first_push[LANE_MAX];
    // verilog_format: on

    sat_t          sat;
    longint        span;
    logic   [31:0] status;
    real           per_cell;
    int            cells = SWEEP_JOBS * SWEEP_BINS;

    cycle_limit = 9_000_000;
    if (lane_count() < lane_total) begin
      check(0, $sformatf("the test needs %0d instances, the top has %0d", lane_total, lane_count()
            ));
      return;
    end

    signal_begin(int'(test_seed), IF_HZ, 1.0);
    for (int lane = 0; lane < lane_total; lane++) begin
      sat = sat_draw(SWEEP_JOBS * lane + 1 + rng.range(0, 3), CN0_SEARCH);
      sat.doppler_hz = 500.0 * rng.range(-18, 18);
      sats.push_back(sat);
      sat = sat_draw(SWEEP_JOBS * lane + 5 + rng.range(0, 3), CN0_SEARCH);
      sat.doppler_hz = 500.0 * rng.range(-18, 18);
      sats.push_back(sat);
    end
    foreach (sats[i]) sat_add(sats[i]);

    fe_mode = FE_NOMINAL;
    reset_dut(5);
    lanes_build(lane_total);
    lanes_program(if_step(IF_HZ));

    // queue every job up front
    foreach (lanes[i]) begin
      lane_select(i);
      for (int j = 0; j < SWEEP_JOBS; j++) begin
        lanes[i].job_push(sweep_job(SWEEP_JOBS * i + j + 1, j == 0, sats));
      end
      first_push[i]  = lanes[i].sb_jobs[0].cycle_at_push;
      lane_expect[i] = SWEEP_JOBS;
    end
    lanes_wait(8_800_000);

    // cold-start budget
    foreach (lanes[i]) begin
      span = arrival[i][SWEEP_JOBS] - first_push[i];
      per_cell = real'(span) / real'(cells);
      $display("BUDGET  instance %0d  %0d cycles  %0d cells  %.1f cycles per cell  limit %0d", i,
               span, cells, per_cell, CELL_BUDGET);
      check(per_cell <= real'(CELL_BUDGET), $sformatf(
            "instance %0d took %.1f cycles per cell, limit %0d", i, per_cell, CELL_BUDGET));
    end

    // results in job order, model from each instance's own capture
    foreach (lanes[i]) begin
      lane_select(i);
      lanes[i].results_collect(SWEEP_JOBS, 20_000);
      status = status_word(0, 1, 1, 0, 0);
      lanes[i].status_expect($sformatf("of instance %0d at the end", i), status);
    end
  endtask

  // ---------------------------------------------------------------------------
  // top_four_same
  // ---------------------------------------------------------------------------
  // Every instance runs jobs A and B on one capture that starts on the same
  // sample. Instance 2 first ends a job without a capture, and instances 1
  // and 3 run a job between A and B, so B runs at a different time there.
  function bit result_same(res_t a, res_t b);
    return a.info == b.info && a.phase == b.phase && a.peak1 == b.peak1 && a.peak2 == b.peak2 &&
        a.tag_lo == b.tag_lo && a.tag_hi == b.tag_hi;
  endfunction

  task test_four_same();
    sat_t   sat_a;
    sat_t   sat_b;
    job_t   job_a;
    job_t   job_b;
    // verilog_format: off
    int     taken[$];
    int     index_a[LANE_MAX];
    int     index_b[LANE_MAX];
    // verilog_format: on

    longint first;
    longint tag;
    res_t   ref_a;
    res_t   ref_b;
    res_t   res;

    cycle_limit = 1_500_000;
    if (lane_count() < LANE_MAX) begin
      check(0, $sformatf("the test needs %0d instances, the top has %0d", LANE_MAX, lane_count()));
      return;
    end

    signal_begin(int'(test_seed), IF_HZ, 1.0);
    sat_a = sat_draw(rng.range(1, 32), 47.0);
    taken.push_back(sat_a.prn);
    sat_b = sat_draw(prn_other(taken), 47.0);
    taken.push_back(sat_b.prn);
    sat_add(sat_a);
    sat_add(sat_b);

    fe_mode = FE_OFF;
    reset_dut(5);
    lanes_build(LANE_MAX);
    lanes_program(if_step(IF_HZ));

    job_a = sat_job(sat_a, 5, 2, THRESH_NORMAL, 1'b1, 2);
    job_b = sat_job(sat_b, 3, 2, THRESH_NORMAL, 1'b0, 1);
    foreach (lanes[i]) begin
      lane_select(i);
      if (i == 2) lanes[i].job_push(job_new(prn_other(taken), 32'd0, 1, 1, THRESH_NORMAL, 1'b0));
      index_a[i] = lanes[i].sb_jobs.size();
      lanes[i].job_push(job_a);
      if (i == 1) lanes[i].job_push(sat_job(sat_b, 7, 1, THRESH_NORMAL, 1'b0, 3));
      if (i == 3)
        lanes[i].job_push(job_new(prn_other(taken), carrier_word(-2000.0), 4, 2, 8'h18, 1'b0));
      index_b[i] = lanes[i].sb_jobs.size();
      lanes[i].job_push(job_b);
      lane_expect[i] = lanes[i].sb_jobs.size();
    end

    samples_resume(FE_NOMINAL, first);
    lanes_wait(1_400_000);
    foreach (lanes[i]) begin
      lane_select(i);
      lanes[i].results_collect(lane_expect[i], 20_000);
    end

    // identical results on every instance
    ref_a = lanes[0].sb_seen[index_a[0]];
    ref_b = lanes[0].sb_seen[index_b[0]];
    foreach (lanes[i]) begin
      res = lanes[i].sb_seen[index_a[i]];
      tag = {res.tag_hi[15:0], res.tag_lo};
      check_eq($sformatf("instance %0d tag of job A against the first sample", i), tag, first);
      check(result_same(res, ref_a), $sformatf(
            "instance %0d result of job A differs from instance 0", i));
      res = lanes[i].sb_seen[index_b[i]];
      check(result_same(res, ref_b), $sformatf(
            "instance %0d result of job B differs from instance 0", i));
      $display("TIMING  instance %0d  job B result at cycle %0d", i, arrival[i][index_b[i]+1]);
    end

    // the schedules really differ
    check(arrival[1][index_b[1]+1] > arrival[0][index_b[0]+1] + 100_000,
          "job B of instance 1 did not finish later than on instance 0");
    check(arrival[3][index_b[3]+1] > arrival[0][index_b[0]+1] + 100_000,
          "job B of instance 3 did not finish later than on instance 0");
  endtask

  // ---------------------------------------------------------------------------
  // top_corner_signal
  // ---------------------------------------------------------------------------
  // Rescans the best bin of the newest result from the model's accumulator
  // with the circular exclusion. The peak must sit within GA_EXCL of the
  // wrap, and a scan with a plain linear distance must give another PEAK2,
  // or the case would not tell a wrapping exclusion from a broken one.
  function void wrap_check(int len, string what);
    res_t res = sb_seen[$];
    int   bin = res.info[21:16];
    int   word;
    int   phase1 = -1;
    int   peak1 = -1;
    int   peak2 = -1;
    int   linear2 = -1;
    int   distance;

    for (int n = 0; n < GA_N; n++) begin
      word = ga_mdl_acc_word(bin, len - 1, n);
      if (word > peak1) begin
        peak1  = word;
        phase1 = n;
      end
    end
    check(peak1 >= 0, {what, " model accumulator not kept"});
    for (int n = 0; n < GA_N; n++) begin
      word = ga_mdl_acc_word(bin, len - 1, n);
      distance = n > phase1 ? n - phase1 : phase1 - n;
      if (distance > GA_EXCL && word > linear2) linear2 = word;
      if (distance > GA_N / 2) distance = GA_N - distance;
      if (distance > GA_EXCL && word > peak2) peak2 = word;
    end

    check_eq({what, " PHASE against the rescan"}, res.phase[10:0], phase1);
    check_eq({what, " PEAK1 against the rescan"}, res.peak1[17:0], peak1);
    check_eq({what, " PEAK2 against the rescan"}, res.peak2[17:0], peak2);
    check(phase1 < GA_EXCL || phase1 > GA_N - 1 - GA_EXCL, $sformatf(
          "%s peak at %0d, the exclusion range does not wrap", what, phase1));
    check(linear2 != peak2, $sformatf(
          "%s PEAK2 %0d is also found without the wrap, the case is blind", what, peak2));
    note($sformatf(
         "%s phase %0d  peak1 %0d  peak2 %0d  linear peak2 %0d", what, phase1, peak1, peak2, linear2
         ));
  endfunction

  // Doppler halfway between bins low and low + 1: either is right against
  // the signal, and the bin reported is the one with the larger
  // exponent-aligned first peak in the model's per-bin results.
  function void between_check(int low, string what);
    res_t res = sb_seen[$];
    int   bin = res.info[21:16];
    int phase, peak1_low, peak2, exp_low, peak1_high, exp_high;
    real aligned_low, aligned_high;

    ga_mdl_bin_result(low, phase, peak1_low, peak2, exp_low);
    ga_mdl_bin_result(low + 1, phase, peak1_high, peak2, exp_high);
    aligned_low  = real'(peak1_low) * (2.0 ** exp_low);
    aligned_high = real'(peak1_high) * (2.0 ** exp_high);
    check(bin == low || bin == low + 1, $sformatf(
          "%s BIN %0d is neither neighbour %0d nor %0d", what, bin, low, low + 1));
    check_eq({what, " BIN against the aligned first peaks"}, bin,
             aligned_high > aligned_low ? low + 1 : low);
    note($sformatf("%s bin %0d  aligned peaks %.4g and %.4g", what, bin, aligned_low, aligned_high
         ));
  endfunction

  task test_corner_signal();
    sat_t   sat_zero;
    sat_t   sat_last;
    sat_t   sat_flip;
    sat_t   sat_half;
    sat_t   sat_low;
    sat_t   sat_high;
    int     taken    [$];

    job_t   job;
    longint first;
    longint tag;
    real    half_hz;

    cycle_limit = 5_000_000;
    signal_begin(int'(test_seed), IF_HZ, 1.0);
    repeat (6) taken.push_back(prn_other(taken));

    // a code epoch starts at 0.5 samples, so the peak falls on sample 0
    sat_zero = sat_make(taken[0], 1000.0, 0.5, 50.0);
    sat_last = sat_make(taken[1], -1500.0, 2047.5, 50.0);
    sat_flip = sat_make(taken[2], 2500.0, real'(rng.range(100, 1900)) + 0.25, 47.0);
    half_hz  = 500.0 * rng.range(-6, 6) + 250.0;
    sat_half = sat_make(taken[3], half_hz, real'(rng.range(100, 1900)) + 0.75, 50.0);
    sat_low  = sat_make(taken[4], -10_000.0, real'(rng.range(0, 2047)) + 0.5, 50.0);
    sat_high = sat_make(taken[5], 10_000.0, real'(rng.range(0, 2047)) + 0.5, 50.0);
    sat_add(sat_zero);
    sat_add(sat_last);
    ga_sig_add(ga_mdl_g2_for_prn(sat_flip.prn), sat_flip.doppler_hz, sat_flip.phase_samples,
               sat_flip.cn0, 3);
    note($sformatf(
         "satellite PRN %0d  doppler %.1f Hz  phase %.2f samples  navigation flip at ms 3",
         sat_flip.prn,
         sat_flip.doppler_hz,
         sat_flip.phase_samples
         ));
    sat_add(sat_half);
    sat_add(sat_low);
    sat_add(sat_high);

    fe_mode = FE_OFF;
    reset_dut(5);
    fe_program(if_step(IF_HZ), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);
    ga_mdl_keep_acc(1);

    // navigation bit flip inside an 8 ms integration, which also captures
    job_push(sat_job(sat_flip, 3, 8, THRESH_NORMAL, 1'b1, 1));

    // code phase at both ends of the range
    job_push(sat_job(sat_zero, 3, 2, THRESH_NORMAL, 1'b0, 1));
    job_push(sat_job(sat_last, 3, 2, THRESH_NORMAL, 1'b0, 1));

    // Doppler halfway between bins 2 and 3
    for (int len = 1; len <= 8; len += 7) begin
      job = job_new(sat_half.prn, carrier_word(half_hz - 250.0), 4, len, THRESH_NORMAL, 1'b0);
      job.truth_phase = sat_half.phase_samples;
      job.truth_doppler = sat_half.doppler_hz;
      job_push(job);
    end

    // both ends of 41 bins centred on zero
    job_push(sat_job(sat_low, 41, 1, THRESH_NORMAL, 1'b0, 0));
    job_push(sat_job(sat_high, 41, 1, THRESH_NORMAL, 1'b0, 40));

    samples_resume(FE_NOMINAL, first);

    results_collect(1, 1_500_000);
    tag = {sb_seen[$].tag_hi[15:0], sb_seen[$].tag_lo};
    check_eq("tag of the capture against the first sample", tag, first);
    results_collect(1, 200_000);
    wrap_check(2, "code phase 0");
    results_collect(1, 200_000);
    wrap_check(2, "code phase 2047");
    results_collect(1, 200_000);
    between_check(2, "Doppler between bins at 1 ms");
    results_collect(1, 800_000);
    between_check(2, "Doppler between bins at 8 ms");
    results_collect(2, 1_000_000);
    status_expect("at the end", status_word(0, 1, 8, 0, 0));
    ga_mdl_keep_acc(0);
  endtask

  // ---------------------------------------------------------------------------
  // top_corner_levels
  // ---------------------------------------------------------------------------
  // G2 state whose stored code spectrum is zero at position 0. Against a
  // constant capture at carrier word 0 every correlation output is then zero.
  function int flat_code_g2();
    for (int g2 = 1; g2 < 1024; g2++) begin
      ga_mdl_code_program(g2);
      if (ga_mdl_code_cs(0) == 0) return g2;
    end
    return -1;
  endfunction

  task test_corner_levels();
    int     taken   [$];

    job_t   job;
    int     g2_flat;
    longint first;
    sat_t   sat;

    cycle_limit = 5_000_000;
    repeat (4) taken.push_back(prn_other(taken));

    // all-zero port input: every sample is +1 +j1
    signal_begin(int'(test_seed), 0.0, 0.0);
    fe_mode = FE_OFF;
    reset_dut(5);
    fe_program(if_step(0.0), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    g2_flat = flat_code_g2();
    check(g2_flat > 0, "no G2 state with a zero code spectrum at position 0");
    note($sformatf("G2_INIT 0x%03h has a zero code spectrum at position 0", g2_flat));
    job = job_new(taken[0], 32'd0, 1, 1, 0, 1'b1);
    job.g2 = g2_flat;
    job_push(job);
    job_push(job_new(taken[1], 32'd0, 3, 1, 0, 1'b0));
    job_push(job_new(taken[1], 32'd0, 3, 1, THRESH_MAX, 1'b0));
    samples_resume(FE_NOMINAL, first);

    results_collect(1, 200_000);
    model_peak1_expect(0, "flat code on a constant capture");
    detect_expect(0, "flat code at THRESH 0");
    results_collect(1, 200_000);
    check(sb_seen[$].peak1 != 0, "PEAK1 zero on the all-zero input with a PRN code");
    detect_expect(0, "all-zero input at THRESH 0");
    results_collect(1, 200_000);
    detect_expect(THRESH_MAX, "all-zero input at THRESH 255");
    history_expect(first, 4'hF, 4'h0, "all-zero input");

    // saturated noise: every sample +3 or -3
    fe_mode = FE_OFF;
    signal_restart(int'(test_seed) + 1, 0.0, SATURATE_SIGMA);
    fe_program(if_step(IF_HZ), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    job_push(job_new(taken[2], carrier_word(1500.0), 3, 8, 0, 1'b1));
    job_push(job_new(taken[3], carrier_word(-500.0), 3, 8, THRESH_MAX, 1'b0));
    samples_resume(FE_NOMINAL, first);
    results_collect(1, 1_500_000);
    detect_expect(0, "saturated noise at THRESH 0");
    results_collect(1, 800_000);
    detect_expect(THRESH_MAX, "saturated noise at THRESH 255");
    history_expect(first, 4'h5, 4'h5, "saturated noise");

    // saturated signal, the largest correlation the port can carry
    fe_mode = FE_OFF;
    signal_restart(int'(test_seed) + 2, IF_HZ, 0.0);
    sat =
        sat_make(taken[0], 500.0 * rng.range(-8, 8), real'(rng.range(0, 2047)) + 0.5, SATURATE_CN0);
    sat_add(sat);
    job_push(sat_job(sat, 3, 8, THRESH_MAX, 1'b1, 1));
    job_push(sat_job(sat, 3, 8, 0, 1'b0, 2));
    samples_resume(FE_NOMINAL, first);
    results_collect(1, 1_500_000);
    detect_expect(THRESH_MAX, "saturated signal at THRESH 255");
    results_collect(1, 800_000);
    detect_expect(0, "saturated signal at THRESH 0");
    history_expect(first, 4'h5, 4'h5, "saturated signal");

    // saturated noise through the longest decimation window
    fe_mode = FE_OFF;
    signal_restart(int'(test_seed) + 3, 0.0, SATURATE_SIGMA);
    fe_program(if_step(0.0), 32'd0, DEC_LONGEST, {22'd0, GA_QTHR_RST});
    job_push(job_new(taken[1], 32'd0, 1, 1, 0, 1'b1));
    samples_resume(FE_EVERY, first);
    results_collect(1, 200_000);
    detect_expect(0, "saturated noise in 24-sample windows");
    history_expect(first, 4'h5, 4'h5, "saturated noise in 24-sample windows");

    check_eq("model overflow count", ga_mdl_overflows(), 0);
    status_expect("at the end", status_word(0, 1, 1, 0, 0));
  endtask

  // ---------------------------------------------------------------------------
  // top_bins_1ms, top_bins_8ms
  // ---------------------------------------------------------------------------
  // Bin counts at both ends of the range, even and odd, with the signal in
  // an edge bin where the count allows.
  task test_bins(int len);
    int counts[5] = '{1, 2, 3, 40, 41};
    int truth[5] = '{0, 1, 0, 39, 0};
    sat_t sat;
    int cells = 0;

    foreach (counts[i]) cells += counts[i] * len;
    cycle_limit = 200_000 + 80_000 * len + 24_000 * cells;
    signal_begin(int'(test_seed), IF_HZ, 1.0);
    sat = sat_draw(rng.range(1, 32), len == 1 ? CN0_SEARCH : 44.0);
    sat_add(sat);
    fe_mode = FE_NOMINAL;
    reset_dut(5);
    fe_program(if_step(IF_HZ), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    foreach (counts[i]) job_push(sat_job(sat, counts[i], len, THRESH_NORMAL, i == 0, truth[i]));
    results_collect($size(counts), 24_000 * 41 * len + 100_000);
    status_expect("at the end", status_word(0, 1, len, 0, 0));
  endtask

  // ---------------------------------------------------------------------------
  // top_acc_words
  // ---------------------------------------------------------------------------
  // Compares the accumulator RAM and exponent with the model's snapshot
  // after one millisecond of one bin.
  function void acc_compare(int bin, int ms);
    logic [GA_ACC_ROW_W-1:0] row;
    int expected, seen, bad = 0, index = -1, bad_expected = 0, bad_seen = 0;

    for (int r = 0; r < ACC_ROWS; r++) begin
      row = `TB_DUT.u_corr_acc.u_ram.ram_mem[r];
      for (int i = 0; i < ACC_PER_ROW; i++) begin
        seen = int'(row[GA_ACC_W*i+:GA_ACC_W]);
        expected = ga_mdl_acc_word(bin, ms, ACC_PER_ROW * r + i);
        if (seen != expected) begin
          if (bad == 0) begin
            index = ACC_PER_ROW * r + i;
            bad_expected = expected;
            bad_seen = seen;
          end
          bad++;
        end
      end
    end
    check(bad == 0, $sformatf(
          "bin %0d ms %0d: %0d accumulator words differ, first word %0d expected %0d seen %0d",
          bin,
          ms,
          bad,
          index,
          bad_expected,
          bad_seen
          ));
    check_eq($sformatf("bin %0d ms %0d accumulator exponent", bin, ms), `TB_DUT.u_corr_acc.acc_exp,
             ga_mdl_acc_exp(bin, ms));
  endfunction

  task test_acc_words();
    sat_t   sat;
    job_t   job;
    int     cells = 0;
    longint start;

    cycle_limit = 1_200_000;
    signal_begin(int'(test_seed), IF_HZ, 1.0);
    sat = sat_draw(rng.range(1, 32), 45.0);
    sat_add(sat);
    fe_mode = FE_NOMINAL;
    reset_dut(5);
    fe_program(if_step(IF_HZ), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    // the capture job gives the model its capture
    job_push(sat_job(sat, 1, ACC_LEN, THRESH_NORMAL, 1'b1, 0));
    results_collect(1, 500_000);

    job = sat_job(sat, ACC_BINS, ACC_LEN, THRESH_NORMAL, 1'b0, 1);
    ga_mdl_keep_acc(1);
    void'(ga_mdl_job(0, job.g2, job.dopp, ACC_BINS, ACC_LEN, job.thresh));
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    job_push(job);

    // one snapshot per P20 pass, up to the result
    start = cycle;
    while (!irq) begin
      @(negedge clk);
      if (`TB_DUT.acc_p20_done) begin
        if (cells < ACC_BINS * ACC_LEN) acc_compare(cells / ACC_LEN, cells % ACC_LEN);
        cells++;
      end
      if (cycle - start > 400_000) begin
        check(0, "no result within 400000 cycles of the push");
        break;
      end
    end
    check_eq("accumulator passes before the result", cells, ACC_BINS * ACC_LEN);
    results_collect(1, 10_000);
    ga_mdl_keep_acc(0);
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "top_sweep4_ci": test_sweep(1);
      "top_sweep4": test_sweep(LANE_MAX);
      "top_four_same": test_four_same();
      "top_corner_signal": test_corner_signal();
      "top_corner_levels": test_corner_levels();
      "top_bins_1ms": test_bins(1);
      "top_bins_8ms": test_bins(GA_CAP_MS_MAX);
      "top_acc_words": test_acc_words();
      default: super.run(name);
    endcase
  endtask

endclass
