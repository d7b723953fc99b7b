// =============================================================================
// tb_tests_loss.svh : implementation loss and signal invariants
// =============================================================================

class tb_tests_loss extends tb_tests_agree;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam real    LOSS_CN0        = 30.0;
  localparam integer LOSS_BINS       = 3;
  localparam integer LOSS_LEN        = 8;
  localparam integer LOSS_TRUE_BIN   = LOSS_BINS / 2;
  localparam integer LOSS_CI_LAST    = 1;
  localparam longint CAPTURE_CYCLES  = 1_300_000;
  localparam real    NOISELESS_CN0   = 50.0;
  localparam real    DOUBLE_TOL      = 1.0e-9;
  localparam real    CODE_SCALE      = 8191.0;
  localparam real    STORE_FULL      = 2047.0;
  localparam real    PI              = 3.14159265358979323846;
  localparam integer CODE_LEN        = 1023;
  localparam integer CODE_BEATS      = 1024;
  localparam integer PRN_COUNT       = 32;
  localparam integer CODE_ONES       = 512;
  // verilog_format: on

  // IS-GPS-200 table 3-Ia, first ten chips of PRN 1 to 32 in octal
  // verilog_format: off
  int first_chips[PRN_COUNT] = '{
    'o1440, 'o1620, 'o1710, 'o1744, 'o1133, 'o1455, 'o1131, 'o1454,
    'o1626, 'o1504, 'o1642, 'o1750, 'o1764, 'o1772, 'o1775, 'o1776,
    'o1156, 'o1467, 'o1633, 'o1715, 'o1746, 'o1763, 'o1063, 'o1706,
    'o1743, 'o1761, 'o1770, 'o1774, 'o1127, 'o1453, 'o1625, 'o1712
  };
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Shared helpers
  // ---------------------------------------------------------------------------
  int rtl_words[GA_N];
  int rtl_exp;
  real fixed_acc[GA_N];
  real double_acc[GA_N];

  function real mag_double(real re, real im);
    real a = re < 0.0 ? -re : re;
    real b = im < 0.0 ? -im : im;
    real hi = a > b ? a : b;
    real lo = a > b ? b : a;
    return hi * 15.0 / 16.0 + lo * 15.0 / 32.0;
  endfunction

  function real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function int circular_gap(int a, int b);
    int d = a > b ? a - b : b - a;
    return d > GA_N / 2 ? GA_N - d : d;
  endfunction

  function int bit_reverse(int index);
    int reversed = 0;
    for (int b = 0; b < GA_LOG2N; b++) reversed = (reversed << 1) | ((index >> b) & 1);
    return reversed;
  endfunction

  function int sample_value(int two_bits);
    int value = two_bits[0] ? 3 : 1;
    return two_bits[1] ? -value : value;
  endfunction

  function void rtl_acc_read();
    logic [GA_ACC_ROW_W-1:0] row;
    for (int r = 0; r < ACC_ROWS; r++) begin
      row = `TB_DUT.u_corr_acc.u_ram.ram_mem[r];
      for (int i = 0; i < ACC_PER_ROW; i++) begin
        rtl_words[ACC_PER_ROW*r+i] = int'(row[GA_ACC_W*i+:GA_ACC_W]);
      end
    end
    rtl_exp = int'(`TB_DUT.u_corr_acc.acc_exp);
  endfunction

  // Sample standard deviation over the cells outside the exclusion range.
  function real detection_statistic(real values[GA_N], int true_cell, output real mean,
                                    output real sigma);
    real sum = 0.0;
    real squares = 0.0;
    int  count = 0;
    for (int n = 0; n < GA_N; n++) begin
      if (circular_gap(n, true_cell) <= GA_EXCL) continue;
      sum += values[n];
      count++;
    end
    mean = sum / count;
    for (int n = 0; n < GA_N; n++) begin
      if (circular_gap(n, true_cell) <= GA_EXCL) continue;
      squares += (values[n] - mean) * (values[n] - mean);
    end
    sigma = $sqrt(squares / (count - 1));
    return sigma > 0.0 ? (values[true_cell] - mean) / sigma : 0.0;
  endfunction

  // ---------------------------------------------------------------------------
  // top_loss, top_loss_ci
  // ---------------------------------------------------------------------------
  // Every capture draws its scenario from its own index, so a capture gives
  // the same signal whichever process runs it.
  task loss_capture(int index, real cn0);
    tb_rng  draw = new(test_seed ^ (32'h9E37_79B9 * (index + 1)));
    sat_t   sat;
    job_t   job;
    longint first;
    longint tag;
    longint start;
    int     pulses = 0;
    int     target = LOSS_TRUE_BIN * LOSS_LEN + LOSS_LEN;
    int     bad = 0;
    int     bad_index = -1;
    int     true_cell;
    int detect, bin, phase, peak1, peak2, exponent;
    int  argmax;
    int  prn;
    real doppler_hz;
    real phase_samples;
    real truth;
    real re, im;
    real fixed_stat, double_stat;
    real fixed_mean, fixed_sigma, double_mean, double_sigma;
    real peak_real, peak2_real, noise_real, noise_mean, sigma_unused;
    string who = $sformatf("capture %0d", index);

    fe_mode = FE_OFF;
    signal_restart(int'(draw.next()), IF_HZ, 1.0);
    prn = draw.range(1, 32);
    doppler_hz = 500.0 * draw.range(-10, 10);
    phase_samples = real'(draw.range(0, 2047));
    phase_samples += real'(draw.range(0, 99)) / 100.0;
    sat = sat_make(prn, doppler_hz, phase_samples, cn0);
    sat_add(sat);
    job = sat_job(sat, LOSS_BINS, LOSS_LEN, THRESH_NORMAL, 1'b1, LOSS_TRUE_BIN);

    // At 30 dB-Hz a capture can miss the signal, so the result is checked
    // against the model only and not against the generator's truth.
    job.truth_bin = -1;
    job.truth_phase = -1.0;
    reg_write(GA_REG_IRQ_STATUS, 32'h7);
    job_push(job);

    // A sample on every cycle cuts the capture to a quarter of the time and
    // leaves the port samples and the captured samples unchanged.
    samples_resume(FE_EVERY, first);

    // RTL accumulator after the last millisecond of the true bin
    start = cycle;
    while (!irq) begin
      @(negedge clk);
      if (`TB_DUT.acc_p20_done) begin
        pulses++;
        if (pulses == target) rtl_acc_read();
      end
      if (cycle - start > CAPTURE_CYCLES) begin
        check(0, $sformatf("%s: no result within %0d cycles", who, CAPTURE_CYCLES));
        return;
      end
    end
    check_eq({who, " accumulator passes"}, pulses, LOSS_BINS * LOSS_LEN);

    // bit-exact model on the same port samples, then word for word
    results_collect(1, 20_000);
    tag = sb_cap_tag;
    check(tag >= first && tag <= first + TAG_SLACK, $sformatf(
          "%s: tag 0x%0h outside 0x%0h .. 0x%0h", who, tag, first, first + TAG_SLACK));
    for (int n = 0; n < GA_N; n++) begin
      if (rtl_words[n] != ga_mdl_acc_word(LOSS_TRUE_BIN, LOSS_LEN - 1, n)) begin
        if (bad_index < 0) bad_index = n;
        bad++;
      end
    end
    check(bad == 0, $sformatf(
          "%s: %0d true-bin accumulator words differ from the model, first word %0d",
          who,
          bad,
          bad_index
          ));
    check_eq({who, " true-bin accumulator exponent"}, rtl_exp, ga_mdl_acc_exp(
             LOSS_TRUE_BIN, LOSS_LEN - 1));

    truth = truth_phase_at(sat.phase_samples, sat.doppler_hz, tag);
    true_cell = int'($floor(truth + 0.5)) % GA_N;
    for (int n = 0; n < GA_N; n++) fixed_acc[n] = real'(rtl_words[n]) * (2.0 ** rtl_exp);

    // double chain from the same port samples
    ga_mdl_set_fe_mode(1);
    model_capture(tag, LOSS_LEN);
    for (int n = 0; n < GA_N; n++) double_acc[n] = 0.0;
    for (int ms = 0; ms < LOSS_LEN; ms++) begin
      ga_mdl_corr_real(job.dopp, ms, job.g2);
      for (int n = 0; n < GA_N; n++) begin
        ga_mdl_corr_real_point(n, re, im);
        double_acc[n] += mag_double(re, im);
      end
    end

    // The sum above must match the model's own double job on the true bin.
    void'(ga_mdl_job(1, job.g2, job.dopp, 1, LOSS_LEN, job.thresh));
    ga_mdl_result(detect, bin, phase, peak1, peak2, exponent);
    ga_mdl_result_real(peak_real, peak2_real, noise_real);
    ga_mdl_set_fe_mode(0);
    argmax = 0;
    for (int n = 1; n < GA_N; n++) if (double_acc[n] > double_acc[argmax]) argmax = n;
    check_eq({who, " double peak phase against the model job"}, argmax, phase);
    note($sformatf("%s double peak at %0d", who, argmax));
    check(abs_real(double_acc[argmax] - peak_real) <= DOUBLE_TOL * peak_real, $sformatf(
          "%s: double peak %.9g, model job %.9g", who, double_acc[argmax], peak_real));
    void'(detection_statistic(double_acc, argmax, noise_mean, sigma_unused));
    check(abs_real(noise_mean - noise_real) <= DOUBLE_TOL * noise_real, $sformatf(
          "%s: double noise mean %.9g, model job %.9g", who, noise_mean, noise_real));

    // detection statistics
    fixed_stat  = detection_statistic(fixed_acc, true_cell, fixed_mean, fixed_sigma);
    double_stat = detection_statistic(double_acc, true_cell, double_mean, double_sigma);
    check(fixed_sigma > 0.0 && fixed_stat == fixed_stat, {who, " fixed statistic not computed"});
    check(double_sigma > 0.0 && double_stat == double_stat, {who, " double statistic not computed"
          });
    $display("LOSS  capture %0d  prn %0d  doppler %.1f  truth %.3f  cell %0d  exp %0d  %s", index,
             prn, doppler_hz, truth, true_cell, rtl_exp, $sformatf("fixed %.9f  double %.9f",
                                                                   fixed_stat, double_stat));
  endtask

  task test_loss(bit ci);
    int  first_capture = 0;
    int  last_capture = LOSS_CI_LAST;
    bit  found;
    real cn0 = LOSS_CN0;

    if (!ci) begin
      found = $value$plusargs("loss_first=%d", first_capture);
      found &= $value$plusargs("loss_last=%d", last_capture);
      if (!found || last_capture < first_capture) begin
        check(0, "top_loss needs +loss_first and +loss_last with first <= last");
        return;
      end

      // A higher level shows whether the true cell is placed right.
      if ($value$plusargs("loss_cn0=%f", cn0)) note($sformatf("C/N0 %.1f dB-Hz", cn0));
    end

    cycle_limit = 200_000 + CAPTURE_CYCLES * (last_capture - first_capture + 1);
    signal_begin(int'(test_seed), IF_HZ, 1.0);
    fe_mode = FE_OFF;
    reset_dut(5);
    fe_program(if_step(IF_HZ), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);
    ga_mdl_set_fe_mode(0);
    ga_mdl_keep_acc(1);
    for (int index = first_capture; index <= last_capture; index++) loss_capture(index, cn0);
    ga_mdl_keep_acc(0);
  endtask

  // ---------------------------------------------------------------------------
  // top_noiseless
  // ---------------------------------------------------------------------------
  // With no noise, IF 0 and Doppler 0 the mixer and the wipe-off use only
  // the exact table entries 7 and 2047, so both front ends give the same
  // captured samples and only the transform and the code spectrum round.
  //
  // RTL bound, per component of the output at scale 2^E (E the result EXP),
  // against the ideal Z = 8191 r with r the direct sum:
  //   transform  2 * 2047 * 2^Ec + max|Z| / 128, the 4.6 bound with the
  //              flat gain 2047 replaced by the spectrum full scale at 2^Ec
  //   spectrum   2^Ec / 2048 * sum over k of |X[k]| |dC[k]|, with dC the
  //              error of the model's stored code spectrum, which must itself
  //              stay within the 4.6 bound 2 + 2047 / 128 of its 12 bits
  // The magnitude formula moves by at most 45/64 of the component error and
  // its shift by 6 loses less than one unit, so
  //   |PEAK1 * 2^E - 8191/2 * mag(r)| <= 45/64 * (transform + spectrum) + 2^E.
  task test_noiseless();
    sat_t   sat;
    job_t   job;
    res_t   res;
    longint first;
    longint tag;
    int     chips         [CODE_LEN];
    int     code          [    GA_N];
    int     value_i       [    GA_N];
    int     value_q       [    GA_N];
    longint sum_i         [    GA_N];
    longint sum_q         [    GA_N];
    real    direct        [    GA_N];
    real    direct_max;
    real    component_max;
    real re, im;
    real worst;
    real peak_real, peak2_real, noise_real;
    int nibble;
    int packed_point;
    int bad;
    int argmax;
    int detect, bin, phase, peak1, peak2, exponent;
    int code_exp;
    int rtl_phase, rtl_peak, rtl_exp_result;
    real transform_term, spectrum_term, spectrum_error, bound, ideal, seen;
    real data_re, data_im, code_re, code_im, error_re, error_im, angle;
    logic [31:0] stored;

    cycle_limit = 600_000;
    signal_begin(int'(test_seed), 0.0, 0.0);
    sat = sat_make(rng.range(1, 32), 0.0, real'(rng.range(0, 2047)) + 0.5, NOISELESS_CN0);
    sat_add(sat);
    fe_mode = FE_OFF;
    reset_dut(5);
    fe_program(if_step(0.0), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);
    ga_mdl_set_fe_mode(0);

    job = sat_job(sat, 1, 1, THRESH_NORMAL, 1'b1, 0);
    job_push(job);
    samples_resume(FE_NOMINAL, first);
    results_collect(1, 300_000);
    res = sb_seen[$];
    tag = sb_cap_tag;
    check(tag >= first && tag <= first + TAG_SLACK, $sformatf(
          "tag 0x%0h outside 0x%0h .. 0x%0h", tag, first, first + TAG_SLACK));
    rtl_phase = res.phase[10:0];
    rtl_peak = res.peak1[17:0];
    rtl_exp_result = res.info[30:24];

    // exact capture, replayed points and code samples
    bad = 0;
    for (int n = 0; n < GA_N; n++) begin
      nibble = ga_mdl_cap_sample(n);
      value_i[n] = sample_value(nibble >> 2);
      value_q[n] = sample_value(nibble & 3);
      packed_point = ga_mdl_replay_point(0, 0, n);
      if (int'($signed(
              packed_point[15:0]
          )) != 2047 * value_i[n] || int'($signed(
              packed_point[31:16]
          )) != 2047 * value_q[n])
        bad++;
    end
    check(bad == 0, $sformatf("%0d replayed points are not 2047 times the sample", bad));
    for (int c = 0; c < CODE_LEN; c++) chips[c] = ga_mdl_code_chip(job.g2, c);
    for (int m = 0; m < GA_N; m++) code[m] = chips[(m*CODE_LEN)/GA_N] ? -1 : 1;

    // direct time-domain sum
    for (int n = 0; n < GA_N; n++) begin
      sum_i[n] = 0;
      sum_q[n] = 0;
      for (int m = 0; m < GA_N; m++) begin
        sum_i[n] += value_i[(m+n)%GA_N] * code[m];
        sum_q[n] += value_q[(m+n)%GA_N] * code[m];
      end
    end
    argmax = 0;
    component_max = 0.0;
    for (int n = 0; n < GA_N; n++) begin
      re = 2047.0 * real'(sum_i[n]);
      im = 2047.0 * real'(sum_q[n]);
      direct[n] = mag_double(re, im);
      if (direct[n] > direct[argmax]) argmax = n;
      if (abs_real(re) > component_max) component_max = abs_real(re);
      if (abs_real(im) > component_max) component_max = abs_real(im);
    end
    direct_max = direct[argmax];
    note($sformatf("direct sum peak %.1f at %0d", direct_max, argmax));

    // model in double mode, whole chain from the port samples
    ga_mdl_set_fe_mode(1);
    model_capture(tag, 1);
    bad = 0;
    for (int n = 0; n < GA_N; n++) begin
      nibble = ga_mdl_cap_sample(n);
      if (sample_value(nibble >> 2) != value_i[n] || sample_value(nibble & 3) != value_q[n]) bad++;
    end
    check(bad == 0, $sformatf("%0d captured samples differ between the two front ends", bad));
    void'(ga_mdl_job(1, job.g2, job.dopp, 1, 1, job.thresh));
    ga_mdl_result(detect, bin, phase, peak1, peak2, exponent);
    ga_mdl_result_real(peak_real, peak2_real, noise_real);
    check(abs_real(peak_real - direct_max) <= DOUBLE_TOL * direct_max, $sformatf(
          "double peak %.12g, direct sum %.12g", peak_real, direct_max));
    check(abs_real(direct[phase] - direct_max) <= DOUBLE_TOL * direct_max, $sformatf(
          "double peak at %0d, direct sum peak at %0d", phase, argmax));
    ga_mdl_corr_real(job.dopp, 0, job.g2);
    worst = 0.0;
    for (int n = 0; n < GA_N; n++) begin
      ga_mdl_corr_real_point(n, re, im);
      if (abs_real(re - 2047.0 * real'(sum_i[n])) > worst)
        worst = abs_real(re - 2047.0 * real'(sum_i[n]));
      if (abs_real(im - 2047.0 * real'(sum_q[n])) > worst)
        worst = abs_real(im - 2047.0 * real'(sum_q[n]));
    end
    check(worst <= DOUBLE_TOL * component_max, $sformatf(
          "double correlation differs from the direct sum by %.3g, peak component %.6g",
          worst,
          component_max
          ));
    ga_mdl_set_fe_mode(0);
    $display("NOISELESS  double  peak %.6f  direct %.6f  phase %0d  worst point error %.3g",
             peak_real, direct_max, phase, worst);

    // stored code spectrum against the exact spectrum 8191 conj(Code) / 2^Ec
    ga_mdl_code_program(job.g2);
    code_exp = ga_mdl_code_exp();
    spectrum_error = 0.0;
    spectrum_term = 0.0;
    for (int k = 0; k < GA_N; k++) begin
      data_re = 0.0;
      data_im = 0.0;
      code_re = 0.0;
      code_im = 0.0;
      for (int n = 0; n < GA_N; n++) begin
        angle = 2.0 * PI * real'((k * n) % GA_N) / real'(GA_N);
        data_re += real'(value_i[n]) * $cos(angle) + real'(value_q[n]) * $sin(angle);
        data_im += real'(value_q[n]) * $cos(angle) - real'(value_i[n]) * $sin(angle);
        code_re += real'(code[n]) * $cos(angle);
        code_im -= real'(code[n]) * $sin(angle);
      end
      stored   = ga_mdl_code_cs(bit_reverse(k));
      error_re = real'($signed(stored[11:0])) - CODE_SCALE * code_re / (2.0 ** code_exp);
      error_im = real'($signed(stored[23:12])) + CODE_SCALE * code_im / (2.0 ** code_exp);
      if (abs_real(error_re) > spectrum_error) spectrum_error = abs_real(error_re);
      if (abs_real(error_im) > spectrum_error) spectrum_error = abs_real(error_im);
      spectrum_term += 2047.0 * $sqrt(
          data_re * data_re + data_im * data_im
      ) * $sqrt(
          error_re * error_re + error_im * error_im
      );
    end
    spectrum_term *= (2.0 ** code_exp) / real'(GA_N);
    check(spectrum_error <= 2.0 + STORE_FULL / 128.0, $sformatf(
          "stored code spectrum off by %.2f units, bound %.2f",
          spectrum_error,
          2.0 + STORE_FULL / 128.0
          ));

    // RTL against the bound
    transform_term = 2.0 * STORE_FULL * (2.0 ** code_exp) + CODE_SCALE * component_max / 128.0;
    bound = 45.0 / 64.0 * (transform_term + spectrum_term) + 2.0 ** rtl_exp_result;
    ideal = CODE_SCALE / 2.0 * direct[rtl_phase];
    seen = real'(rtl_peak) * (2.0 ** rtl_exp_result);
    check(circular_gap(rtl_phase, argmax) <= 1, $sformatf(
          "RTL phase %0d, direct sum peak at %0d", rtl_phase, argmax));
    check(CODE_SCALE / 2.0 * (direct_max - direct[rtl_phase]) <= bound, $sformatf(
          "RTL phase %0d is below the direct peak by more than the bound", rtl_phase));
    check(abs_real(seen - ideal) <= bound, $sformatf(
          "RTL PEAK1 * 2^EXP %.6g, ideal %.6g, bound %.6g", seen, ideal, bound));
    $display("NOISELESS  code exp %0d  stored spectrum error %.3f  transform term %.4g  %s",
             code_exp, spectrum_error, transform_term, $sformatf("spectrum term %.4g",
                                                                 spectrum_term));
    $display("NOISELESS  rtl  peak1 %0d  exp %0d  scaled %.6g  ideal %.6g  error %.3g  %s",
             rtl_peak, rtl_exp_result, seen, ideal, seen - ideal,
             $sformatf("bound %.4g (%.3f %% of ideal)", bound, 100.0 * bound / ideal));
  endtask

  // ---------------------------------------------------------------------------
  // top_codes
  // ---------------------------------------------------------------------------
  // One job per PRN, the first capturing. The code stream of each job gives
  // the chips: sample n holds chip floor(n * 1023 / 2048), so chip c is
  // sample ceil(c * 2048 / 1023).
  task test_codes();
    logic   [CODE_LEN-1:0] codes          [PRN_COUNT];
    logic   [CODE_LEN-1:0] rotated;
    bit                    samples        [     GA_N];
    int                    beats;
    int                    bad;
    int                    first_ten;
    int                    value;
    int                    pairs = 0;
    int                    odd_values = 0;
    int                    histogram      [        3] = '{0, 0, 0};
    longint                start;
    job_t                  job;

    cycle_limit = 2_000_000;
    signal_begin(int'(test_seed), IF_HZ, 1.0);
    fe_mode = FE_NOMINAL;
    reset_dut(5);
    fe_program(if_step(IF_HZ), 32'd0, GA_DEC_STEP_RST, {22'd0, GA_QTHR_RST});
    reg_write(GA_REG_IRQ_ENABLE, IRQ_RESULT_BIT);

    for (int prn = 1; prn <= PRN_COUNT; prn++) begin
      job = job_new(prn, 32'd0, 1, 1, THRESH_NORMAL, prn == 1);
      reg_write(GA_REG_IRQ_STATUS, 32'h7);
      job_push(job);

      // code stream of this job's code program
      beats = 0;
      start = cycle;
      while (!irq) begin
        @(negedge clk);
        if (`TB_DUT.code_smp_valid) begin
          if (beats < CODE_BEATS) begin
            samples[2*beats]   = `TB_DUT.code_smp[0];
            samples[2*beats+1] = `TB_DUT.code_smp[1];
          end
          beats++;
        end
        if (cycle - start > 200_000) begin
          check(0, $sformatf("PRN %0d: no result within 200000 cycles", prn));
          break;
        end
      end
      check_eq($sformatf("PRN %0d code beats", prn), beats, CODE_BEATS);
      results_collect(1, 10_000);

      // chips, the sample rule and the model
      for (int c = 0; c < CODE_LEN; c++) codes[prn-1][c] = samples[(c*GA_N+CODE_LEN-1)/CODE_LEN];
      bad = 0;
      for (int n = 0; n < GA_N; n++) if (samples[n] != codes[prn-1][(n*CODE_LEN)/GA_N]) bad++;
      check(bad == 0, $sformatf("PRN %0d: %0d code samples break the chip rule", prn, bad));
      bad = 0;
      for (int c = 0; c < CODE_LEN; c++) if (codes[prn-1][c] != ga_mdl_code_chip(job.g2, c)) bad++;
      check(bad == 0, $sformatf("PRN %0d: %0d chips differ from the model", prn, bad));
      first_ten = 0;
      for (int c = 0; c < 10; c++) first_ten = (first_ten << 1) | int'(codes[prn-1][c]);
      check_eq($sformatf("PRN %0d first ten chips", prn), first_ten, first_chips[prn-1]);
      check_eq($sformatf("PRN %0d ones", prn), $countones(codes[prn-1]), CODE_ONES);
    end

    // cross-correlation at every lag, 1023 - 2 * disagreements
    for (int a = 0; a < PRN_COUNT; a++) begin
      for (int b = a + 1; b < PRN_COUNT; b++) begin
        rotated = codes[b];
        for (int lag = 0; lag < CODE_LEN; lag++) begin
          value = CODE_LEN - 2 * $countones(codes[a] ^ rotated);
          case (value)
            -1:  histogram[0]++;
            -65: histogram[1]++;
            63:  histogram[2]++;
            default: begin
              if (odd_values == 0)
                note($sformatf("PRN %0d and %0d at lag %0d: %0d", a + 1, b + 1, lag, value));
              odd_values++;
            end
          endcase
          rotated = {rotated[0], rotated[CODE_LEN-1:1]};
        end
        pairs++;
      end
    end
    check_eq("code pairs", pairs, PRN_COUNT * (PRN_COUNT - 1) / 2);
    check(odd_values == 0, $sformatf("%0d cross-correlation values outside -1, -65, 63", odd_values
          ));
    $display("CODES  pairs %0d  lags %0d  values -1: %0d  -65: %0d  63: %0d  other: %0d", pairs,
             pairs * CODE_LEN, histogram[0], histogram[1], histogram[2], odd_values);
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "top_loss": test_loss(1'b0);
      "top_loss_ci": test_loss(1'b1);
      "top_noiseless": test_noiseless();
      "top_codes": test_codes();
      default: super.run(name);
    endcase
  endtask

endclass
