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
  localparam integer TIE_BINS_MAX   = 5;
  localparam integer TIE_WORDS      = ACC_ROWS * ACC_PER_ROW;
  localparam integer TIE_EXCL       = 2;
  localparam integer TIE_PEAK       = 'h3000;
  localparam integer TIE_WORD_MAX   = (1 << 18) - 1;
  localparam integer TIE_CAP_LEN    = 2;
  localparam integer TRUTH_AWAY     = -20;
  localparam integer TIE_SETUP      = 400_000;
  localparam integer TIE_JOB_SETUP  = 20_000;
  localparam integer TIE_JOB_LIMIT  = 300_000;
  localparam integer EDGE_K_MAX     = 1027;
  localparam integer EDGE_OTHER     = 64;
  localparam real    IF_HZ          = 2.5e5;
  localparam real    CN0_SEARCH     = 48.0;
  localparam real    SATURATE_SIGMA = 1.0e12;
  localparam real    SATURATE_CN0   = 250.0;
  localparam real    TIE_CN0        = 55.0;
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
  // top_peak_ties
  // ---------------------------------------------------------------------------
  // Every bin of a job is rewritten through the accumulator RAM at the
  // acc_p20_done pulse of its last millisecond, which comes after its last
  // write and before its scan reads. The expected result is a rescan of the
  // written words, so neither the capture nor the model sets it.
  typedef enum int {
    TIE_BASE,
    TIE_EQUAL,
    TIE_ABOVE,
    TIE_BELOW,
    TIE_ZERO
  } tie_relation_e;

  typedef enum int {
    SHAPE_SINGLE,
    SHAPE_PAIR,
    SHAPE_ROWS,
    SHAPE_WRAP,
    SHAPE_FLAT
  } tie_shape_e;

  typedef enum int {
    SECOND_SPREAD,
    SECOND_EDGE,
    SECOND_OVER
  } tie_second_e;

  // first and other are word indices, or any word of the row for SHAPE_ROWS
  typedef struct {
    tie_relation_e relation;
    int            value;
    tie_shape_e    shape;
    int            first;
    int            other;
    bit            fill;
    tie_second_e   second;
  } tie_bin_t;

  typedef struct {
    int       bin_count;
    int       len;
    int       thresh;
    int       truth_bin;
    tie_bin_t bin[TIE_BINS_MAX];
  } tie_job_t;

  typedef enum int {
    CORNER_TIE_SAME,
    CORNER_TIE_HIGHER,
    CORNER_TIE_LOWER,
    CORNER_ABOVE_SAME,
    CORNER_ABOVE_OTHER,
    CORNER_COUNT
  } tie_corner_e;

  // verilog_format: off
  tie_job_t tie_jobs   [$];
  string    tie_names  [$];
  sat_t     tie_sat;
  int       tie_words  [TIE_BINS_MAX][ACC_ROWS*ACC_PER_ROW];
  int       tie_exp    [TIE_BINS_MAX];
  int       tie_corners[CORNER_COUNT];
  int       tie_held_peak;
  int       tie_held_exp;
  // verilog_format: on

  function tie_bin_t tie_bin(tie_relation_e relation, tie_shape_e shape, int first = 0,
                             int other = 0, bit fill = 1'b0, tie_second_e second = SECOND_SPREAD,
                             int value = TIE_PEAK);
    tie_bin_t bin;
    bin.relation = relation;
    bin.value = value;
    bin.shape = shape;
    bin.first = first;
    bin.other = other;
    bin.fill = fill;
    bin.second = second;
    return bin;
  endfunction

  function void tie_add(string what, int len, int thresh, int truth_bin, tie_bin_t list[$]);
    tie_job_t job;
    job.bin_count = list.size();
    job.len = len;
    job.thresh = thresh;
    job.truth_bin = truth_bin;
    foreach (list[i]) job.bin[i] = list[i];
    tie_jobs.push_back(job);
    tie_names.push_back(what);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference rules
  // ---------------------------------------------------------------------------
  function int tie_distance(int a, int b);
    int d = a > b ? a - b : b - a;
    return d > TIE_WORDS / 2 ? TIE_WORDS - d : d;
  endfunction

  // Sign of pa * 2^ea - pb * 2^eb. A shift past 20 bits is clamped, which
  // keeps the order because a word is below 2^18.
  function int tie_aligned_cmp(int pa, int ea, int pb, int eb);
    longint a = pa;
    longint b = pb;
    int shift = ea - eb;
    if (shift > 20) shift = 20;
    if (shift < -20) shift = -20;
    if (shift > 0) a = a << shift;
    else b = b << -shift;
    return a > b ? 1 : a < b ? -1 : 0;
  endfunction

  function void tie_scan(int bin, output int phase1, output int peak1, output int peak2);
    phase1 = 0;
    peak1  = -1;
    peak2  = -1;
    for (int n = 0; n < TIE_WORDS; n++) begin
      if (tie_words[bin][n] > peak1) begin
        peak1  = tie_words[bin][n];
        phase1 = n;
      end
    end
    for (int n = 0; n < TIE_WORDS; n++) begin
      if (tie_distance(n, phase1) > TIE_EXCL && tie_words[bin][n] > peak2)
        peak2 = tie_words[bin][n];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Crafted bins
  // ---------------------------------------------------------------------------
  // Largest peak at this exponent not above the held best once aligned
  function longint tie_floor(int exponent, output bit exact);
    int shift = exponent - tie_held_exp;
    exact = 1'b1;
    if (shift >= 0) begin
      if (shift >= 32) shift = 32;
      exact = (longint'(tie_held_peak) >> shift) << shift == longint'(tie_held_peak);
      return longint'(tie_held_peak) >> shift;
    end
    if (shift < -24) shift = -24;
    return longint'(tie_held_peak) << -shift;
  endfunction

  function int tie_target(tie_bin_t bin, int index, int exponent, string what);
    bit     exact;
    longint level;
    if (bin.relation == TIE_ZERO) return 0;
    if (index == 0 || bin.relation == TIE_BASE) return bin.value;
    level = tie_floor(exponent, exact);
    case (bin.relation)
      TIE_EQUAL: begin
        check(exact && level > 0 && level <= TIE_WORD_MAX, $sformatf(
              "%s bin %0d: no tie with %0d at exponent %0d from exponent %0d",
              what,
              index,
              tie_held_peak,
              tie_held_exp,
              exponent
              ));
        return level > TIE_WORD_MAX ? TIE_WORD_MAX : int'(level);
      end
      TIE_ABOVE: begin
        check(level < TIE_WORD_MAX, $sformatf(
              "%s bin %0d: no peak one above %0d at exponent %0d from exponent %0d",
              what,
              index,
              tie_held_peak,
              tie_held_exp,
              exponent
              ));
        return level >= TIE_WORD_MAX ? TIE_WORD_MAX : int'(level) + 1;
      end
      default: return level / 2 > TIE_WORD_MAX / 2 ? TIE_WORD_MAX / 2 : int'(level / 2);
    endcase
  endfunction

  function bit tie_clear_of(int index, int places[$], int near[$]);
    foreach (places[i]) if (tie_distance(index, places[i]) <= TIE_EXCL) return 1'b0;
    foreach (near[i]) if (tie_distance(index, near[i]) <= TIE_EXCL) return 1'b0;
    return 1'b1;
  endfunction

  function bit tie_member(int index, int places[$]);
    foreach (places[i]) if (places[i] == index) return 1'b1;
    return 1'b0;
  endfunction

  function void tie_fill(int bin, tie_bin_t spec, int peak, int thresh);
    int places[$];
    int near[$];
    int second;
    int where;
    int row;

    // peaks and near peaks
    case (spec.shape)
      SHAPE_SINGLE: places = '{spec.first};
      SHAPE_PAIR:   places = '{spec.first, spec.other};
      SHAPE_ROWS: begin
        row = spec.first / ACC_PER_ROW * ACC_PER_ROW;
        for (int i = 0; i < ACC_PER_ROW; i++) places.push_back(row + i);
        row = spec.other / ACC_PER_ROW * ACC_PER_ROW;
        for (int i = 0; i < ACC_PER_ROW; i++) places.push_back(row + i);
      end
      SHAPE_WRAP: begin
        places = '{0, TIE_WORDS - 1};
        near   = '{1, 2, TIE_WORDS - 2};
      end
      default: begin
        for (int n = 0; n < TIE_WORDS; n++) tie_words[bin][n] = peak;
        return;
      end
    endcase
    if (spec.fill) begin
      foreach (places[p]) begin
        row = places[p] / ACC_PER_ROW * ACC_PER_ROW;
        for (int i = 0; i < ACC_PER_ROW; i++) begin
          if (!tie_member(row + i, places) && !tie_member(row + i, near)) near.push_back(row + i);
        end
      end
    end

    // second peak clear of both
    case (spec.second)
      SECOND_EDGE: second = 16 * peak / thresh;
      SECOND_OVER: second = 16 * peak / thresh + 1;
      default: second = spec.shape == SHAPE_WRAP ? peak - 2 : rng.range(peak / 4, peak / 2);
    endcase
    where = rng.range(0, TIE_WORDS - 1);
    while (!tie_clear_of(where, places, near)) where = rng.range(0, TIE_WORDS - 1);

    for (int n = 0; n < TIE_WORDS; n++) begin
      tie_words[bin][n] = second > 0 ? rng.range(0, second - 1) : 0;
    end
    tie_words[bin][where] = second;
    foreach (near[i]) tie_words[bin][near[i]] = peak - 1;
    foreach (places[i]) tie_words[bin][places[i]] = peak;
  endfunction

  // Lowest index holding the peak, as the shape was drawn
  function int tie_intended(tie_bin_t spec, int peak);
    int low = spec.first < spec.other ? spec.first : spec.other;
    if (peak == 0) return 0;
    case (spec.shape)
      SHAPE_SINGLE: return spec.first;
      SHAPE_PAIR:   return low;
      SHAPE_ROWS:   return low / ACC_PER_ROW * ACC_PER_ROW;
      default:      return 0;
    endcase
  endfunction

  // Writes all rows in zero time and reads them back.
  function void tie_write(int bin, string what);
    logic [GA_ACC_ROW_W-1:0] row;
    int bad = 0;
    for (int r = 0; r < ACC_ROWS; r++) begin
      for (int i = 0; i < ACC_PER_ROW; i++) begin
        row[GA_ACC_W*i+:GA_ACC_W] = GA_ACC_W'(tie_words[bin][ACC_PER_ROW*r+i]);
      end
      `TB_DUT.u_corr_acc.u_ram.ram_mem[r] = row;
    end
    for (int r = 0; r < ACC_ROWS; r++) begin
      row = `TB_DUT.u_corr_acc.u_ram.ram_mem[r];
      for (int i = 0; i < ACC_PER_ROW; i++) begin
        if (int'(row[GA_ACC_W*i+:GA_ACC_W]) != tie_words[bin][ACC_PER_ROW*r+i]) bad++;
      end
    end
    check(bad == 0, $sformatf("%s bin %0d: %0d words differ on read-back", what, bin, bad));
  endfunction

  function void tie_craft(tie_job_t job, int bin, string what);
    tie_bin_t spec = job.bin[bin];
    int exponent = int'(`TB_DUT.u_corr_acc.acc_exp);
    int peak = tie_target(spec, bin, exponent, what);
    int phase1, peak1, peak2;

    tie_exp[bin] = exponent;
    tie_fill(bin, spec, peak, job.thresh);
    tie_write(bin, what);

    // the words hold the shape asked for
    tie_scan(bin, phase1, peak1, peak2);
    check_eq($sformatf("%s bin %0d crafted peak", what, bin), peak1, peak);
    check_eq($sformatf("%s bin %0d crafted phase", what, bin), phase1, tie_intended(spec, peak));
    note($sformatf(
         "%s bin %0d  exp %0d  phase %0d  peak1 %0d  peak2 %0d",
         what,
         bin,
         exponent,
         phase1,
         peak1,
         peak2
         ));

    if (bin == 0 || tie_aligned_cmp(peak, exponent, tie_held_peak, tie_held_exp) > 0) begin
      tie_held_peak = peak;
      tie_held_exp  = exponent;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected result
  // ---------------------------------------------------------------------------
  function void tie_corner_count(tie_job_t job, int best, int peak1[TIE_BINS_MAX]);
    int held = 0;

    // later bins tied with the best
    for (int b = best + 1; b < job.bin_count; b++) begin
      if (tie_aligned_cmp(peak1[b], tie_exp[b], peak1[best], tie_exp[best]) != 0) continue;
      if (peak1[b] == 0) continue;
      if (tie_exp[b] == tie_exp[best]) tie_corners[CORNER_TIE_SAME]++;
      else if (tie_exp[b] > tie_exp[best]) tie_corners[CORNER_TIE_HIGHER]++;
      else tie_corners[CORNER_TIE_LOWER]++;
    end

    // best by the smallest margin over the bins before it
    if (best == 0) return;
    for (int b = 1; b < best; b++) begin
      if (tie_aligned_cmp(peak1[b], tie_exp[b], peak1[held], tie_exp[held]) > 0) held = b;
    end
    if (tie_aligned_cmp(peak1[best] - 1, tie_exp[best], peak1[held], tie_exp[held]) > 0) return;
    if (tie_exp[best] == tie_exp[held]) tie_corners[CORNER_ABOVE_SAME]++;
    else tie_corners[CORNER_ABOVE_OTHER]++;
  endfunction

  function void tie_result_check(tie_job_t job, string what, res_t res);
    int phase1[TIE_BINS_MAX];
    int peak1[TIE_BINS_MAX];
    int peak2[TIE_BINS_MAX];
    int best = 0;
    bit detect;
    longint tag = {res.tag_hi[15:0], res.tag_lo};

    for (int b = 0; b < job.bin_count; b++) begin
      tie_scan(b, phase1[b], peak1[b], peak2[b]);
      if (b > 0 && tie_aligned_cmp(peak1[b], tie_exp[b], peak1[best], tie_exp[best]) > 0) best = b;
    end
    detect = peak1[best] != 0 &&
        16 * longint'(peak1[best]) >= longint'(job.thresh) * longint'(peak2[best]);
    tie_corner_count(job, best, peak1);

    $display("RESULT %s  detect %0d  bin %0d  phase %0d  peak1 %0d  peak2 %0d  exp %0d", what,
             res.info[2], res.info[21:16], res.phase[10:0], res.peak1[17:0], res.peak2[17:0],
             res.info[30:24]);
    $display("EXPECT %s  detect %0d  bin %0d  phase %0d  peak1 %0d  peak2 %0d  exp %0d", what,
             detect, best, phase1[best], peak1[best], peak2[best], tie_exp[best]);
    check_eq({what, " status"}, res.info[1:0], GA_ST_OK);
    check_eq({what, " PRN"}, res.info[15:8], tie_sat.prn);
    check_eq({what, " BIN"}, res.info[21:16], best);
    check_eq({what, " PHASE"}, res.phase, phase1[best]);
    check_eq({what, " PEAK1"}, res.peak1, peak1[best]);
    check_eq({what, " PEAK2"}, res.peak2, peak2[best]);
    check_eq({what, " EXP"}, res.info[30:24], tie_exp[best]);
    check_eq({what, " DETECT"}, res.info[2], detect);
    check_eq({what, " reserved bits of RES_INFO"}, res.info & 32'h80C0_00F8, 0);
    check_eq({what, " tag of the reused capture"}, tag, sb_cap_tag);
  endfunction

  // ---------------------------------------------------------------------------
  // Job list
  // ---------------------------------------------------------------------------
  // TRUTH_AWAY puts the satellite outside the grid. Exponents still differ
  // between bins, so the peaks follow the exponents read at run time, and a
  // satellite inside the grid gives its bin the largest one.
  function void tie_jobs_build();
    int last = TIE_WORDS - 1;
    int row = rng.range(1, ACC_ROWS - 2) * ACC_PER_ROW;
    int far = rng.range(ACC_ROWS / 2, ACC_ROWS - 1) * ACC_PER_ROW;
    int near_row = rng.range(1, ACC_ROWS / 2 - 2) * ACC_PER_ROW;

    // words 4r and 4r+1
    tie_add("lanes 0 1 of row 0, one above", 1, THRESH_NORMAL, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_SINGLE, far + 2),
                tie_bin(TIE_ABOVE, SHAPE_PAIR, 0, 1),
                tie_bin(TIE_BELOW, SHAPE_SINGLE, row)
            });
    tie_add("lanes 0 1 of row 511, equal peaks", 1, THRESH_NORMAL, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_PAIR, last - 3, last - 2, 1'b1),
                tie_bin(TIE_EQUAL, SHAPE_SINGLE, row + 1),
                tie_bin(TIE_BELOW, SHAPE_PAIR, row, row + 1)
            });
    tie_add("lanes 0 1 of a middle row", 2, THRESH_NORMAL, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_SINGLE, near_row + 3, 0, 1'b0, SECOND_SPREAD, TIE_PEAK / 2),
                tie_bin(TIE_ABOVE, SHAPE_PAIR, row, row + 1, 1'b1),
                tie_bin(TIE_BELOW, SHAPE_PAIR, far, far + 1),
                tie_bin(TIE_BELOW, SHAPE_SINGLE, 5)
            });
    tie_add("lanes 0 1 with lanes 2 3 lower", 1, THRESH_NORMAL, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_PAIR, near_row + 4, near_row + 5, 1'b1),
                tie_bin(TIE_BELOW, SHAPE_PAIR, row, row + 1)
            });

    // other lanes of one row
    tie_add("lanes 2 3", 1, THRESH_NORMAL, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_PAIR, row + 2, row + 3, 1'b1),
                tie_bin(TIE_BELOW, SHAPE_PAIR, far, far + 1),
                tie_bin(TIE_EQUAL, SHAPE_PAIR, 0, 1)
            });
    tie_add("lanes 1 2", 2, THRESH_NORMAL, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_SINGLE, far, 0, 1'b0, SECOND_SPREAD, TIE_PEAK / 4),
                tie_bin(TIE_BELOW, SHAPE_SINGLE, row),
                tie_bin(TIE_ABOVE, SHAPE_PAIR, near_row + 1, near_row + 2, 1'b1)
            });
    tie_add(
        "lanes 1 3", 1, THRESH_NORMAL, TRUTH_AWAY,
        '{tie_bin(TIE_BASE, SHAPE_PAIR, far + 1, far + 3), tie_bin(TIE_BELOW, SHAPE_SINGLE, row)});
    tie_add("lanes 0 3", 1, THRESH_NORMAL, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_PAIR, row + 3, row),
                tie_bin(TIE_BELOW, SHAPE_SINGLE, far),
                tie_bin(TIE_BELOW, SHAPE_PAIR, 0, 1)
            });
    tie_add(
        "whole rows", 1, THRESH_NORMAL, TRUTH_AWAY,
        '{tie_bin(TIE_BASE, SHAPE_ROWS, far, near_row), tie_bin(TIE_EQUAL, SHAPE_ROWS, 0, last)});

    // across rows
    tie_add("lane 3 and lane 0 of the next row", 1, THRESH_NORMAL, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_PAIR, row + 3, row + 4, 1'b1),
                tie_bin(TIE_BELOW, SHAPE_SINGLE, far)
            });
    tie_add(
        "lane 1 and lane 0 of a far row", 1, 8'h10, TRUTH_AWAY,
        '{tie_bin(TIE_BASE, SHAPE_PAIR, far, near_row + 1), tie_bin(TIE_BELOW, SHAPE_SINGLE, row)});
    tie_add("lane 3 and lane 0 of a far row", 1, 8'h11, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_PAIR, near_row + 3, far, 1'b1),
                tie_bin(TIE_EQUAL, SHAPE_PAIR, row, row + 1)
            });

    // exclusion around the wrap
    tie_add("words 0 and 2047", 1, THRESH_NORMAL, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_WRAP),
                tie_bin(TIE_BELOW, SHAPE_WRAP),
                tie_bin(TIE_EQUAL, SHAPE_PAIR, row, row + 1)
            });

    // detection edge and equal words
    tie_add("ratio at the threshold", 1, 8'h30, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_SINGLE, row + 2, 0, 1'b0, SECOND_EDGE),
                tie_bin(TIE_BELOW, SHAPE_SINGLE, far)
            });
    tie_add("ratio just past the threshold", 1, 8'h30, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_SINGLE, far + 1, 0, 1'b0, SECOND_OVER),
                tie_bin(TIE_BELOW, SHAPE_SINGLE, row)
            });
    tie_add("all words equal", 1, 8'h10, TRUTH_AWAY,
            '{
                tie_bin(TIE_BASE, SHAPE_FLAT, 0, 0, 1'b0, SECOND_SPREAD, TIE_PEAK / 2),
                tie_bin(TIE_ABOVE, SHAPE_FLAT)
            });
    tie_add("all words zero", 1, 0, TRUTH_AWAY,
            '{
                tie_bin(TIE_ZERO, SHAPE_FLAT),
                tie_bin(TIE_ZERO, SHAPE_FLAT),
                tie_bin(TIE_ZERO, SHAPE_FLAT)
            });

    // exponents that differ
    tie_add("equal aligned peaks, satellite late", 1, THRESH_NORMAL, 2,
            '{
                tie_bin(TIE_BASE, SHAPE_SINGLE, row),
                tie_bin(TIE_BELOW, SHAPE_SINGLE, far),
                tie_bin(TIE_EQUAL, SHAPE_PAIR, 0, 1)
            });
    tie_add("equal aligned peaks, satellite first", 1, THRESH_NORMAL, 0,
            '{
                tie_bin(TIE_BASE, SHAPE_PAIR, far, far + 1, 1'b0, SECOND_SPREAD, TIE_PEAK / 8),
                tie_bin(TIE_EQUAL, SHAPE_SINGLE, row),
                tie_bin(TIE_EQUAL, SHAPE_SINGLE, near_row)
            });
    tie_add("one above, satellite late", 2, THRESH_NORMAL, 3,
            '{
                tie_bin(TIE_BASE, SHAPE_SINGLE, row),
                tie_bin(TIE_BELOW, SHAPE_SINGLE, far),
                tie_bin(TIE_EQUAL, SHAPE_SINGLE, near_row),
                tie_bin(TIE_ABOVE, SHAPE_PAIR, last - 3, last - 2),
                tie_bin(TIE_EQUAL, SHAPE_SINGLE, 7)
            });
    tie_add("one above, satellite first", 1, THRESH_NORMAL, 0,
            '{
                tie_bin(TIE_BASE, SHAPE_SINGLE, row, 0, 1'b0, SECOND_SPREAD, TIE_PEAK / 8),
                tie_bin(TIE_ABOVE, SHAPE_PAIR, far + 2, far + 3),
                tie_bin(TIE_BELOW, SHAPE_SINGLE, 9)
            });
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  task tie_job_run(int index);
    tie_job_t job = tie_jobs[index];
    string what = tie_names[index];
    job_t push = sat_job(tie_sat, job.bin_count, job.len, job.thresh, 1'b0, job.truth_bin);
    int pulses = 0;
    longint start;
    res_t res;
    bit err;

    reg_write(GA_REG_IRQ_STATUS, IRQ_RESULT_BIT);
    job_stage(push);
    apb_write(GA_REG_JOB_PUSH, rng.next(), err);
    check(!err, {what, " push was refused"});

    // rewrite each bin once its last millisecond is in
    start = cycle;
    while (!irq) begin
      @(negedge clk);
      if (`TB_DUT.acc_p20_done) begin
        if (pulses % job.len == job.len - 1 && pulses < job.bin_count * job.len) begin
          tie_craft(job, pulses / job.len, what);
        end
        pulses++;
      end
      if (cycle - start > TIE_JOB_LIMIT) begin
        error_count++;
        $display("ERROR  cycle %0d  %s: no result within %0d cycles", cycle, what, TIE_JOB_LIMIT);
        finish_test();
      end
    end
    check_eq({what, " accumulator passes"}, pulses, job.bin_count * job.len);

    result_read(res);
    tie_result_check(job, what, res);
    result_pop();
  endtask

  task test_peak_ties();
    longint cycles = 0;
    string names[CORNER_COUNT] = '{
        "a tie at equal exponents",
        "a tie with the later exponent higher",
        "a tie with the later exponent lower",
        "a margin of one at equal exponents",
        "a margin of one at different exponents"
    };

    tie_jobs_build();
    foreach (tie_jobs[i])
      cycles += TIE_JOB_SETUP + tie_jobs[i].bin_count * tie_jobs[i].len * CELL_BUDGET;
    cycle_limit = TIE_SETUP + cycles;
    foreach (tie_corners[i]) tie_corners[i] = 0;

    signal_begin(int'(test_seed), IF_HZ, 1.0);
    tie_sat = sat_make(rng.range(1, 32), 1500.0, real'(rng.range(0, 2047)) + 0.5, TIE_CN0);
    sat_add(tie_sat);
    fe_mode = FE_NOMINAL;
    reset_dut(5);
    fe_program(if_step(IF_HZ), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    // one capture for every job
    job_push(sat_job(tie_sat, 1, TIE_CAP_LEN, THRESH_NORMAL, 1'b1, 0));
    results_collect(1, 500_000);
    fe_mode = FE_OFF;

    foreach (tie_jobs[i]) tie_job_run(i);

    // every tie kind was met by a result
    foreach (tie_corners[i]) begin
      note($sformatf("%0d results decided by %s", tie_corners[i], names[i]));
      check(tie_corners[i] > 0, $sformatf("no result was decided by %s", names[i]));
    end
    status_expect("at the end", status_word(0, 1, TIE_CAP_LEN, 0, 0));
  endtask

  // ---------------------------------------------------------------------------
  // top_thresh_edge
  // ---------------------------------------------------------------------------
  // The ratio test at both ends of THRESH on accumulator words written
  // through the backdoor, as in top_peak_ties. The edge bin holds peak1 =
  // 255 k + step and peak2 = 16 k, so 16 peak1 - 255 peak2 = 16 step. Other
  // bins stay below peak1 / EDGE_OTHER, which keeps the edge bin best for
  // exponents up to 5 apart. The expected result is the model's peak search
  // on the same words and exponents.
  typedef enum int {
    EDGE_RATIO,
    EDGE_LONE,
    EDGE_TWIN,
    EDGE_ZERO
  } edge_shape_e;

  typedef struct {
    string       name;
    int          thresh;
    int          bin_count;
    int          len;
    int          edge_bin;
    edge_shape_e shape;
    int          k;
    int          step;
    bit          detect;
  } edge_job_t;

  edge_job_t edge_jobs[$];

  function void edge_add(string name, int thresh, int bin_count, int len, int edge_bin,
                         edge_shape_e shape, int k, int step, bit detect);
    edge_job_t job;
    job.name = name;
    job.thresh = thresh;
    job.bin_count = bin_count;
    job.len = len;
    job.edge_bin = edge_bin;
    job.shape = shape;
    job.k = k;
    job.step = step;
    job.detect = detect;
    edge_jobs.push_back(job);
  endfunction

  // Words of one bin in tie_words, and the same words and exponent in the
  // model
  function void edge_fill(edge_job_t job, int bin, int exponent, int peak_top);
    int peak1 = 255 * job.k + job.step;
    int peak2 = 16 * job.k;
    int phase1 = rng.range(0, TIE_WORDS - 1);
    int place2 = rng.range(0, TIE_WORDS - 1);
    int low;

    while (tie_distance(place2, phase1) <= TIE_EXCL) place2 = rng.range(0, TIE_WORDS - 1);
    if (bin != job.edge_bin) begin
      low = peak_top / EDGE_OTHER;
      for (int n = 0; n < TIE_WORDS; n++) tie_words[bin][n] = rng.range(0, low);
    end else begin
      case (job.shape)
        EDGE_ZERO: begin
          peak1 = 0;
          peak2 = 0;
        end
        EDGE_LONE: peak2 = 0;
        EDGE_TWIN: peak2 = peak1;
        default:   ;
      endcase
      for (int n = 0; n < TIE_WORDS; n++) tie_words[bin][n] = peak2 > 0 ? rng.range(0, peak2 - 1) : 0;

      // inside the exclusion, above peak2
      for (int d = -TIE_EXCL; d <= TIE_EXCL; d++) begin
        if (d != 0 && peak1 > peak2 + 1)
          tie_words[bin][(phase1+d+TIE_WORDS)%TIE_WORDS] = rng.range(peak2 + 1, peak1 - 1);
      end
      tie_words[bin][place2] = peak2;
      tie_words[bin][phase1] = peak1;
    end

    for (int n = 0; n < TIE_WORDS; n++) ga_mdl_peak_word(bin, n, tie_words[bin][n]);
    ga_mdl_peak_exp(bin, exponent);
  endfunction

  task edge_job_run(edge_job_t job);
    job_t push = job_new(tie_sat.prn, 32'd0, job.bin_count, job.len, job.thresh, 1'b0);
    int pulses = 0;
    int exponent;
    int peak_top = 255 * job.k + job.step;
    longint start;
    longint tag;
    res_t res;
    bit err;
    int m_detect, m_bin, m_phase, m_peak1, m_peak2, m_exp;

    reg_write(GA_REG_IRQ_STATUS, IRQ_RESULT_BIT);
    job_stage(push);
    apb_write(GA_REG_JOB_PUSH, rng.next(), err);
    check(!err, {job.name, " push was refused"});

    // rewrite each bin once its last millisecond is in
    start = cycle;
    while (!irq) begin
      @(negedge clk);
      if (`TB_DUT.acc_p20_done) begin
        if (pulses % job.len == job.len - 1 && pulses < job.bin_count * job.len) begin
          exponent = int'(`TB_DUT.u_corr_acc.acc_exp);
          edge_fill(job, pulses / job.len, exponent, peak_top);
          tie_write(pulses / job.len, job.name);
        end
        pulses++;
      end
      if (cycle - start > TIE_JOB_LIMIT) begin
        error_count++;
        $display("ERROR  cycle %0d  %s: no result within %0d cycles", cycle, job.name,
                 TIE_JOB_LIMIT);
        finish_test();
      end
    end
    check_eq({job.name, " accumulator passes"}, pulses, job.bin_count * job.len);
    result_read(res);
    tag = {res.tag_hi[15:0], res.tag_lo};

    // the model is at the corner the job was built for
    ga_mdl_peak_search(job.bin_count, job.thresh, m_detect, m_bin, m_phase, m_peak1, m_peak2,
                       m_exp);
    check_eq({job.name, " model BIN against the edge bin"}, m_bin, job.edge_bin);
    check_eq({job.name, " model DETECT against the case"}, m_detect, job.detect);
    if (job.shape == EDGE_RATIO)
      check_eq({job.name, " model 16 PEAK1 - 255 PEAK2"},
               16 * longint'(m_peak1) - 255 * longint'(m_peak2), 16 * job.step);

    $display("RESULT %s  detect %0d  bin %0d  phase %0d  peak1 %0d  peak2 %0d  exp %0d", job.name,
             res.info[2], res.info[21:16], res.phase[10:0], res.peak1[17:0], res.peak2[17:0],
             res.info[30:24]);
    $display("MODEL  %s  detect %0d  bin %0d  phase %0d  peak1 %0d  peak2 %0d  exp %0d", job.name,
             m_detect, m_bin, m_phase, m_peak1, m_peak2, m_exp);
    check_eq({job.name, " status"}, res.info[1:0], GA_ST_OK);
    check_eq({job.name, " PRN"}, res.info[15:8], tie_sat.prn);
    check_eq({job.name, " DETECT"}, res.info[2], m_detect);
    check_eq({job.name, " BIN"}, res.info[21:16], m_bin);
    check_eq({job.name, " PHASE"}, res.phase, m_phase);
    check_eq({job.name, " PEAK1"}, res.peak1, m_peak1);
    check_eq({job.name, " PEAK2"}, res.peak2, m_peak2);
    check_eq({job.name, " EXP"}, res.info[30:24], m_exp);
    check_eq({job.name, " reserved bits of RES_INFO"}, res.info & 32'h80C0_00F8, 0);
    check_eq({job.name, " tag of the reused capture"}, tag, sb_cap_tag);
    result_pop();
  endtask

  task test_thresh_edge();
    longint cycles = 0;
    int k = rng.range(16, EDGE_K_MAX - 16);

    // THRESH 255, one bin
    edge_add("255, equal", THRESH_MAX, 1, 1, 0, EDGE_RATIO, k, 0, 1'b1);
    edge_add("255, one above", THRESH_MAX, 1, 1, 0, EDGE_RATIO, k + 1, 1, 1'b1);
    edge_add("255, one below", THRESH_MAX, 1, 1, 0, EDGE_RATIO, k + 2, -1, 1'b0);

    // THRESH 255, word range ends, several bins
    edge_add("255, equal, largest words", THRESH_MAX, 3, 1, 1, EDGE_RATIO, EDGE_K_MAX, 0, 1'b1);
    edge_add("255, one above, largest words", THRESH_MAX, 2, 1, 0, EDGE_RATIO, EDGE_K_MAX, 1,
             1'b1);
    edge_add("255, one below, smallest words", THRESH_MAX, 2, 1, 0, EDGE_RATIO, 1, -1, 1'b0);
    edge_add("255, equal, smallest words", THRESH_MAX, 3, 2, 2, EDGE_RATIO, 1, 0, 1'b1);
    edge_add("255, one below, 2 ms", THRESH_MAX, 3, 2, 2, EDGE_RATIO, EDGE_K_MAX - 1, -1, 1'b0);
    edge_add("255, peak2 zero", THRESH_MAX, 1, 1, 0, EDGE_LONE, k, 0, 1'b1);
    edge_add("255, all words zero", THRESH_MAX, 1, 1, 0, EDGE_ZERO, k, 0, 1'b0);

    // THRESH 0
    edge_add("0, peak2 equal to peak1", 0, 2, 1, 1, EDGE_TWIN, k, 0, 1'b1);
    edge_add("0, one below at 255", 0, 1, 1, 0, EDGE_RATIO, k, -1, 1'b1);
    edge_add("0, all words zero", 0, 1, 1, 0, EDGE_ZERO, k, 0, 1'b0);

    foreach (edge_jobs[i])
      cycles += TIE_JOB_SETUP + edge_jobs[i].bin_count * edge_jobs[i].len * CELL_BUDGET;
    cycle_limit = TIE_SETUP + cycles;

    signal_begin(int'(test_seed), IF_HZ, 1.0);
    tie_sat = sat_make(rng.range(1, 32), 1500.0, real'(rng.range(0, 2047)) + 0.5, TIE_CN0);
    sat_add(tie_sat);
    fe_mode = FE_NOMINAL;
    reset_dut(5);
    fe_program(if_step(IF_HZ), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    // one capture for every job
    job_push(sat_job(tie_sat, 1, TIE_CAP_LEN, THRESH_NORMAL, 1'b1, 0));
    results_collect(1, 500_000);
    fe_mode = FE_OFF;

    foreach (edge_jobs[i]) edge_job_run(edge_jobs[i]);
    status_expect("at the end", status_word(0, 1, TIE_CAP_LEN, 0, 0));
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
      "top_peak_ties": test_peak_ties();
      "top_thresh_edge": test_thresh_edge();
      default: super.run(name);
    endcase
  endtask

endclass
