/* =============================================================================
 * test_model.c : reference model self-test
 * ============================================================================= */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "ga_model.h"

#define TWO_PI 6.283185307179586476925286766559

/* DPI layer, driven here as plain C */
void ga_mdl_fft_set_input(int n, int re, int im);
void ga_mdl_fft_set_cs(int p, int re, int im);
void ga_mdl_fft_corr(void);
void ga_mdl_code_program(int g2_init);
int  ga_mdl_fft_shift(int pass);
int  ga_mdl_fft_point(int pass, int p);
int  ga_mdl_fft_exp(void);
int  ga_mdl_code_cs(int p);
int  ga_mdl_code_exp(void);
void ga_sig_init(int seed, double if_hz, double noise_sigma);
void ga_sig_add(int g2_init, double doppler_hz, double code_phase_samples,
                double cn0_dbhz, int nav_flip_ms);
int  ga_sig_next(void);
void ga_mdl_reset(void);
void ga_mdl_set_fe_mode(int mode);
void ga_mdl_fe_config(int if_step, int osc_offset, int dec_step, int quant_thresh);
void ga_mdl_capture_begin(int len_ms);
void ga_mdl_port_sample(int fe_iq);
int  ga_mdl_capture_done(void);
int  ga_mdl_job(int mode, int g2_init, int dopp, int bins, int len_ms, int thresh);
void ga_mdl_result(int *detect, int *bin, int *phase, int *peak1, int *peak2, int *exp);
void ga_mdl_result_real(double *peak1, double *peak2, double *noise_mean);
int  ga_mdl_g2_for_prn(int prn);
int  ga_mdl_code_chip(int g2_init, int chip);

/* -----------------------------------------------------------------------------
 * Checking
 * ----------------------------------------------------------------------------- */
static int  total_checks, total_failures;
static int  group_checks, group_failures;
static char group_name[64];

#define CHECK(cond, ...)                                  \
  do {                                                    \
    group_checks++;                                       \
    if (!(cond)) {                                        \
      group_failures++;                                   \
      if (group_failures <= 10) {                         \
        printf("  mismatch: ");                           \
        printf(__VA_ARGS__);                              \
        printf("\n");                                     \
      }                                                   \
    }                                                     \
  } while (0)

static void group_begin(const char *name)
{
  snprintf(group_name, sizeof(group_name), "%s", name);
  group_checks   = 0;
  group_failures = 0;
}

static void group_end(void)
{
  printf("%-4s %-28s %d checks, %d failed\n",
         (group_failures || !group_checks) ? "FAIL" : "ok", group_name,
         group_checks, group_failures);
  if (!group_checks)
    total_failures++;
  total_checks   += group_checks;
  total_failures += group_failures;
}

static uint64_t rng_state = 0x2545f4914f6cdd1dull;

static uint32_t rand32(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

static int rand_range(int lo, int hi)
{
  return lo + (int)(rand32() % (uint32_t)(hi - lo + 1));
}

static int16_t low16(int w)  { return (int16_t)(w & 0xffff); }
static int16_t high16(int w) { return (int16_t)(((uint32_t)w >> 16) & 0xffff); }

static int circular_distance(int a, int b)
{
  int d = abs(a - b) % GA_N;
  return d > GA_N / 2 ? GA_N - d : d;
}

/* =============================================================================
 * Tables
 * ============================================================================= */
static void test_tables(void)
{
  static const int mc[16] = { 7, 6, 5, 3, 0, -3, -5, -6, -7, -6, -5, -3, 0, 3, 5, 6 };
  static const int ms[16] = { 0, 3, 5, 6, 7, 6, 5, 3, 0, -3, -5, -6, -7, -6, -5, -3 };
  int t, u, k;

  group_begin("tables");
  for (t = 0; t < 16; t++) {
    CHECK(ga_tables_mix_cos(t) == mc[t], "MC[%d] %d", t, ga_tables_mix_cos(t));
    CHECK(ga_tables_mix_sin(t) == ms[t], "MS[%d] %d", t, ga_tables_mix_sin(t));
  }
  for (u = 0; u < 1024; u++) {
    double c = 2047.0 * cos(TWO_PI * u / 1024.0), s = 2047.0 * sin(TWO_PI * u / 1024.0);
    CHECK(fabs(ga_tables_wipe_cos(u) - c) <= 0.5 && fabs(ga_tables_wipe_sin(u) - s) <= 0.5,
          "wipe %d", u);
  }
  for (k = 0; k < 1024; k++) {
    double c = 16384.0 * cos(TWO_PI * k / 2048.0), s = 16384.0 * sin(TWO_PI * k / 2048.0);
    CHECK(fabs(ga_tables_tw_re(k) - c) <= 0.5 && fabs(ga_tables_tw_im(k) - s) <= 0.5,
          "twiddle %d", k);
  }
  CHECK(ga_tables_tw_re(0) == 16384 && ga_tables_tw_im(0) == 0, "twiddle 0");
  CHECK(ga_tables_tw_re(512) == 0 && ga_tables_tw_im(512) == 16384, "twiddle 512");
  CHECK(ga_tables_wipe_cos(0) == 2047 && ga_tables_wipe_sin(256) == 2047, "wipe peaks");
  group_end();
}

/* =============================================================================
 * Gold codes
 * ============================================================================= */
static void test_codes(void)
{
  /* first ten chips in octal, IS-GPS-200 table 3-Ia */
  static const int first_octal[32] = {
    01440, 01620, 01710, 01744, 01133, 01455, 01131, 01454,
    01626, 01504, 01642, 01750, 01764, 01772, 01775, 01776,
    01156, 01467, 01633, 01715, 01746, 01763, 01063, 01706,
    01743, 01761, 01770, 01774, 01127, 01453, 01625, 01712
  };
  static int8_t code[32][GA_CODE_LEN];
  int prn, other, lag, c, bad_values = 0, pairs = 0;

  group_begin("gold codes");
  for (prn = 1; prn <= 32; prn++) {
    uint8_t chips[GA_CODE_LEN];
    int g2 = ga_mdl_g2_for_prn(prn), ones = 0, first = 0;
    ga_code_chips(g2, chips);
    for (c = 0; c < GA_CODE_LEN; c++) {
      ones += chips[c];
      code[prn - 1][c] = chips[c] ? -1 : 1;
    }
    for (c = 0; c < 10; c++)
      first = (first << 1) | chips[c];
    CHECK(ones == 512, "PRN %d has %d ones", prn, ones);
    CHECK(first == first_octal[prn - 1], "PRN %d first chips %04o", prn, first);
    CHECK(ga_mdl_code_chip(g2, 17) == chips[17] && ga_mdl_code_chip(g2, 1022) == chips[1022],
          "PRN %d chip access", prn);
  }
  CHECK(ga_mdl_g2_for_prn(0) < 0 && ga_mdl_g2_for_prn(33) < 0, "PRN range");

  for (prn = 0; prn < 32; prn++) {
    for (other = prn; other < 32; other++) {
      for (lag = 0; lag < GA_CODE_LEN; lag++) {
        int sum = 0, i = lag;
        for (c = 0; c < GA_CODE_LEN; c++) {
          sum += code[prn][c] * code[other][i];
          if (++i == GA_CODE_LEN)
            i = 0;
        }
        if (prn == other && lag == 0) {
          CHECK(sum == GA_CODE_LEN, "PRN %d autocorrelation %d", prn + 1, sum);
          continue;
        }
        if (sum != -1 && sum != -65 && sum != 63)
          bad_values++;
      }
      if (prn != other)
        pairs++;
    }
  }
  CHECK(bad_values == 0, "%d correlation values outside {-1, -65, 63}", bad_values);
  CHECK(pairs == 496, "pairs %d", pairs);
  group_end();
}

/* =============================================================================
 * Forward and inverse transform with a unit code spectrum
 * ============================================================================= */
static int    check_bound;
static double category_worst;

static double roundtrip_case(const char *name, const ga_point *in)
{
  uint32_t max_in = 0;
  double   bound, worst = 0.0;
  int      n, e, shifts = 0, pass;

  for (n = 0; n < GA_N; n++) {
    uint32_t a = (uint32_t)abs(in[n].re), b = (uint32_t)abs(in[n].im);
    if (a > max_in) max_in = a;
    if (b > max_in) max_in = b;
    ga_mdl_fft_set_input(n, in[n].re, in[n].im);
  }
  for (n = 0; n < GA_N; n++)
    ga_mdl_fft_set_cs(n, 2047, 0);
  ga_mdl_fft_corr();
  e = ga_mdl_fft_exp();
  for (pass = 0; pass <= GA_PASS_P20; pass++)
    shifts += ga_mdl_fft_shift(pass);
  CHECK(e == shifts, "%s: exponent %d, shifts %d", name, e, shifts);

  bound = 2.0 + max_in / 128.0;
  for (n = 0; n < GA_N; n++) {
    int    w  = ga_mdl_fft_point(GA_PASS_P20, n);
    double er = fabs(ldexp(low16(w), e) / 2047.0 - in[n].re);
    double ei = fabs(ldexp(high16(w), e) / 2047.0 - in[n].im);
    if (er > worst) worst = er;
    if (ei > worst) worst = ei;
  }
  if (check_bound)
    CHECK(worst <= bound, "%s: error %.3f above bound %.3f (E = %d)", name, worst, bound, e);
  if (worst / bound > category_worst)
    category_worst = worst / bound;
  return worst / bound;
}

static void category_report(const char *name)
{
  printf("     %-18s worst error / bound %.3f\n", name, category_worst);
  category_worst = 0.0;
}

static void test_roundtrip(void)
{
  static ga_point in[GA_N];
  static ga_model m;
  int  n, trial, k;
  long overflow_before = ga_overflow_count();

  group_begin(check_bound ? "transform error bound" : "transform round trip");
  ga_model_init(&m);

  /* random components */
  for (trial = 0; trial < 40; trial++) {
    int amp = trial < 20 ? 8685 : rand_range(1, 8685);
    for (n = 0; n < GA_N; n++) {
      in[n].re = rand_range(-amp, amp);
      in[n].im = rand_range(-amp, amp);
    }
    roundtrip_case("random", in);
  }
  category_report("random");

  /* replayed points of random captures */
  for (trial = 0; trial < 20; trial++) {
    for (n = 0; n < GA_N; n++)
      ga_model_cap_write(&m, n, (int)(rand32() & 15));
    ga_replay_exact(&m, rand32(), 0, in);
    roundtrip_case("replayed", in);
  }
  category_report("replayed");

  /* corners with random signs */
  for (trial = 0; trial < 20; trial++) {
    for (n = 0; n < GA_N; n++) {
      in[n].re = (rand32() & 1) ? 8685 : -8685;
      in[n].im = (rand32() & 1) ? 8685 : -8685;
    }
    roundtrip_case("corners", in);
  }
  category_report("corners");

  /* constant, impulse, alternating, tones */
  for (n = 0; n < GA_N; n++) { in[n].re = 8685; in[n].im = -8685; }
  roundtrip_case("constant", in);
  for (n = 0; n < GA_N; n++) { in[n].re = -8685; in[n].im = -8685; }
  roundtrip_case("constant negative", in);
  category_report("constant");
  for (k = 0; k < 4; k++) {
    int at = k == 0 ? 0 : rand_range(0, GA_N - 1);
    memset(in, 0, sizeof(in));
    in[at].re = 8685;
    in[at].im = (k & 1) ? -8685 : 8685;
    roundtrip_case("impulse", in);
  }
  category_report("impulse");
  for (n = 0; n < GA_N; n++) { in[n].re = (n & 1) ? -8685 : 8685; in[n].im = 0; }
  roundtrip_case("alternating", in);
  category_report("alternating");
  for (k = 0; k < 12; k++) {
    int    bin = k < 4 ? k * 512 + 1 : rand_range(0, GA_N - 1);
    double amp = k & 1 ? 6141.0 : 8685.0;
    for (n = 0; n < GA_N; n++) {
      double a = TWO_PI * (double)bin * n / GA_N;
      in[n].re = (int32_t)lround(amp * cos(a));
      in[n].im = (int32_t)lround(amp * sin(a));
    }
    roundtrip_case("tone", in);
  }
  category_report("tone");

  /* small values, where rounding dominates */
  for (trial = 0; trial < 20; trial++) {
    int amp = 1 + trial % 5;
    for (n = 0; n < GA_N; n++) {
      in[n].re = rand_range(-amp, amp);
      in[n].im = rand_range(-amp, amp);
    }
    roundtrip_case("small", in);
  }
  category_report("small");
  memset(in, 0, sizeof(in));
  roundtrip_case("zero", in);
  category_report("zero");

  CHECK(ga_overflow_count() == overflow_before, "16-bit overflow in %ld words",
        ga_overflow_count() - overflow_before);
  group_end();
}

/* =============================================================================
 * Code program against a double transform
 * ============================================================================= */
static int bitrev11(int p)
{
  int r = 0, b;
  for (b = 0; b < GA_LOG2N; b++)
    r |= ((p >> b) & 1) << (GA_LOG2N - 1 - b);
  return r;
}

static void test_code_program(void)
{
  static double re[GA_N], im[GA_N];
  int prn, p;

  group_begin("code program");
  for (prn = 1; prn <= 32; prn += 5) {
    int    g2 = ga_mdl_g2_for_prn(prn), ec, shifts = 0, pass;
    double peak = 0.0, worst = 0.0;

    ga_mdl_code_program(g2);
    ec = ga_mdl_code_exp();
    for (pass = GA_PASS_CODE_LOAD; pass <= GA_PASS_CODE_LAST; pass++)
      shifts += ga_mdl_fft_shift(pass);
    CHECK(ec == shifts, "PRN %d: E_c %d, shifts %d", prn, ec, shifts);
    CHECK(ga_mdl_fft_shift(GA_PASS_CODE_LOAD) == 0, "load shift");

    ga_code_samples_double(g2, re);
    memset(im, 0, sizeof(im));
    ga_fft_double(re, im, 0);
    for (p = 0; p < GA_N; p++) {
      double m = hypot(re[p], im[p]) * 8191.0;
      if (m > peak) peak = m;
    }
    for (p = 0; p < GA_N; p++) {
      int    w  = ga_mdl_code_cs(p);
      int    cr = (int)((uint32_t)w << 20) >> 20;
      int    ci = (int)((uint32_t)w << 8) >> 20;
      int    k  = bitrev11(p);
      int    pt = ga_mdl_fft_point(GA_PASS_CODE_LAST, p);
      double dr = ldexp(cr, ec) - 8191.0 * re[k];
      double di = ldexp(ci, ec) + 8191.0 * im[k];
      double d  = hypot(dr, di);
      if (d > worst) worst = d;
      CHECK(low16(pt) == cr && high16(pt) == ci, "PRN %d: pass 43 point %d", prn, p);
      CHECK(abs(cr) <= 2047 && abs(ci) <= 2047, "PRN %d: clip at %d", prn, p);
    }
    /* ordering and conjugation, not precision */
    CHECK(worst <= 0.01 * peak, "PRN %d: spectrum error %.0f of peak %.0f", prn, worst, peak);
  }
  group_end();
}

/* =============================================================================
 * Noiseless capture, double correlation against a direct sum
 * ============================================================================= */
static void build_code_capture(ga_model *m, int g2, int tau, int len_ms)
{
  uint8_t chips[GA_CODE_LEN];
  int ms, n;

  ga_code_chips(g2, chips);
  for (ms = 0; ms < len_ms; ms++)
    for (n = 0; n < GA_N; n++) {
      int bit = chips[(((n - tau + GA_N) % GA_N) * GA_CODE_LEN) / GA_N];
      /* I = +-3, Q = +-1 with the sign of the code */
      ga_model_cap_write(m, ms * GA_N + n, (bit << 3) | (1 << 2) | (bit << 1));
    }
  ga_model_cap_set_len(m, len_ms);
}

static void test_noiseless_double(void)
{
  static ga_model m;
  static double   x_re[GA_N], x_im[GA_N], code[GA_N];
  uint8_t  chips[GA_CODE_LEN];
  uint32_t freqs[2] = { 0u, 3u * GA_BIN_STEP + 12345u };
  int      g2 = ga_g2_for_prn(19), tau = 777, f, n, k;

  group_begin("noiseless double");
  ga_model_init(&m);
  build_code_capture(&m, g2, tau, 2);
  ga_code_chips(g2, chips);
  for (n = 0; n < GA_N; n++)
    code[n] = chips[(n * GA_CODE_LEN) / GA_N] ? -1.0 : 1.0;

  for (f = 0; f < 2; f++) {
    double peak = 0.0, worst = 0.0, direct_peak_re = 0.0, direct_peak_im = 0.0;
    for (n = 0; n < GA_N; n++) {
      int    nib = ga_model_cap_sample(&m, n);
      double vi  = ga_sample_value(nib >> 2), vq = ga_sample_value(nib);
      double a   = TWO_PI * (double)((uint32_t)n * freqs[f]) / 4294967296.0;
      x_re[n] = 2047.0 * (vi * cos(a) + vq * sin(a));
      x_im[n] = 2047.0 * (vq * cos(a) - vi * sin(a));
    }
    ga_model_corr_cell_double(&m, freqs[f], 0, g2);
    for (n = 0; n < GA_N; n++) {
      double sr = 0.0, si = 0.0;
      for (k = 0; k < GA_N; k++) {
        sr += x_re[(k + n) % GA_N] * code[k];
        si += x_im[(k + n) % GA_N] * code[k];
      }
      if (n == tau) {
        direct_peak_re = sr;
        direct_peak_im = si;
      }
      if (hypot(sr, si) > peak) peak = hypot(sr, si);
      if (hypot(m.corr_re[n] - sr, m.corr_im[n] - si) > worst)
        worst = hypot(m.corr_re[n] - sr, m.corr_im[n] - si);
    }
    CHECK(fabs(hypot(direct_peak_re, direct_peak_im) - peak) < 1e-9 * peak,
          "carrier %u: direct peak not at tau", freqs[f]);
    CHECK(hypot(m.corr_re[tau] - direct_peak_re, m.corr_im[tau] - direct_peak_im)
            <= 1e-9 * hypot(direct_peak_re, direct_peak_im),
          "carrier %u: peak differs from the direct sum", freqs[f]);
    CHECK(worst <= 1e-9 * peak, "carrier %u: relative error %.3g", freqs[f], worst / peak);
    if (f == 0) {
      double expect = 2.0 * ga_mag_double(direct_peak_re, direct_peak_im);
      CHECK(fabs(expect - 2.0 * 2047.0 * 2048.0 * (3.0 * 15.0 / 16.0 + 15.0 / 32.0))
              < 1e-6 * expect, "zero carrier peak %.1f", expect);
      CHECK(ga_model_job(&m, GA_MODE_DOUBLE, g2, 0u, 5, 2, 32) == GA_ST_OK, "job status");
      CHECK(m.result.bin == 2 && m.result.phase == tau, "double job bin %d phase %d",
            m.result.bin, m.result.phase);
      CHECK(fabs(m.result.peak1_real - expect) <= 1e-9 * expect,
            "double job peak %.6f, direct %.6f", m.result.peak1_real, expect);
      CHECK(m.result.detect == 1, "double job detect");
      CHECK(ga_model_job(&m, GA_MODE_EXACT, g2, 0u, 5, 2, 32) == GA_ST_OK, "job status");
      CHECK(m.result.bin == 2 && m.result.phase == tau, "exact job bin %d phase %d",
            m.result.bin, m.result.phase);
      CHECK(m.result.detect == 1, "exact job detect");
    }
  }

  /* the bit-exact cell has the same shape as the double one */
  {
    static ga_point cs[GA_N], x[GA_N], y[GA_N];
    int    ec = ga_code_program(g2, cs, NULL, NULL), em;
    double peak = 0.0, worst = 0.0;
    ga_replay_exact(&m, freqs[1], 1, x);
    em = ec + ga_corr_program(x, cs, y, NULL, NULL);
    ga_model_corr_cell_double(&m, freqs[1], 1, g2);
    for (n = 0; n < GA_N; n++) {
      double d = hypot(ldexp(y[n].re, em) / 8191.0 - m.corr_re[n],
                       ldexp(y[n].im, em) / 8191.0 - m.corr_im[n]);
      if (hypot(m.corr_re[n], m.corr_im[n]) > peak) peak = hypot(m.corr_re[n], m.corr_im[n]);
      if (d > worst) worst = d;
    }
    CHECK(worst <= 0.01 * peak, "exact against double cell: %.4f of peak", worst / peak);
  }
  CHECK(ga_model_job(&m, GA_MODE_EXACT, g2, 0u, 1, 3, 32) == GA_ST_NO_CAPTURE, "NO_CAPTURE");
  CHECK(m.result.detect == 0 && m.result.peak1 == 0 && m.result.phase == 0, "NO_CAPTURE fields");
  group_end();
}

/* =============================================================================
 * Front end
 * ============================================================================= */
static void test_front_end(void)
{
  static ga_model m, d;
  uint32_t dec = GA_FE_DEC_RST;
  uint64_t expect_port;
  int      k, s;
  int      mode_mismatch = 0;

  group_begin("front end");
  ga_model_init(&m);
  ga_model_init(&d);

  /* capture length in port samples */
  expect_port = ((uint64_t)2 * GA_N * 4294967296ull + dec - 1) / dec;
  ga_model_fe_config(&m, 0u, 0u, dec, 37u);
  ga_model_capture_begin(&m, 2);
  for (k = 0; !(m.cap_len > 0); k++)
    ga_model_port_sample(&m, 0x5);
  CHECK((uint64_t)k == expect_port, "2 ms took %d port samples, expected %llu", k,
        (unsigned long long)expect_port);
  for (s = 0; s < 2 * GA_N; s++)
    CHECK(ga_model_cap_sample(&m, s) == 0x5, "constant input sample %d = %x", s,
          ga_model_cap_sample(&m, s));
  ga_model_port_sample(&m, 0xA);
  CHECK(m.cap_count == 2 * GA_N, "sample after the capture was stored");

  /* windows of 7 or 8 */
  ga_model_capture_begin(&m, 1);
  {
    int last = 0, shortest = 99, longest = 0;
    for (k = 1; m.cap_running; k++) {
      int before = m.cap_count;
      ga_model_port_sample(&m, (int)(rand32() & 15));
      if (m.cap_count != before) {
        if (k - last < shortest) shortest = k - last;
        if (k - last > longest) longest = k - last;
        last = k;
      }
    }
    CHECK(shortest == 7 && longest == 8, "windows %d to %d", shortest, longest);
  }

  /* registers are latched at capture start */
  ga_model_fe_config(&m, 0u, 0u, dec, 1000u);
  ga_model_capture_begin(&m, 1);
  ga_model_fe_config(&m, 0u, 0u, dec, 37u);
  for (k = 0; m.cap_running; k++)
    ga_model_port_sample(&m, 0x5);
  CHECK(ga_model_cap_sample(&m, 5) == 0x0, "threshold not latched");

  /* A zero step hits exact table values, so both mixers must agree. Other
     steps differ by design, because the table index drops 28 phase bits. */
  ga_model_fe_config(&m, 0u, 0u, dec, 37u);
  ga_model_fe_config(&d, 0u, 0u, dec, 37u);
  m.fe_mode = GA_MODE_EXACT;
  d.fe_mode = GA_MODE_DOUBLE;
  ga_model_capture_begin(&m, 1);
  ga_model_capture_begin(&d, 1);
  while (m.cap_running) {
    int v = (int)(rand32() & 15);
    ga_model_port_sample(&m, v);
    ga_model_port_sample(&d, v);
  }
  for (k = 0; k < GA_N; k++)
    mode_mismatch += ga_model_cap_sample(&m, k) != ga_model_cap_sample(&d, k);
  CHECK(mode_mismatch == 0, "%d samples differ between mixer modes at step 0", mode_mismatch);

  /* mixer sign: a port tone at +IF comes out at zero frequency */
  {
    double acc_i = 0.0, acc_q = 0.0;
    ga_model_fe_config(&m, 0x12345678u, 0u, dec, 37u);
    m.fe_mode = GA_MODE_EXACT;
    ga_model_capture_begin(&m, 1);
    for (k = 0; m.cap_running; k++) {
      double a  = TWO_PI * (double)((uint32_t)k * 0x12345678u) / 4294967296.0 + 0.3;
      int    iq = ((cos(a) < 0) << 3) | (1 << 2) | ((sin(a) < 0) << 1) | 1;
      ga_model_port_sample(&m, iq);
    }
    for (k = 0; k < GA_N; k++) {
      int nib = ga_model_cap_sample(&m, k);
      acc_i += ga_sample_value(nib >> 2);
      acc_q += ga_sample_value(nib);
    }
    CHECK(hypot(acc_i, acc_q) > 0.8 * 3.0 * GA_N, "tone not at zero frequency (%.0f, %.0f)",
          acc_i, acc_q);
  }
  group_end();
}

/* =============================================================================
 * Accumulation, exponents and peak rules
 * ============================================================================= */
static void test_accumulation(void)
{
  static ga_model m;
  static ga_point cs[GA_N], x[GA_N], y[GA_N];
  static uint32_t acc[GA_N];
  uint32_t centre = 0xFFF00000u + 777u;
  int      g2 = ga_g2_for_prn(3), bins = 3, len = 3, k, ms, n, ec;
  int      word_mismatch = 0, exp_mismatch = 0;

  group_begin("accumulation");
  ga_model_init(&m);
  for (n = 0; n < len * GA_N; n++)
    ga_model_cap_write(&m, n, (int)(rand32() & 15));
  ga_model_cap_set_len(&m, len);
  CHECK(ga_model_keep_acc(&m, 1) == 0, "keep_acc");
  CHECK(ga_model_job(&m, GA_MODE_EXACT, g2, centre, bins, len, 0) == GA_ST_OK, "status");

  ec = ga_code_program(g2, cs, NULL, NULL);
  for (k = 0; k < bins; k++) {
    uint32_t freq = centre + (uint32_t)((k - bins / 2) * (1 << 20));
    int      e_acc = 0;
    for (ms = 0; ms < len; ms++) {
      int em;
      ga_replay_exact(&m, freq, ms, x);
      em = ec + ga_corr_program(x, cs, y, NULL, NULL);
      exp_mismatch += em != m.cell_exp[k][ms];
      for (n = 0; n < GA_N; n++) {
        uint32_t mag = (uint32_t)ga_mag_exact(y[n]);
        if (ms == 0) {
          acc[n] = mag;
        } else {
          int e = em > e_acc ? em : e_acc;
          uint32_t old_part = e - e_acc >= 18 ? 0 : acc[n] >> (e - e_acc);
          uint32_t new_part = e - em >= 18 ? 0 : mag >> (e - em);
          acc[n] = old_part + new_part;
        }
        word_mismatch += acc[n] != m.acc_keep[((size_t)k * GA_CAP_MS_MAX + ms) * GA_N + n];
      }
      e_acc = ms == 0 ? em : (em > e_acc ? em : e_acc);
      exp_mismatch += e_acc != m.acc_keep_exp[k][ms];
    }
    CHECK(m.bins[k].exp == e_acc, "bin %d exponent", k);
  }
  CHECK(word_mismatch == 0, "%d accumulator words differ", word_mismatch);
  CHECK(exp_mismatch == 0, "%d exponents differ", exp_mismatch);
  ga_model_free(&m);

  /* magnitude extremes */
  {
    ga_point z = { -32768, -32768 }, w = { 3, -64 };
    CHECK(ga_mag_exact(z) == 23040, "magnitude of -32768 %d", ga_mag_exact(z));
    CHECK(ga_mag_exact(w) == (30 * 64 + 15 * 3) >> 6, "magnitude (3, -64)");
  }

  /* peak rules */
  {
    ga_bin_result r;
    memset(acc, 0, sizeof(acc));
    acc[5] = 100; acc[900] = 100; acc[7] = 99; acc[8] = 98;
    ga_scan_exact(acc, &r);
    CHECK(r.phase == 5 && r.peak1 == 100 && r.peak2 == 100, "tie: phase %d peak2 %d",
          r.phase, r.peak2);
    memset(acc, 0, sizeof(acc));
    acc[0] = 500; acc[2046] = 400; acc[2047] = 400; acc[1] = 400; acc[2] = 400;
    acc[3] = 300; acc[2045] = 301;
    ga_scan_exact(acc, &r);
    CHECK(r.phase == 0 && r.peak2 == 301, "wrap exclusion: peak2 %d", r.peak2);
    acc[2045] = 0;
    ga_scan_exact(acc, &r);
    CHECK(r.peak2 == 300, "distance 3 allowed: peak2 %d", r.peak2);
    memset(acc, 0, sizeof(acc));
    ga_scan_exact(acc, &r);
    CHECK(r.phase == 0 && r.peak1 == 0 && r.peak2 == 0, "all zero");

    CHECK(!ga_peak_greater(1u << 17, 0, 1, 17) && !ga_peak_greater(1, 17, 1u << 17, 0),
          "equal products");
    CHECK(ga_peak_greater(1, 18, 0x3ffff, 0), "2^18 beats 2^18 - 1");
    CHECK(!ga_peak_greater(3, 5, 1, 7) && ga_peak_greater(1, 7, 3, 5), "96 against 128");
    CHECK(ga_peak_greater(1, 67, 0x3ffff, 0) && !ga_peak_greater(0, 67, 1, 0), "wide exponents");
  }
  group_end();
}

/* =============================================================================
 * Generator and front end, end to end
 * ============================================================================= */
typedef struct {
  const char *name;
  int         prn;
  double      doppler, phase, cn0, sigma;
  int         flip, fe_mode, len;
} scenario;

static void test_generator(void)
{
  static const scenario cases[] = {
    { "noiseless",             7,   1500.0, 1234.0, 45.0, 0.0, -1, 0, 4 },
    { "noiseless, front end 1", 7,  1500.0, 1234.0, 45.0, 0.0, -1, 1, 4 },
    { "noiseless, fraction",   24, -3000.0,   10.6, 45.0, 0.0, -1, 0, 2 },
    { "noisy, 48 dB-Hz",       12,  2500.0, 2000.0, 48.0, 1.0, -1, 0, 4 },
    { "noisy, data flip",      31, -4500.0,  555.0, 48.0, 1.0,  2, 0, 4 },
  };
  double if_hz = 4.092e6;
  int    if_step = (int)(uint32_t)llround(if_hz * 4294967296.0 / 16.368e6);
  size_t c;

  group_begin("generator end to end");
  CHECK((uint32_t)if_step == 0x40000000u, "FE_IF %08x", (uint32_t)if_step);
  for (c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    const scenario *sc = &cases[c];
    int g2 = ga_mdl_g2_for_prn(sc->prn), mode;
    int bins = 21, expect_bin = bins / 2 + (int)lround(sc->doppler / 500.0);
    int expect_phase = (int)floor(sc->phase);

    ga_sig_init(1000 + (int)c, if_hz, sc->sigma);
    ga_sig_add(g2, sc->doppler, sc->phase, sc->cn0, sc->flip);
    ga_mdl_reset();
    ga_mdl_set_fe_mode(sc->fe_mode);
    ga_mdl_fe_config(if_step, 0, (int)GA_FE_DEC_RST, 37);
    ga_mdl_capture_begin(sc->len);
    while (!ga_mdl_capture_done())
      ga_mdl_port_sample(ga_sig_next());
    ga_mdl_set_fe_mode(0);

    for (mode = 0; mode < 2; mode++) {
      int det, bin, phase, p1, p2, e;
      double r1, r2, noise;
      CHECK(ga_mdl_job(mode, g2, 0, bins, sc->len, 40) == 0, "%s: status", sc->name);
      ga_mdl_result(&det, &bin, &phase, &p1, &p2, &e);
      ga_mdl_result_real(&r1, &r2, &noise);
      CHECK(bin == expect_bin, "%s, mode %d: bin %d, expected %d", sc->name, mode, bin,
            expect_bin);
      CHECK(circular_distance(phase, expect_phase) <= 1 ||
            circular_distance(phase, expect_phase + 1) <= 1,
            "%s, mode %d: phase %d, expected %.1f", sc->name, mode, phase, sc->phase);
      CHECK(det == 1, "%s, mode %d: no detection (%.3g / %.3g)", sc->name, mode, r1, r2);
      printf("     %-24s mode %d  bin %2d  phase %4d  peak1/peak2 %5.2f  peak1/noise %6.2f\n",
             sc->name, mode, bin, phase, r1 / r2, r1 / noise);
    }
  }

  /* determinism and packing */
  {
    int first[64], k, same = 1, range_ok = 1;
    ga_sig_init(42, if_hz, 1.0);
    ga_sig_add(ga_mdl_g2_for_prn(1), 0.0, 0.0, 45.0, -1);
    for (k = 0; k < 64; k++) {
      first[k] = ga_sig_next();
      range_ok &= first[k] >= 0 && first[k] <= 15;
    }
    ga_sig_init(42, if_hz, 1.0);
    ga_sig_add(ga_mdl_g2_for_prn(1), 0.0, 0.0, 45.0, -1);
    for (k = 0; k < 64; k++)
      same &= ga_sig_next() == first[k];
    CHECK(same, "seed does not repeat");
    CHECK(range_ok, "packing range");
  }

  /* noise statistics: magnitude bit set for |v| >= sigma about 31.7% of the time */
  {
    int k, mags = 0, signs = 0, count = 200000;
    ga_sig_init(7, if_hz, 1.0);
    for (k = 0; k < count; k++) {
      int v = ga_sig_next();
      mags  += ((v >> 2) & 1) + (v & 1);
      signs += ((v >> 3) & 1) + ((v >> 1) & 1);
    }
    CHECK(fabs(mags / (2.0 * count) - 0.3173) < 0.005, "magnitude rate %.4f",
          mags / (2.0 * count));
    CHECK(fabs(signs / (2.0 * count) - 0.5) < 0.005, "sign rate %.4f", signs / (2.0 * count));
  }
  group_end();
}

/* =============================================================================
 * Main
 * ============================================================================= */
int main(int argc, char **argv)
{
  clock_t start = clock();
  const char *name = "model_selftest";

  if (argc > 1 && strcmp(argv[1], "--bound") == 0) {
    check_bound = 1;
    name        = "model_fft_bound";
    test_roundtrip();
  } else {
    test_tables();
    test_codes();
    test_roundtrip();
    test_code_program();
    test_noiseless_double();
    test_front_end();
    test_accumulation();
    test_generator();
  }

  printf("%d checks, %d failed, %.2f s\n", total_checks, total_failures,
         (double)(clock() - start) / CLOCKS_PER_SEC);
  printf("%s %s\n", total_failures ? "FAIL" : "PASS", name);
  return total_failures ? 1 : 0;
}
