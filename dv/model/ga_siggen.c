/* =============================================================================
 * ga_siggen.c : GPS L1 C/A port sample generator
 * ============================================================================= */
#include <math.h>
#include <string.h>

#include "ga_model.h"

#define TWO_PI       6.283185307179586476925286766559
#define PORT_RATE    16.368e6
#define CHIP_RATE    1.023e6
#define L1_HZ        1575.42e6
#define CAPTURE_RATE 2.048e6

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
void ga_siggen_init(ga_siggen *g, int seed, double if_hz, double noise_sigma)
{
  memset(g, 0, sizeof(*g));
  g->seed  = splitmix64((uint64_t)(uint32_t)seed);
  g->rng   = g->seed | 1u;
  g->if_hz = if_hz;
  g->sigma = noise_sigma;
}

int ga_siggen_add(ga_siggen *g, int g2_init, double doppler_hz,
                  double code_phase_samples, double cn0_dbhz, int nav_flip_ms)
{
  ga_satellite *s;
  uint64_t      phase_state;

  if (g->sat_count >= GA_SIG_SATS)
    return -1;
  s = &g->sat[g->sat_count];

  /* The carrier phase draws from its own stream, so the noise sequence does
     not depend on how many satellites were added. */
  phase_state = splitmix64(g->seed ^ (0x51ed2701ull * (uint64_t)(g->sat_count + 1))) | 1u;

  ga_code_chips(g2_init, s->chips);
  s->amplitude  = sqrt(pow(10.0, cn0_dbhz / 10.0) * 2.0 / PORT_RATE);
  s->carrier_hz = g->if_hz + doppler_hz;
  s->phase0     = TWO_PI * uniform(&phase_state);
  s->chip_rate  = CHIP_RATE * (1.0 + doppler_hz / L1_HZ);
  s->start_s    = code_phase_samples / CAPTURE_RATE;
  s->flip_ms    = nav_flip_ms;
  g->sat_count++;
  return 0;
}

/* -----------------------------------------------------------------------------
 * Port samples
 * ----------------------------------------------------------------------------- */
static int quantize(double v)
{
  return ((v < 0.0) << 1) | (fabs(v) >= 1.0);
}

int ga_siggen_next(ga_siggen *g)
{
  double t = (double)g->k / PORT_RATE;
  double i_val, q_val, r, a;
  int    n;

  /* Box-Muller, one pair per sample */
  r     = sqrt(-2.0 * log(uniform(&g->rng)));
  a     = TWO_PI * uniform(&g->rng);
  i_val = g->sigma * r * cos(a);
  q_val = g->sigma * r * sin(a);

  for (n = 0; n < g->sat_count; n++) {
    const ga_satellite *s = &g->sat[n];
    double chips  = (t - s->start_s) * s->chip_rate;
    double epoch  = floor(chips / GA_CODE_LEN);
    int    chip   = (int)floor(chips - epoch * GA_CODE_LEN);
    double cycles = s->carrier_hz * t;
    double amp    = s->amplitude;
    double phase;

    if (chip < 0)
      chip = 0;
    if (chip >= GA_CODE_LEN)
      chip = GA_CODE_LEN - 1;
    if (s->chips[chip])
      amp = -amp;
    if (s->flip_ms >= 0 && epoch >= (double)s->flip_ms)
      amp = -amp;

    phase  = TWO_PI * (cycles - floor(cycles)) + s->phase0;
    i_val += amp * cos(phase);
    q_val += amp * sin(phase);
  }

  g->k++;
  return (quantize(i_val) << 2) | quantize(q_val);
}
