// =============================================================================
// tb_tests_agree.svh : agreement with the double-precision search
// =============================================================================

class tb_tests_agree extends tb_tests_control;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer AGREE_BINS      = 41;
  localparam integer AGREE_LEN       = 1;
  localparam integer AGREE_CI_FIRST  = 9001;
  localparam integer AGREE_CI_COUNT  = 8;
  localparam integer TRIAL_CYCLES    = 1_300_000;
  localparam real    AGREE_CN0       = 45.0;
  localparam real    AGREE_SIGMA     = 1.0;
  localparam real    DOPPLER_MAX_HZ  = 10_000.0;
  localparam real    IF_MAX_HZ       = 4.092e6;
  localparam real    BIN_HZ          = 500.0;
  localparam real    TIE_MARGIN      = 0.01;
  localparam real    TWO_32_REAL     = 4294967296.0;
  // verilog_format: on

  typedef struct {
    int  seed;
    int  prn;
    real doppler_hz;
    real phase_samples;
    real if_hz;
  } trial_t;

  // Per-bin first peaks of the double search, rebuilt one cell at a time
  real dbl_peak[GA_BIN_MAX];
  int dbl_phase[GA_BIN_MAX];

  int agree_total = 0;
  int agree_yes = 0;
  int agree_ties = 0;

  // ---------------------------------------------------------------------------
  // Trial draws
  // ---------------------------------------------------------------------------
  // The draws come from a generator of their own seeded by the trial seed, so
  // a trial is the same capture in whichever process and position it runs.
  // dv/accept/table_sweep.c repeats these draws in C.
  function real unit_draw(tb_rng draw);
    return real'(longint'(draw.next())) / TWO_32_REAL;
  endfunction

  function trial_t trial_draw(int seed);
    tb_rng  draw = new(seed);
    trial_t trial;
    trial.seed = seed;
    trial.prn = draw.range(1, 32);
    trial.doppler_hz = DOPPLER_MAX_HZ * (2.0 * unit_draw(draw) - 1.0);
    trial.phase_samples = real'(GA_N) * unit_draw(draw);
    trial.if_hz = IF_MAX_HZ * (2.0 * unit_draw(draw) - 1.0);
    return trial;
  endfunction

  function string yes_no(bit value);
    if (value) return "yes";
    return "no";
  endfunction

  // ---------------------------------------------------------------------------
  // Double search, cell by cell
  // ---------------------------------------------------------------------------
  function real magnitude_double(real re, real im);
    real a = re < 0.0 ? -re : re;
    real b = im < 0.0 ? -im : im;
    real hi = a > b ? a : b;
    real lo = a > b ? b : a;
    return hi * (15.0 / 16.0) + lo * (15.0 / 32.0);
  endfunction

  // Scans every bin of the job at 1 ms as the double search does, with the
  // lowest index and the earlier bin winning ties. Also returns the double
  // value of the cell that the block reported.
  function void double_bins(job_t job, int rtl_bin, int rtl_phase, output real rtl_cell);
    logic [31:0] freq;
    real re, im, value;

    rtl_cell = -1.0;
    for (int k = 0; k < job.bin_count; k++) begin
      freq = job.dopp + 32'(k - job.bin_count / 2) * GA_BIN_STEP;
      ga_mdl_corr_real(freq, 0, job.g2);
      dbl_peak[k]  = -1.0;
      dbl_phase[k] = -1;
      for (int n = 0; n < GA_N; n++) begin
        ga_mdl_corr_real_point(n, re, im);
        value = magnitude_double(re, im);
        if (value > dbl_peak[k]) begin
          dbl_peak[k]  = value;
          dbl_phase[k] = n;
        end
        if (k == rtl_bin && n == rtl_phase) rtl_cell = value;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One trial
  // ---------------------------------------------------------------------------
  task agree_trial(int seed);
    trial_t trial = trial_draw(seed);
    job_t   job;
    res_t   res;
    longint first;
    longint tag;
    int rtl_bin, rtl_phase, rtl_peak1, rtl_peak2, rtl_exp;
    int dbl_detect, dbl_bin, dbl_phase_best, unused_peak1, unused_peak2, unused_exp;
    real dbl_peak1, dbl_peak2, dbl_noise;
    real rtl_cell, cell_ratio, bin_ratio, truth_pos, truth_phase, phase_offset;
    int second_bin;
    bit agree, near_tie, found;
    string line;

    // fresh signal on an idle bus, counts continue
    fe_mode = FE_OFF;
    signal_restart(seed, trial.if_hz, AGREE_SIGMA);
    ga_sig_add(ga_mdl_g2_for_prn(trial.prn), trial.doppler_hz, trial.phase_samples, AGREE_CN0,
               NO_FLIP);
    fe_program(if_step(trial.if_hz), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});

    job = job_new(trial.prn, 32'd0, AGREE_BINS, AGREE_LEN, THRESH_NORMAL, 1'b1);
    job.check_tag = 1'b1;
    job_push(job);

    // The engine needs a few cycles to open the capture. Resuming the bus
    // later makes generator sample 0 the first captured sample.
    repeat (32) @(posedge clk);
    samples_resume(FE_NOMINAL, first);
    results_collect(1, TRIAL_CYCLES);

    // the scoreboard has compared the bit-exact mode field by field
    res = sb_seen[$];
    tag = {res.tag_hi[15:0], res.tag_lo};
    check_eq($sformatf("trial %0d tag against the first sample", seed), tag, first);
    rtl_bin   = res.info[21:16];
    rtl_exp   = res.info[30:24];
    rtl_phase = res.phase[10:0];
    rtl_peak1 = res.peak1[17:0];
    rtl_peak2 = res.peak2[17:0];

    // double search on the same captured samples
    check_eq($sformatf("trial %0d double model status", seed), ga_mdl_job(
             1, job.g2, job.dopp, AGREE_BINS, AGREE_LEN, job.thresh), GA_ST_OK);
    ga_mdl_result(dbl_detect, dbl_bin, dbl_phase_best, unused_peak1, unused_peak2, unused_exp);
    ga_mdl_result_real(dbl_peak1, dbl_peak2, dbl_noise);

    // the cell-by-cell rebuild must reproduce the double search exactly
    double_bins(job, rtl_bin, rtl_phase, rtl_cell);
    second_bin = -1;
    for (int k = 0; k < AGREE_BINS; k++) begin
      if (k == dbl_bin) continue;
      if (second_bin < 0 || dbl_peak[k] > dbl_peak[second_bin]) second_bin = k;
    end
    for (int k = 0; k < AGREE_BINS; k++) begin
      check(dbl_peak[k] < dbl_peak1 || (k >= dbl_bin && dbl_peak[k] == dbl_peak1), $sformatf(
            "trial %0d rebuilt bin %0d peak %.9g beats the double search's %.9g in bin %0d",
            seed,
            k,
            dbl_peak[k],
            dbl_peak1,
            dbl_bin
            ));
    end
    check(dbl_peak[dbl_bin] == dbl_peak1 && dbl_phase[dbl_bin] == dbl_phase_best, $sformatf(
          "trial %0d rebuilt bin %0d gives %.9g at %0d, the double search %.9g at %0d",
          seed,
          dbl_bin,
          dbl_peak[dbl_bin],
          dbl_phase[dbl_bin],
          dbl_peak1,
          dbl_phase_best
          ));
    check(rtl_cell >= 0.0, $sformatf("trial %0d cell of the block not rebuilt", seed));

    // agreement and tie analysis
    phase_offset = circular_distance(real'(rtl_phase), real'(dbl_phase_best));
    agree = rtl_bin == dbl_bin && phase_offset <= 1.0;
    cell_ratio = dbl_peak1 > 0.0 ? rtl_cell / dbl_peak1 : 0.0;
    bin_ratio = dbl_peak1 > 0.0 ? dbl_peak[second_bin] / dbl_peak1 : 0.0;
    near_tie = !agree && cell_ratio >= 1.0 - TIE_MARGIN;

    // signal truth, for information
    truth_pos = trial.doppler_hz / BIN_HZ + real'(AGREE_BINS / 2);
    truth_phase = truth_phase_at(trial.phase_samples, trial.doppler_hz, tag);
    found = (real'(dbl_bin) - truth_pos <= 1.0) && (truth_pos - real'(dbl_bin) <= 1.0) &&
        circular_distance(real'(dbl_phase_best), truth_phase) <= 2.0;

    agree_total++;
    if (agree) agree_yes++;
    if (near_tie) agree_ties++;
    line = $sformatf(
        "AGREE seed=%0d prn=%0d doppler=%.2f phase=%.3f if=%.1f",
        seed,
        trial.prn,
        trial.doppler_hz,
        trial.phase_samples,
        trial.if_hz
    );
    line = {line, $sformatf(" truth_bin=%.3f truth_phase=%.3f", truth_pos, truth_phase)};
    line = {
      line,
      $sformatf(
          " rtl_bin=%0d rtl_phase=%0d rtl_peak1=%0d rtl_peak2=%0d rtl_exp=%0d",
          rtl_bin,
          rtl_phase,
          rtl_peak1,
          rtl_peak2,
          rtl_exp
      )
    };
    line = {
      line,
      $sformatf(
          " dbl_bin=%0d dbl_phase=%0d dbl_peak1=%.6f dbl_peak2=%.6f",
          dbl_bin,
          dbl_phase_best,
          dbl_peak1,
          dbl_peak2
      )
    };
    line = {
      line,
      $sformatf(
          " dbl_bin2=%0d dbl_bin2_peak1=%.6f rtl_cell=%.6f cell_ratio=%.6f bin_ratio=%.6f",
          second_bin,
          dbl_peak[second_bin],
          rtl_cell,
          cell_ratio,
          bin_ratio
      )
    };
    line = {
      line,
      $sformatf(" found=%s agree=%s near_tie=%s", yes_no(found), yes_no(agree), yes_no(near_tie))
    };
    $display("%s", line);
  endtask

  // ---------------------------------------------------------------------------
  // top_agree, top_agree_ci
  // ---------------------------------------------------------------------------
  // Only the bit-exact comparison and the rebuild decide the test. The
  // agreement figure is taken over many runs by dv/accept/agree_report.
  task test_agree(int first_default, int count_default);
    int first;
    int count;

    if (!$value$plusargs("agree_first=%d", first)) first = first_default;
    if (!$value$plusargs("agree_count=%d", count)) count = count_default;
    cycle_limit = 100_000 + longint'(count) * TRIAL_CYCLES;

    ga_mdl_set_fe_mode(0);
    signal_begin(int'(test_seed), 0.0, AGREE_SIGMA);
    fe_mode = FE_OFF;
    reset_dut(5);
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    for (int seed = first; seed < first + count; seed++) agree_trial(seed);

    check_eq("trials run", agree_total, count);
    check_eq("model overflow count", ga_mdl_overflows(), 0);
    $display("AGREE_SUMMARY first=%0d count=%0d agree=%0d near_tie=%0d", first, agree_total,
             agree_yes, agree_ties);
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "top_agree": test_agree(1, 1);
      "top_agree_ci": test_agree(AGREE_CI_FIRST, AGREE_CI_COUNT);
      default: super.run(name);
    endcase
  endtask

endclass
