/* =============================================================================
 * ga_model.c : bit-exact and double acquisition chain model
 * ============================================================================= */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ga_model.h"

#define TWO_PI 6.283185307179586476925286766559

/* =============================================================================
 * Tables
 * ============================================================================= */
static int tables_ready;
static int mix_cos[16], mix_sin[16];
static int wipe_cos[1024], wipe_sin[1024];
static int tw_re[1024], tw_im[1024];
static double fft_cos[GA_N / 2], fft_sin[GA_N / 2];

static void tables_init(void)
{
  int i;

  if (tables_ready)
    return;

  /* C99 round() is half away from zero */
  for (i = 0; i < 16; i++) {
    mix_cos[i] = (int)round(7.0 * cos(TWO_PI * i / 16.0));
    mix_sin[i] = (int)round(7.0 * sin(TWO_PI * i / 16.0));
  }
  for (i = 0; i < 1024; i++) {
    wipe_cos[i] = (int)round(2047.0 * cos(TWO_PI * i / 1024.0));
    wipe_sin[i] = (int)round(2047.0 * sin(TWO_PI * i / 1024.0));
    tw_re[i]    = (int)round(16384.0 * cos(TWO_PI * i / 2048.0));
    tw_im[i]    = (int)round(16384.0 * sin(TWO_PI * i / 2048.0));
  }
  for (i = 0; i < GA_N / 2; i++) {
    fft_cos[i] = cos(TWO_PI * i / GA_N);
    fft_sin[i] = sin(TWO_PI * i / GA_N);
  }
  tables_ready = 1;
}

int ga_tables_mix_cos(int t)  { tables_init(); return mix_cos[t & 15]; }
int ga_tables_mix_sin(int t)  { tables_init(); return mix_sin[t & 15]; }
int ga_tables_wipe_cos(int u) { tables_init(); return wipe_cos[u & 1023]; }
int ga_tables_wipe_sin(int u) { tables_init(); return wipe_sin[u & 1023]; }
int ga_tables_tw_re(int k)    { tables_init(); return tw_re[k & 1023]; }
int ga_tables_tw_im(int k)    { tables_init(); return tw_im[k & 1023]; }

/* =============================================================================
 * Gold code
 * ============================================================================= */
static const int g2_delay[32] = {
    5,   6,   7,   8,  17,  18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
  469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862
};

/* bit i-1 of a register word is stage i */
static unsigned g1_step(unsigned g)
{
  unsigned fb = ((g >> 2) ^ (g >> 9)) & 1u;
  return ((g << 1) & 0x3ffu) | fb;
}

static unsigned g2_step(unsigned g)
{
  unsigned fb = ((g >> 1) ^ (g >> 2) ^ (g >> 5) ^ (g >> 7) ^ (g >> 8) ^ (g >> 9)) & 1u;
  return ((g << 1) & 0x3ffu) | fb;
}

int ga_g2_for_prn(int prn)
{
  unsigned g = 0x3ffu;
  int i;

  if (prn < 1 || prn > 32)
    return -1;
  for (i = 0; i < GA_CODE_LEN - g2_delay[prn - 1]; i++)
    g = g2_step(g);
  return (int)g;
}

void ga_code_chips(int g2_init, uint8_t chips[GA_CODE_LEN])
{
  unsigned g1 = 0x3ffu, g2 = (unsigned)g2_init & 0x3ffu;
  int c;

  for (c = 0; c < GA_CODE_LEN; c++) {
    chips[c] = (uint8_t)(((g1 >> 9) ^ (g2 >> 9)) & 1u);
    g1 = g1_step(g1);
    g2 = g2_step(g2);
  }
}

int ga_code_chip(int g2_init, int chip)
{
  uint8_t chips[GA_CODE_LEN];

  if (chip < 0 || chip >= GA_CODE_LEN)
    return -1;
  ga_code_chips(g2_init, chips);
  return chips[chip];
}

int ga_sample_value(int two_bits)
{
  int v = (two_bits & 1) ? 3 : 1;
  return (two_bits & 2) ? -v : v;
}

static void code_sample_chips(int g2_init, uint8_t bits[GA_N])
{
  uint8_t chips[GA_CODE_LEN];
  int n;

  ga_code_chips(g2_init, chips);
  for (n = 0; n < GA_N; n++)
    bits[n] = chips[(n * GA_CODE_LEN) / GA_N];
}

/* =============================================================================
 * Model state
 * ============================================================================= */
void ga_model_init(ga_model *m)
{
  tables_init();
  memset(m, 0, sizeof(*m));
  ga_model_reset(m);
}

void ga_model_free(ga_model *m)
{
  free(m->acc_keep);
  m->acc_keep = NULL;
  m->keep_acc = 0;
}

/* Model options (front end mode, snapshot request) survive a reset. */
void ga_model_reset(ga_model *m)
{
  m->fe_if       = GA_FE_IF_RST;
  m->fe_offset   = GA_FE_OFFSET_RST;
  m->fe_dec      = GA_FE_DEC_RST;
  m->fe_quant    = GA_FE_QUANT_RST;
  m->cap_running = 0;
  m->cap_target  = 0;
  m->cap_count   = 0;
  m->cap_len     = 0;
  memset(&m->result, 0, sizeof(m->result));
  memset(m->bins, 0, sizeof(m->bins));
  memset(m->cell_exp, 0, sizeof(m->cell_exp));
  m->acc_keep_valid = 0;
}

void ga_model_fe_config(ga_model *m, uint32_t if_step, uint32_t osc_offset,
                        uint32_t dec_step, uint32_t quant_thresh)
{
  m->fe_if     = if_step;
  m->fe_offset = osc_offset;
  m->fe_dec    = dec_step;
  m->fe_quant  = quant_thresh & 0x3ffu;
}

/* =============================================================================
 * Front end and capture
 * ============================================================================= */
void ga_model_capture_begin(ga_model *m, int len_ms)
{
  if (len_ms < 1 || len_ms > GA_CAP_MS_MAX) {
    fprintf(stderr, "ga_model: capture length %d ms ignored\n", len_ms);
    return;
  }
  m->fe_step     = m->fe_if + m->fe_offset;
  m->fe_dec_step = m->fe_dec;
  m->fe_thresh   = m->fe_quant;
  m->fe_phase    = 0;
  m->fe_nco      = 0;
  m->sum_i       = 0;
  m->sum_q       = 0;
  m->sum_i_real  = 0.0;
  m->sum_q_real  = 0.0;
  m->cap_target  = len_ms * GA_N;
  m->cap_count   = 0;
  m->cap_len     = 0;
  m->cap_running = 1;
}

static int32_t wrap11(int32_t v)
{
  return ((v + 1024) & 2047) - 1024;
}

static int requant(double x, uint32_t thresh)
{
  int sign = x < 0.0;
  int mag  = fabs(x) >= (double)thresh;
  return (sign << 1) | mag;
}

void ga_model_port_sample(ga_model *m, int fe_iq)
{
  int      i = ga_sample_value(fe_iq >> 2);
  int      q = ga_sample_value(fe_iq);
  uint32_t t = m->fe_phase >> 28;
  uint32_t nco_prev;

  if (!m->cap_running)
    return;

  /* mixer */
  if (m->fe_mode == GA_MODE_EXACT) {
    m->sum_i = wrap11(m->sum_i + i * mix_cos[t] + q * mix_sin[t]);
    m->sum_q = wrap11(m->sum_q + q * mix_cos[t] - i * mix_sin[t]);
  } else {
    double a  = TWO_PI * (double)m->fe_phase / 4294967296.0;
    double mc = 7.0 * cos(a), ms = 7.0 * sin(a);
    m->sum_i_real += i * mc + q * ms;
    m->sum_q_real += q * mc - i * ms;
  }
  m->fe_phase += m->fe_step;

  /* decimation and requantization */
  nco_prev   = m->fe_nco;
  m->fe_nco += m->fe_dec_step;
  if (m->fe_nco >= nco_prev)
    return;

  if (m->fe_mode == GA_MODE_EXACT) {
    m->cap[m->cap_count] = (uint8_t)((requant(m->sum_i, m->fe_thresh) << 2) |
                                     requant(m->sum_q, m->fe_thresh));
  } else {
    m->cap[m->cap_count] = (uint8_t)((requant(m->sum_i_real, m->fe_thresh) << 2) |
                                     requant(m->sum_q_real, m->fe_thresh));
  }
  m->sum_i      = 0;
  m->sum_q      = 0;
  m->sum_i_real = 0.0;
  m->sum_q_real = 0.0;
  m->cap_count++;
  if (m->cap_count == m->cap_target) {
    m->cap_running = 0;
    m->cap_len     = m->cap_target / GA_N;
  }
}

int ga_model_cap_sample(const ga_model *m, int s)
{
  if (s < 0 || s >= GA_CAP_MS_MAX * GA_N)
    return -1;
  return m->cap[s];
}

void ga_model_cap_write(ga_model *m, int s, int nibble)
{
  if (s >= 0 && s < GA_CAP_MS_MAX * GA_N)
    m->cap[s] = (uint8_t)(nibble & 15);
}

void ga_model_cap_set_len(ga_model *m, int len_ms)
{
  m->cap_running = 0;
  m->cap_len     = (len_ms < 0) ? 0 : (len_ms > GA_CAP_MS_MAX ? GA_CAP_MS_MAX : len_ms);
  m->cap_count   = m->cap_len * GA_N;
  m->cap_target  = m->cap_count;
}

/* =============================================================================
 * Replay and wipe-off
 * ============================================================================= */
void ga_replay_exact(const ga_model *m, uint32_t freq, int ms, ga_point x[GA_N])
{
  const uint8_t *cap = m->cap + ms * GA_N;
  int n;

  tables_init();
  for (n = 0; n < GA_N; n++) {
    uint32_t u  = ((uint32_t)n * freq) >> 22;
    int      vi = ga_sample_value(cap[n] >> 2);
    int      vq = ga_sample_value(cap[n]);
    x[n].re = vi * wipe_cos[u] + vq * wipe_sin[u];
    x[n].im = vq * wipe_cos[u] - vi * wipe_sin[u];
  }
}

void ga_replay_double(const ga_model *m, uint32_t freq, int ms,
                      double *re, double *im)
{
  const uint8_t *cap = m->cap + ms * GA_N;
  int n;

  for (n = 0; n < GA_N; n++) {
    uint32_t theta = (uint32_t)n * freq;
    double   a     = TWO_PI * (double)theta / 4294967296.0;
    double   wc    = 2047.0 * cos(a), ws = 2047.0 * sin(a);
    int      vi    = ga_sample_value(cap[n] >> 2);
    int      vq    = ga_sample_value(cap[n]);
    re[n] = vi * wc + vq * ws;
    im[n] = vq * wc - vi * ws;
  }
}

/* =============================================================================
 * Bit-exact transform
 * ============================================================================= */
static long overflows;

long ga_overflow_count(void) { return overflows; }
void ga_overflow_clear(void) { overflows = 0; }

/* Ties go to even, because a tie rule that always rounds up biases every
   pass the same way and the bias piles up at output point 0. */
static int32_t rnd(int64_t x, int s)
{
  int64_t odd;

  if (s == 0)
    return (int32_t)x;
  odd = (x >> s) & 1;
  return (int32_t)((x + ((int64_t)1 << (s - 1)) - 1 + odd) >> s);
}

/* Bank words are 16 bits wide. A value outside is wrapped and counted,
   because the pass bounds rule it out and a count shows a model fault. */
static int32_t store16(int64_t v)
{
  if (v > 32767 || v < -32768) {
    overflows++;
    v = ((v + 32768) & 0xffff) - 32768;
  }
  return (int32_t)v;
}

static int bits_of(uint32_t v)
{
  int b = 0;
  while (v) {
    b++;
    v >>= 1;
  }
  return b;
}

static int clamp_shift(int v, int hi)
{
  return v < 0 ? 0 : (v > hi ? hi : v);
}

static uint32_t max_abs(const ga_point *d)
{
  uint32_t m = 0;
  int n;

  for (n = 0; n < GA_N; n++) {
    uint32_t a = (uint32_t)(d[n].re < 0 ? -(int64_t)d[n].re : d[n].re);
    uint32_t b = (uint32_t)(d[n].im < 0 ? -(int64_t)d[n].im : d[n].im);
    if (a > m) m = a;
    if (b > m) m = b;
  }
  return m;
}

static void shift_all(ga_point *d, int sh)
{
  int n;

  if (sh == 0)
    return;
  for (n = 0; n < GA_N; n++) {
    d[n].re = rnd(d[n].re, sh);
    d[n].im = rnd(d[n].im, sh);
  }
}

static ga_point cmul_rnd(ga_point d, int64_t wr, int64_t wi, int s)
{
  ga_point o;
  o.re = rnd((int64_t)d.re * wr - (int64_t)d.im * wi, s);
  o.im = rnd((int64_t)d.re * wi + (int64_t)d.im * wr, s);
  return o;
}

static void forward_stage(ga_point *d, int s)
{
  int h = 1 << (GA_LOG2N - s);
  int x;

  for (x = 0; x < GA_N; x++) {
    ga_point a, b, diff, t;
    int      k;
    if (x & h)
      continue;
    a = d[x];
    b = d[x + h];
    k = (x & (h - 1)) << (s - 1);
    diff.re = a.re - b.re;
    diff.im = a.im - b.im;
    t = cmul_rnd(diff, tw_re[k], -tw_im[k], 14);
    d[x].re     = store16((int64_t)a.re + b.re);
    d[x].im     = store16((int64_t)a.im + b.im);
    d[x + h].re = store16(t.re);
    d[x + h].im = store16(t.im);
  }
}

static void inverse_stage(ga_point *d, int s)
{
  int h = 1 << (s - 1);
  int x;

  for (x = 0; x < GA_N; x++) {
    ga_point a, t;
    int      k;
    if (x & h)
      continue;
    a = d[x];
    k = (x & (h - 1)) << (GA_LOG2N - s);
    t = cmul_rnd(d[x + h], tw_re[k], tw_im[k], 14);
    d[x].re     = store16((int64_t)a.re + t.re);
    d[x].im     = store16((int64_t)a.im + t.im);
    d[x + h].re = store16((int64_t)a.re - t.re);
    d[x + h].im = store16((int64_t)a.im - t.im);
  }
}

/* forward stage 11, spectral multiply, inverse stage 1 */
static void middle_pass(ga_point *d, const ga_point *cs)
{
  int j;

  for (j = 0; j < GA_N / 2; j++) {
    ga_point a = d[2 * j], b = d[2 * j + 1];
    ga_point u, v, uu, vv;
    u.re = a.re + b.re;
    u.im = a.im + b.im;
    v.re = a.re - b.re;
    v.im = a.im - b.im;
    uu = cmul_rnd(u, cs[2 * j].re, cs[2 * j].im, 11);
    vv = cmul_rnd(v, cs[2 * j + 1].re, cs[2 * j + 1].im, 11);
    d[2 * j].re     = store16((int64_t)uu.re + vv.re);
    d[2 * j].im     = store16((int64_t)uu.im + vv.im);
    d[2 * j + 1].re = store16((int64_t)uu.re - vv.re);
    d[2 * j + 1].im = store16((int64_t)uu.im - vv.im);
  }
}

static void record_pass(ga_point (*passes)[GA_N], int *shifts, int id,
                        const ga_point *d, int sh)
{
  if (passes)
    memcpy(passes[id], d, sizeof(ga_point) * GA_N);
  if (shifts)
    shifts[id] = sh;
}

int ga_corr_program(const ga_point in[GA_N], const ga_point cs[GA_N],
                    ga_point out[GA_N], ga_point (*passes)[GA_N], int *shifts)
{
  static ga_point d[GA_N];
  uint32_t max = 0;
  int      total = 0;
  int      pass;

  tables_init();
  memcpy(d, in, sizeof(d));

  for (pass = 0; pass <= GA_PASS_P20; pass++) {
    int sh;
    if (pass == 0)
      sh = 0;
    else if (pass == GA_PASS_P10)
      sh = clamp_shift(bits_of(max) - 12, 3);
    else
      sh = clamp_shift(bits_of(max) - 13, 2);
    shift_all(d, sh);

    if (pass < GA_PASS_P10)
      forward_stage(d, pass + 1);
    else if (pass == GA_PASS_P10)
      middle_pass(d, cs);
    else
      inverse_stage(d, pass - 9);

    max    = max_abs(d);
    total += sh;
    record_pass(passes, shifts, pass, d, sh);
  }
  memcpy(out, d, sizeof(d));
  return total;
}

static int32_t clip2047(int32_t v)
{
  return v > 2047 ? 2047 : (v < -2047 ? -2047 : v);
}

int ga_code_program(int g2_init, ga_point cs[GA_N],
                    ga_point (*passes)[GA_N], int *shifts)
{
  uint8_t bits[GA_N];

  code_sample_chips(g2_init, bits);
  return ga_code_program_bits(bits, cs, passes, shifts, NULL);
}

int ga_mag_exact(ga_point z)
{
  int32_t a  = z.re < 0 ? -z.re : z.re;
  int32_t b  = z.im < 0 ? -z.im : z.im;
  int32_t hi = a > b ? a : b;
  int32_t lo = a > b ? b : a;
  return (30 * hi + 15 * lo) >> 6;
}

/* =============================================================================
 * Double transform
 * ============================================================================= */
void ga_fft_double(double *re, double *im, int inverse)
{
  int n, j, len;

  tables_init();

  /* bit reversal */
  for (n = 0, j = 0; n < GA_N; n++) {
    int bit;
    if (n < j) {
      double t;
      t = re[n]; re[n] = re[j]; re[j] = t;
      t = im[n]; im[n] = im[j]; im[j] = t;
    }
    for (bit = GA_N >> 1; j & bit; bit >>= 1)
      j ^= bit;
    j |= bit;
  }

  /* decimation in time */
  for (len = 2; len <= GA_N; len <<= 1) {
    int half = len >> 1, step = GA_N / len, base;
    for (base = 0; base < GA_N; base += len) {
      int k;
      for (k = 0; k < half; k++) {
        double wr = fft_cos[k * step];
        double wi = inverse ? fft_sin[k * step] : -fft_sin[k * step];
        int    a  = base + k, b = a + half;
        double tr = re[b] * wr - im[b] * wi;
        double ti = re[b] * wi + im[b] * wr;
        re[b] = re[a] - tr;
        im[b] = im[a] - ti;
        re[a] += tr;
        im[a] += ti;
      }
    }
  }
}

/* y[n] = sum over m of x[m+n] * conj(c[m]), circular */
static void corr_with_spectrum(const double *x_re, const double *x_im,
                               const double *c_re, const double *c_im,
                               double *y_re, double *y_im)
{
  int n;

  memcpy(y_re, x_re, sizeof(double) * GA_N);
  memcpy(y_im, x_im, sizeof(double) * GA_N);
  ga_fft_double(y_re, y_im, 0);
  for (n = 0; n < GA_N; n++) {
    double r = y_re[n] * c_re[n] + y_im[n] * c_im[n];
    double i = y_im[n] * c_re[n] - y_re[n] * c_im[n];
    y_re[n] = r;
    y_im[n] = i;
  }
  ga_fft_double(y_re, y_im, 1);
  for (n = 0; n < GA_N; n++) {
    y_re[n] /= GA_N;
    y_im[n] /= GA_N;
  }
}

void ga_corr_double(const double *x_re, const double *x_im,
                    const double *c_re, const double *c_im,
                    double *y_re, double *y_im)
{
  double s_re[GA_N], s_im[GA_N];

  memcpy(s_re, c_re, sizeof(s_re));
  memcpy(s_im, c_im, sizeof(s_im));
  ga_fft_double(s_re, s_im, 0);
  corr_with_spectrum(x_re, x_im, s_re, s_im, y_re, y_im);
}

void ga_code_samples_double(int g2_init, double *re)
{
  uint8_t bits[GA_N];
  int n;

  code_sample_chips(g2_init, bits);
  for (n = 0; n < GA_N; n++)
    re[n] = bits[n] ? -1.0 : 1.0;
}

double ga_mag_double(double re, double im)
{
  double a = fabs(re), b = fabs(im);
  double hi = a > b ? a : b, lo = a > b ? b : a;
  return hi * (15.0 / 16.0) + lo * (15.0 / 32.0);
}

void ga_model_corr_cell_double(ga_model *m, uint32_t freq, int ms, int g2_init)
{
  double x_re[GA_N], x_im[GA_N], c_re[GA_N], c_im[GA_N];

  ga_replay_double(m, freq, ms, x_re, x_im);
  ga_code_samples_double(g2_init, c_re);
  memset(c_im, 0, sizeof(c_im));
  ga_corr_double(x_re, x_im, c_re, c_im, m->corr_re, m->corr_im);
}

/* =============================================================================
 * Peak search
 * ============================================================================= */
static int outside_exclusion(int idx, int phase)
{
  int d = idx > phase ? idx - phase : phase - idx;
  if (d > GA_N / 2)
    d = GA_N - d;
  return d > GA_EXCL;
}

void ga_scan_exact(const uint32_t acc[GA_N], ga_bin_result *r)
{
  uint32_t p1 = acc[0], p2 = 0;
  double   noise = 0.0;
  int      phase = 0, count = 0, n;

  for (n = 1; n < GA_N; n++)
    if (acc[n] > p1) {
      p1    = acc[n];
      phase = n;
    }
  for (n = 0; n < GA_N; n++) {
    if (!outside_exclusion(n, phase))
      continue;
    if (acc[n] > p2)
      p2 = acc[n];
    noise += acc[n];
    count++;
  }
  r->phase      = phase;
  r->peak1      = (int)p1;
  r->peak2      = (int)p2;
  r->noise_real = noise / count;
}

static void scan_double(const double *acc, ga_bin_result *r)
{
  double p1 = acc[0], p2 = 0.0, noise = 0.0;
  int    phase = 0, count = 0, n;

  for (n = 1; n < GA_N; n++)
    if (acc[n] > p1) {
      p1    = acc[n];
      phase = n;
    }
  for (n = 0; n < GA_N; n++) {
    if (!outside_exclusion(n, phase))
      continue;
    if (acc[n] > p2)
      p2 = acc[n];
    noise += acc[n];
    count++;
  }
  r->phase      = phase;
  r->peak1_real = p1;
  r->peak2_real = p2;
  r->noise_real = noise / count;
}

/* peak1 * 2^e compared exactly, peaks below 2^18 */
int ga_peak_greater(uint32_t pa, int ea, uint32_t pb, int eb)
{
  if (pa == 0)
    return 0;
  if (pb == 0)
    return 1;
  if (ea >= eb) {
    int d = ea - eb;
    return d > 20 ? 1 : ((uint64_t)pa << d) > (uint64_t)pb;
  } else {
    int d = eb - ea;
    return d > 20 ? 0 : (uint64_t)pa > ((uint64_t)pb << d);
  }
}

/* =============================================================================
 * Jobs
 * ============================================================================= */
int ga_model_keep_acc(ga_model *m, int on)
{
  if (on && !m->acc_keep) {
    m->acc_keep = (uint32_t *)calloc((size_t)GA_BIN_MAX * GA_CAP_MS_MAX * GA_N, sizeof(uint32_t));
    if (!m->acc_keep)
      return -1;
  }
  if (!on) {
    free(m->acc_keep);
    m->acc_keep = NULL;
  }
  m->keep_acc       = on ? 1 : 0;
  m->acc_keep_valid = 0;
  return 0;
}

static uint32_t shr_acc(uint32_t v, int s)
{
  return s >= 18 ? 0u : v >> s;
}

static void job_exact(ga_model *m, int g2_init, uint32_t centre, int bins,
                      int len_ms)
{
  static ga_point cs[GA_N], x[GA_N], y[GA_N];
  static uint32_t acc[GA_N];
  int ec, k, ms, n, best = -1;

  ec = ga_code_program(g2_init, cs, NULL, NULL);
  m->acc_keep_valid = m->keep_acc;

  for (k = 0; k < bins; k++) {
    uint32_t freq  = centre + (uint32_t)(k - bins / 2) * GA_BIN_STEP;
    int      e_acc = 0;
    ga_bin_result *r = &m->bins[k];

    for (ms = 0; ms < len_ms; ms++) {
      int em;
      ga_replay_exact(m, freq, ms, x);
      em = ec + ga_corr_program(x, cs, y, NULL, NULL);
      m->cell_exp[k][ms] = em;
      if (ms == 0) {
        for (n = 0; n < GA_N; n++)
          acc[n] = (uint32_t)ga_mag_exact(y[n]);
        e_acc = em;
      } else {
        int e = em > e_acc ? em : e_acc;
        for (n = 0; n < GA_N; n++) {
          uint32_t v = shr_acc(acc[n], e - e_acc) +
                       shr_acc((uint32_t)ga_mag_exact(y[n]), e - em);
          if (v > 0x3ffffu) {
            overflows++;
            v &= 0x3ffffu;
          }
          acc[n] = v;
        }
        e_acc = e;
      }
      if (m->keep_acc) {
        memcpy(m->acc_keep + ((size_t)k * GA_CAP_MS_MAX + ms) * GA_N, acc, sizeof(acc));
        m->acc_keep_exp[k][ms] = e_acc;
      }
    }

    ga_scan_exact(acc, r);
    r->exp        = e_acc;
    r->peak1_real = ldexp((double)r->peak1, e_acc);
    r->peak2_real = ldexp((double)r->peak2, e_acc);
    r->noise_real = ldexp(r->noise_real, e_acc);
    if (best < 0 || ga_peak_greater((uint32_t)r->peak1, r->exp,
                                  (uint32_t)m->bins[best].peak1, m->bins[best].exp))
      best = k;
  }

  m->result.bin        = best;
  m->result.phase      = m->bins[best].phase;
  m->result.peak1      = m->bins[best].peak1;
  m->result.peak2      = m->bins[best].peak2;
  m->result.exp        = m->bins[best].exp;
  m->result.peak1_real = m->bins[best].peak1_real;
  m->result.peak2_real = m->bins[best].peak2_real;
  m->result.noise_real = m->bins[best].noise_real;
}

static void job_double(ga_model *m, int g2_init, uint32_t centre, int bins,
                       int len_ms)
{
  static double c_re[GA_N], c_im[GA_N], x_re[GA_N], x_im[GA_N];
  static double y_re[GA_N], y_im[GA_N], acc[GA_N];
  int k, ms, n, best = -1;

  ga_code_samples_double(g2_init, c_re);
  memset(c_im, 0, sizeof(c_im));
  ga_fft_double(c_re, c_im, 0);
  m->acc_keep_valid = 0;

  for (k = 0; k < bins; k++) {
    uint32_t freq = centre + (uint32_t)(k - bins / 2) * GA_BIN_STEP;
    ga_bin_result *r = &m->bins[k];

    memset(acc, 0, sizeof(acc));
    for (ms = 0; ms < len_ms; ms++) {
      ga_replay_double(m, freq, ms, x_re, x_im);
      corr_with_spectrum(x_re, x_im, c_re, c_im, y_re, y_im);
      for (n = 0; n < GA_N; n++)
        acc[n] += ga_mag_double(y_re[n], y_im[n]);
      m->cell_exp[k][ms] = 0;
    }

    scan_double(acc, r);
    r->peak1 = r->peak2 = r->exp = 0;
    if (best < 0 || r->peak1_real > m->bins[best].peak1_real)
      best = k;
  }

  m->result.bin        = best;
  m->result.phase      = m->bins[best].phase;
  m->result.peak1_real = m->bins[best].peak1_real;
  m->result.peak2_real = m->bins[best].peak2_real;
  m->result.noise_real = m->bins[best].noise_real;
}

int ga_model_job(ga_model *m, int mode, int g2_init, uint32_t centre,
                 int bins, int len_ms, int thresh)
{
  ga_result *res = &m->result;

  tables_init();
  memset(res, 0, sizeof(*res));
  memset(m->bins, 0, sizeof(m->bins));
  memset(m->cell_exp, 0, sizeof(m->cell_exp));
  m->acc_keep_valid = 0;
  m->result_mode    = mode;
  thresh &= 0xff;

  if (bins < 1 || bins > GA_BIN_MAX || len_ms < 1 || len_ms > GA_CAP_MS_MAX) {
    res->status = GA_ST_BAD_JOB;
    return res->status;
  }
  if (m->cap_len < len_ms) {
    res->status = GA_ST_NO_CAPTURE;
    return res->status;
  }

  if (mode == GA_MODE_EXACT) {
    job_exact(m, g2_init & 0x3ff, centre, bins, len_ms);
    res->detect = res->peak1 != 0 &&
                  16u * (uint32_t)res->peak1 >= (uint32_t)thresh * (uint32_t)res->peak2;
  } else {
    job_double(m, g2_init & 0x3ff, centre, bins, len_ms);
    res->detect = res->peak1_real > 0.0 &&
                  16.0 * res->peak1_real >= thresh * res->peak2_real;
  }
  res->status = GA_ST_OK;
  return res->status;
}

/* =============================================================================
 * Code program on given chips
 * ============================================================================= */
/* The code program of 5.3 on any chip sequence, for engine tests that drive
   the code stream directly. It counts the clipped components, because the
   clip cannot be told from the stored spectrum. */
int ga_code_program_bits(const uint8_t bits[GA_N], ga_point cs[GA_N],
                         ga_point (*passes)[GA_N], int *shifts, int *clips)
{
  static ga_point d[GA_N];
  uint32_t max;
  int32_t  sum[4];
  int      total = 0, clipped = 0;
  int      s, n, j, k, sh;

  tables_init();

  /* load */
  for (n = 0; n < GA_N; n++) {
    d[n].re = bits[n] ? -8191 : 8191;
    d[n].im = 0;
  }
  max = max_abs(d);
  record_pass(passes, shifts, GA_PASS_CODE_LOAD, d, 0);

  /* forward stages 1 to 10 */
  for (s = 1; s <= 10; s++) {
    sh = clamp_shift(bits_of(max) - 13, 2);
    shift_all(d, sh);
    forward_stage(d, s);
    max    = max_abs(d);
    total += sh;
    record_pass(passes, shifts, GA_PASS_CODE_LOAD + s, d, sh);
  }

  /* stage 11, clip and conjugate */
  sh = clamp_shift(bits_of(max) - 10, 6);
  shift_all(d, sh);
  for (j = 0; j < GA_N / 2; j++) {
    ga_point a = d[2 * j], b = d[2 * j + 1];
    sum[0] = a.re + b.re;
    sum[1] = a.im + b.im;
    sum[2] = a.re - b.re;
    sum[3] = a.im - b.im;
    for (k = 0; k < 4; k++)
      clipped += clip2047(sum[k]) != sum[k];
    d[2 * j].re     = clip2047(sum[0]);
    d[2 * j].im     = -clip2047(sum[1]);
    d[2 * j + 1].re = clip2047(sum[2]);
    d[2 * j + 1].im = -clip2047(sum[3]);
  }
  total += sh;
  record_pass(passes, shifts, GA_PASS_CODE_LAST, d, sh);

  memcpy(cs, d, sizeof(d));
  if (clips)
    *clips = clipped;
  return total;
}
