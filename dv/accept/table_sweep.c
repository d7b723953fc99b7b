/* =============================================================================
 * table_sweep.c : replay-table and code-spectrum quantization sweep
 * ============================================================================= */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ga_model.h"

#define TWO_PI        6.283185307179586476925286766559
#define TWO_32        4294967296.0
#define PORT_RATE     16.368e6
#define CN0_DBHZ      45.0
#define SIGMA         1.0
#define DOPPLER_MAX   10000.0
#define IF_MAX        4.092e6
#define BINS          41
#define THRESH        0x20
#define WIPE_AMP      2047.0
#define TIE_MARGIN    0.01
#define REQUIRED_MIN  200

/* =============================================================================
 * Settings
 * ============================================================================= */
/* table_log2 0 is exact sine and cosine, code_bits 0 the exact spectrum */
typedef struct {
  const char *name;
  int         table_log2;
  int         code_bits;
} setting;

static const setting settings[] = {
  { "exact (rebuild of the double search)",  0,  0 },
  { "wipe-off table   32 phases, 12 bit",    5,  0 },
  { "wipe-off table  256 phases, 12 bit",    8,  0 },
  { "wipe-off table 1024 phases, 12 bit",   10,  0 },
  { "code spectrum  8 bit",                  0,  8 },
  { "code spectrum 12 bit",                  0, 12 },
  { "1024 phases and 12-bit spectrum",      10, 12 },
};
#define SETTINGS ((int)(sizeof(settings) / sizeof(settings[0])))

typedef struct {
  int    bin, phase;
  double peak1;
} search_result;

typedef struct {
  int  disagree, ties, found;
  int    seeds[64];
  double ratio[64];
} tally;

/* =============================================================================
 * Trial draws
 * ============================================================================= */
/* The xorshift and the draw order of tb_rng and trial_draw in
   dv/tb/tb_tests_agree.svh, so seed N here is trial N of the agreement run. */
typedef struct { uint64_t state; } draw_rng;

static uint32_t draw_next(draw_rng *r)
{
  r->state ^= r->state << 13;
  r->state ^= r->state >> 7;
  r->state ^= r->state << 17;
  return (uint32_t)(r->state >> 32);
}

static void draw_init(draw_rng *r, uint32_t seed)
{
  int i;

  r->state = 0x9E3779B97F4A7C15ull ^ (uint64_t)seed;
  if (r->state == 0)
    r->state = 1;
  for (i = 0; i < 4; i++)
    (void)draw_next(r);
}

static double draw_unit(draw_rng *r)
{
  return (double)draw_next(r) / TWO_32;
}

typedef struct {
  int    seed, prn;
  double doppler_hz, phase_samples, if_hz;
} trial;

static trial trial_draw(int seed)
{
  draw_rng r;
  trial    t;

  draw_init(&r, (uint32_t)seed);
  t.seed          = seed;
  t.prn           = 1 + (int)(draw_next(&r) % 32u);
  t.doppler_hz    = DOPPLER_MAX * (2.0 * draw_unit(&r) - 1.0);
  t.phase_samples = (double)GA_N * draw_unit(&r);
  t.if_hz         = IF_MAX * (2.0 * draw_unit(&r) - 1.0);
  return t;
}

/* SystemVerilog rounds a real to the nearest integer on a cast. */
static uint32_t if_step(double if_hz)
{
  return (uint32_t)(int64_t)llround(if_hz * TWO_32 / PORT_RATE);
}

/* =============================================================================
 * Searches
 * ============================================================================= */
static double acc_base[BINS][GA_N];

static void code_spectrum(int g2_init, int bits, double *re, double *im)
{
  double full = 0.0, scale;
  int    n;

  ga_code_samples_double(g2_init, re);
  memset(im, 0, sizeof(double) * GA_N);
  ga_fft_double(re, im, 0);
  if (bits == 0)
    return;

  /* largest component at full scale of a signed word */
  for (n = 0; n < GA_N; n++) {
    if (fabs(re[n]) > full) full = fabs(re[n]);
    if (fabs(im[n]) > full) full = fabs(im[n]);
  }
  scale = (double)((1 << (bits - 1)) - 1) / full;
  for (n = 0; n < GA_N; n++) {
    re[n] = round(re[n] * scale) / scale;
    im[n] = round(im[n] * scale) / scale;
  }
}

static void replay(const ga_model *m, uint32_t freq, int table_log2,
                   double *re, double *im)
{
  int n;

  if (table_log2 == 0) {
    ga_replay_double(m, freq, 0, re, im);
    return;
  }
  for (n = 0; n < GA_N; n++) {
    uint32_t u  = ((uint32_t)n * freq) >> (32 - table_log2);
    double   a  = TWO_PI * (double)u / (double)(1u << table_log2);
    double   wc = round(WIPE_AMP * cos(a)), ws = round(WIPE_AMP * sin(a));
    int      vi = ga_sample_value(m->cap[n] >> 2);
    int      vq = ga_sample_value(m->cap[n]);
    re[n] = vi * wc + vq * ws;
    im[n] = vq * wc - vi * ws;
  }
}

/* The steps of the model's double job on one millisecond: forward
   transform, product with the conjugate code spectrum, inverse transform,
   alpha-max-plus-beta-min, lowest index and earlier bin winning ties. */
static search_result search(const ga_model *m, int g2_init, const setting *s,
                            double (*acc)[GA_N])
{
  static double c_re[GA_N], c_im[GA_N], y_re[GA_N], y_im[GA_N];
  search_result best = { -1, -1, -1.0 };
  int k, n;

  code_spectrum(g2_init, s->code_bits, c_re, c_im);
  for (k = 0; k < BINS; k++) {
    uint32_t freq  = (uint32_t)(k - BINS / 2) * GA_BIN_STEP;
    double   peak  = 0.0;
    int      phase = 0;

    replay(m, freq, s->table_log2, y_re, y_im);
    ga_fft_double(y_re, y_im, 0);
    for (n = 0; n < GA_N; n++) {
      double r = y_re[n] * c_re[n] + y_im[n] * c_im[n];
      double i = y_im[n] * c_re[n] - y_re[n] * c_im[n];
      y_re[n] = r;
      y_im[n] = i;
    }
    ga_fft_double(y_re, y_im, 1);
    for (n = 0; n < GA_N; n++) {
      double v = ga_mag_double(y_re[n] / GA_N, y_im[n] / GA_N);
      if (acc)
        acc[k][n] = v;
      if (n == 0 || v > peak) {
        peak  = v;
        phase = n;
      }
    }
    if (best.bin < 0 || peak > best.peak1) {
      best.bin   = k;
      best.phase = phase;
      best.peak1 = peak;
    }
  }
  return best;
}

static int circular(int a, int b)
{
  int d = abs(a - b) % GA_N;
  return d > GA_N / 2 ? GA_N - d : d;
}

/* Code phase of the signal at capture sample 0, as truth_phase_at of the
   testbench with the capture starting on generator sample 0. */
static double truth_phase(const trial *t)
{
  double chip_rate = 1.023e6 * (1.0 + t->doppler_hz / 1575.42e6);
  double chips     = -t->phase_samples / 2.048e6 * chip_rate;
  double ahead     = GA_CODE_LEN - (chips - GA_CODE_LEN * floor(chips / GA_CODE_LEN));
  double phase     = ahead / chip_rate * 2.048e6 - 0.5;
  return phase - GA_N * floor(phase / GA_N);
}

/* the reference search lands on the signal: bin within 1, phase within 2 */
static int signal_found(const trial *t, search_result r)
{
  double bin = t->doppler_hz / 500.0 + BINS / 2;
  double d   = fabs(r.phase - truth_phase(t));
  if (d > GA_N / 2)
    d = GA_N - d;
  return fabs(r.bin - bin) <= 1.0 && d <= 2.0;
}

/* =============================================================================
 * Checks of the set-up
 * ============================================================================= */
static int table_check(void)
{
  int u;

  for (u = 0; u < 1024; u++) {
    double a = TWO_PI * u / 1024.0;
    if (round(WIPE_AMP * cos(a)) != ga_tables_wipe_cos(u) ||
        round(WIPE_AMP * sin(a)) != ga_tables_wipe_sin(u)) {
      fprintf(stderr, "table_sweep: 1024-phase table differs from the model at %d\n", u);
      return 1;
    }
  }
  return 0;
}

/* =============================================================================
 * Main
 * ============================================================================= */
int main(int argc, char **argv)
{
  static ga_model m;
  static tally    tallies[SETTINGS];
  ga_siggen gen;
  FILE     *trials_out = NULL;
  int       first, count, seed, s, errors = 0, trials_only = 0, found = 0;

  /* -t writes the trial file alone, for the agreement run's cross-check */
  if (argc > 1 && strcmp(argv[1], "-t") == 0) {
    trials_only = 1;
    argc--;
    argv++;
  }
  if (argc < 3 || (trials_only && argc < 4)) {
    fprintf(stderr, "usage: table_sweep [-t] first_seed trials [trial_file]\n");
    return 2;
  }
  first = atoi(argv[1]);
  count = atoi(argv[2]);
  if (!trials_only && count < REQUIRED_MIN) {
    fprintf(stderr, "table_sweep: %d trials, at least %d needed\n", count, REQUIRED_MIN);
    return 2;
  }
  if (argc > 3 && !(trials_out = fopen(argv[3], "w"))) {
    perror(argv[3]);
    return 2;
  }

  ga_model_init(&m);
  if (table_check())
    return 1;

  for (seed = first; seed < first + count; seed++) {
    trial         t  = trial_draw(seed);
    int           g2 = ga_g2_for_prn(t.prn);
    search_result base, official;
    int           hit;

    /* capture of the agreement run's trial */
    ga_model_reset(&m);
    ga_model_fe_config(&m, if_step(t.if_hz), 0u, GA_FE_DEC_RST, GA_FE_QUANT_RST);
    ga_siggen_init(&gen, seed, t.if_hz, SIGMA);
    ga_siggen_add(&gen, g2, t.doppler_hz, t.phase_samples, CN0_DBHZ, -1);
    ga_model_capture_begin(&m, 1);
    while (m.cap_running)
      ga_model_port_sample(&m, ga_siggen_next(&gen));

    /* the model's own double search against the rebuild */
    ga_model_job(&m, GA_MODE_DOUBLE, g2, 0u, BINS, 1, THRESH);
    official.bin   = m.result.bin;
    official.phase = m.result.phase;
    official.peak1 = m.result.peak1_real;
    base = search(&m, g2, &settings[0], acc_base);
    if (base.bin != official.bin || base.phase != official.phase ||
        base.peak1 != official.peak1) {
      fprintf(stderr, "table_sweep: seed %d rebuild bin %d phase %d peak %.9g, "
              "double search bin %d phase %d peak %.9g\n", seed, base.bin, base.phase,
              base.peak1, official.bin, official.phase, official.peak1);
      errors++;
    }
    hit    = signal_found(&t, base);
    found += hit;
    if (trials_out)
      fprintf(trials_out, "TRIAL seed=%d prn=%d doppler=%.2f phase=%.3f if=%.1f "
              "if_step=0x%08x dbl_bin=%d dbl_phase=%d dbl_peak1=%.6f\n", seed, t.prn,
              t.doppler_hz, t.phase_samples, t.if_hz, if_step(t.if_hz), base.bin,
              base.phase, base.peak1);

    for (s = 1; s < SETTINGS && !trials_only; s++) {
      search_result r = search(&m, g2, &settings[s], NULL);
      tally        *c = &tallies[s];
      if (r.bin == base.bin && circular(r.phase, base.phase) <= 1)
        continue;
      if (c->disagree < 64) {
        c->seeds[c->disagree] = seed;
        c->ratio[c->disagree] = acc_base[r.bin][r.phase] / base.peak1;
      }
      c->disagree++;
      if (acc_base[r.bin][r.phase] >= (1.0 - TIE_MARGIN) * base.peak1)
        c->ties++;
      c->found += hit;
    }
  }
  if (trials_out)
    fclose(trials_out);

  if (trials_only) {
    if (errors)
      fprintf(stderr, "table_sweep: %d trials where the rebuild differs\n", errors);
    return errors ? 1 : 0;
  }

  /* report */
  printf("trials %d (seeds %d to %d), 41 bins at 1 ms, %.0f dB-Hz\n",
         count, first, first + count - 1, CN0_DBHZ);
  printf("reference: double search, exact sine and cosine, exact code spectrum\n");
  printf("signal found by the reference in %d trials (bin within 1, phase within 2)\n\n",
         found);
  printf("%-38s %9s %7s %6s %10s %13s\n", "setting", "disagree", "rate %", "+- %",
         "near ties", "signal found");
  for (s = 1; s < SETTINGS; s++) {
    double p  = (double)tallies[s].disagree / count;
    double se = sqrt(p * (1.0 - p) / count);
    printf("%-38s %9d %7.2f %6.2f %10d %13d\n", settings[s].name, tallies[s].disagree,
           100.0 * p, 100.0 * se, tallies[s].ties, tallies[s].found);
  }
  printf("\n");
  for (s = 1; s < SETTINGS; s++) {
    int i, shown = tallies[s].disagree < 64 ? tallies[s].disagree : 64;
    if (shown == 0)
      continue;
    printf("%s, seed (reference value of the chosen cell, %% of its peak):\n",
           settings[s].name);
    for (i = 0; i < shown; i++)
      printf("%s%d (%.2f)%s", i % 8 == 0 ? "  " : "", tallies[s].seeds[i],
             100.0 * tallies[s].ratio[i], i % 8 == 7 || i == shown - 1 ? "\n" : " ");
    if (tallies[s].disagree > shown)
      printf("  and %d more\n", tallies[s].disagree - shown);
  }
  if (errors) {
    printf("FAIL   %d trials where the rebuild differs from the double search\n", errors);
    return 1;
  }
  printf("rebuild equal to the model's double search in all %d trials\n", count);
  return 0;
}
