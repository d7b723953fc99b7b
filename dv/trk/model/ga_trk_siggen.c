/* =============================================================================
 * ga_trk_siggen.c : multi-signal GPS L1 C/A port sample generator
 * ============================================================================= */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "ga_trk_model.h"

#define TWO_PI 6.283185307179586476925286766559
#define TWO_32 4294967296.0

typedef struct {
  int      active, prn, g2, nav;
  int64_t  first_edge;
  uint64_t nav_seed;
  double   amp, doppler, rate, code0, carr0;
  int8_t   chip_val[TRK_CODE_LEN];
} trk_signal;

struct trk_siggen {
  uint64_t   seed, rng, n;
  double     if_hz;
  int        noise, count;
  trk_signal sig[TRK_SIG_MAX];
};

/* -----------------------------------------------------------------------------
 * Random numbers
 * ----------------------------------------------------------------------------- */
static uint64_t splitmix64(uint64_t x)
{
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

static uint64_t xorshift64s(uint64_t *s)
{
  uint64_t x = *s;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  *s = x;
  return x * 0x2545f4914f6cdd1dull;
}

/* uniform in (0, 1] */
static double uniform(uint64_t *s)
{
  return ((double)(xorshift64s(s) >> 11) + 1.0) / 9007199254740992.0;
}

/* -----------------------------------------------------------------------------
 * Scenario
 * ----------------------------------------------------------------------------- */
trk_siggen *trk_gen_new(uint64_t seed, double if_hz)
{
  trk_siggen *g = (trk_siggen *)calloc(1, sizeof(*g));

  if (!g)
    return NULL;
  g->seed  = splitmix64(seed);
  g->rng   = g->seed | 1u;
  g->if_hz = if_hz;
  g->noise = 1;
  return g;
}

void trk_gen_free(trk_siggen *g)
{
  free(g);
}

int trk_gen_add(trk_siggen *g, int prn, double cn0_dbhz, double doppler_hz,
                double doppler_rate_hz_s, double code_chips, double carr_cycles, int nav,
                int bit_offset_ms)
{
  trk_signal *s;
  uint8_t     bits[TRK_CODE_LEN];
  int         i;

  if (g->count >= TRK_SIG_MAX || trk_g2_for_prn(prn) < 0)
    return -1;
  s = &g->sig[g->count];
  memset(s, 0, sizeof(*s));

  s->active     = 1;
  s->prn        = prn;
  s->g2         = trk_g2_for_prn(prn);
  s->nav        = nav;
  s->nav_seed   = splitmix64(g->seed ^ (0x6e617662ull * (uint64_t)(g->count + 1)));
  s->amp        = sqrt(pow(10.0, cn0_dbhz / 10.0) * 2.0 / TRK_FS_HZ);
  s->doppler    = doppler_hz;
  s->rate       = doppler_rate_hz_s;
  s->code0      = code_chips;
  s->carr0      = carr_cycles;
  s->first_edge = (int64_t)ceil(bit_offset_ms + code_chips / TRK_CODE_LEN);
  trk_gold_chips(s->g2, bits);
  for (i = 0; i < TRK_CODE_LEN; i++)
    s->chip_val[i] = bits[i] ? -1 : 1;
  return g->count++;
}

void trk_gen_noise(trk_siggen *g, int on)
{
  g->noise = on ? 1 : 0;
}

void trk_gen_off(trk_siggen *g, int k)
{
  if (k >= 0 && k < g->count)
    g->sig[k].active = 0;
}

/* -----------------------------------------------------------------------------
 * Truth
 * ----------------------------------------------------------------------------- */
static void truth(const trk_siggen *g, const trk_signal *s, double n, double *code,
                  double *carr, double *doppler)
{
  double t  = n / TRK_FS_HZ;
  double dc = s->doppler * t + 0.5 * s->rate * t * t;

  *code    = s->code0 + TRK_CHIP_HZ * (t + dc / TRK_L1_HZ);
  *carr    = s->carr0 + g->if_hz * t + dc;
  *doppler = s->doppler + s->rate * t;
}

void trk_gen_truth(trk_siggen *g, int k, uint64_t n, double *code_chips, double *carr_cycles,
                   double *doppler_hz)
{
  if (k < 0 || k >= g->count) {
    *code_chips = *carr_cycles = *doppler_hz = 0.0;
    return;
  }
  truth(g, &g->sig[k], (double)n, code_chips, carr_cycles, doppler_hz);
}

int trk_gen_nav(trk_siggen *g, int k, int64_t period)
{
  const trk_signal *s;
  int64_t           bit;

  if (k < 0 || k >= g->count || !g->sig[k].nav)
    return 1;
  s   = &g->sig[k];
  bit = period - s->first_edge;
  bit = bit >= 0 ? bit / 20 : -1 - (-1 - bit) / 20;
  return (splitmix64(s->nav_seed + (uint64_t)bit) & 1u) ? -1 : 1;
}

void trk_gen_clean(trk_siggen *g, int k, uint64_t n, double *re, double *im)
{
  const trk_signal *s;
  double            code, carr, doppler, period, amp;
  int               chip;

  *re = *im = 0.0;
  if (k < 0 || k >= g->count || !g->sig[k].active)
    return;
  s = &g->sig[k];
  truth(g, s, (double)n, &code, &carr, &doppler);
  period = floor(code / TRK_CODE_LEN);
  chip   = (int)floor(code - period * TRK_CODE_LEN);
  if (chip < 0)
    chip = 0;
  if (chip >= TRK_CODE_LEN)
    chip = TRK_CODE_LEN - 1;
  amp = s->amp * s->chip_val[chip] * trk_gen_nav(g, k, (int64_t)period);
  carr -= floor(carr);
  *re = amp * cos(TWO_PI * carr);
  *im = amp * sin(TWO_PI * carr);
}

/* -----------------------------------------------------------------------------
 * Port samples
 * ----------------------------------------------------------------------------- */
static int quantize(double v)
{
  return ((v < 0.0) << 1) | (fabs(v) >= 1.0);
}

void trk_gen_next(trk_siggen *g, int *fe_i, int *fe_q)
{
  double i_val = 0.0, q_val = 0.0, re, im;
  int    k;

  if (g->noise) {
    double r = sqrt(-2.0 * log(uniform(&g->rng)));
    double a = TWO_PI * uniform(&g->rng);
    i_val    = r * cos(a);
    q_val    = r * sin(a);
  }
  for (k = 0; k < g->count; k++) {
    trk_gen_clean(g, k, g->n, &re, &im);
    i_val += re;
    q_val += im;
  }
  g->n++;
  *fe_i = quantize(i_val);
  *fe_q = quantize(q_val);
}

/* -----------------------------------------------------------------------------
 * Acquisition handover
 * ----------------------------------------------------------------------------- */
void trk_gen_start(trk_siggen *g, int k, uint64_t n_min, double dopp_err_hz,
                   double code_err_chips, uint64_t *n_start, uint32_t *frac,
                   uint32_t *carr_word, uint32_t *code_word, int *g2)
{
  double   code, carr, doppler, est, rate, c0, first, f;
  int64_t  cw;
  uint64_t steps;

  truth(g, &g->sig[k], (double)n_min, &code, &carr, &doppler);
  est = doppler + dopp_err_hz;

  *carr_word = (uint32_t)llround((g->if_hz + est) / TRK_FS_HZ * TWO_32);
  cw         = llround(TWO_32 * TRK_CHIP_HZ * (1.0 + est / TRK_L1_HZ) / TRK_FS_HZ);
  *code_word = (uint32_t)cw;
  *g2        = g->sig[k].g2;

  /* replica: the truth plus the error, advancing at the quantized code word */
  rate  = (double)cw / TWO_32;
  c0    = code + code_err_chips;
  first = ceil(c0 / TRK_CODE_LEN) * TRK_CODE_LEN;
  steps = (uint64_t)ceil((first - c0) / rate);
  f     = c0 + (double)steps * rate - first;
  if (f < 0.0) {
    steps++;
    f += rate;
  }
  *n_start = n_min + steps;
  *frac    = f * TWO_32 >= (double)cw ? (uint32_t)(cw - 1) : (uint32_t)floor(f * TWO_32);
}
