/* =============================================================================
 * gl_expect.c : stimulus and model results for the netlist test
 * ============================================================================= */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "ga_model.h"

/* -----------------------------------------------------------------------------
 * Scenario of top_single_bin
 * ----------------------------------------------------------------------------- */
#define IF_HZ        2.5e5
#define NOISE_SIGMA  1.0
#define CN0_DBHZ     45.0
#define NO_FLIP      (-1)
#define JOB_BINS     1
#define JOB_LEN      1
#define JOB_THRESH   0x20
#define PORT_RATE    16.368e6
#define CAP_RATE     2.048e6

/* Samples written, and the capture starts for which a result is computed.
   The testbench pushes its job within the first few dozen samples. */
#define SAMPLE_COUNT 65536
#define TAG_WINDOW   256

/* -----------------------------------------------------------------------------
 * Testbench random numbers
 * ----------------------------------------------------------------------------- */
/* Same xorshift and draw order as the top-level testbench, so one seed gives
   the same satellite and sample counter there and here. */
static uint64_t rng_state;

static void rng_init(uint32_t seed)
{
  int n;

  rng_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)seed;
  if (rng_state == 0)
    rng_state = 1;
  for (n = 0; n < 4; n++) {
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
  }
}

static uint32_t rng_next(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 32);
}

static int rng_range(int lo, int hi)
{
  return lo + (int)(rng_next() % (uint32_t)(hi - lo + 1));
}

/* -----------------------------------------------------------------------------
 * Output
 * ----------------------------------------------------------------------------- */
static FILE *open_out(const char *dir, const char *name)
{
  char path[1024];
  FILE *f;

  snprintf(path, sizeof(path), "%s/%s", dir, name);
  f = fopen(path, "w");
  if (!f) {
    perror(path);
    exit(1);
  }
  return f;
}

static void close_out(FILE *f)
{
  if (ferror(f) || fclose(f) != 0) {
    fprintf(stderr, "gl_expect: write failed\n");
    exit(1);
  }
}

/* =============================================================================
 * Main
 * ============================================================================= */
int main(int argc, char **argv)
{
  static uint8_t samples[SAMPLE_COUNT];
  static ga_model model;
  ga_siggen gen;
  uint64_t  fe_base;
  uint32_t  if_word, dopp_word;
  double    doppler_hz, phase_samples;
  int       prn, g2, seed, k, n;
  FILE     *f;

  if (argc != 3) {
    fprintf(stderr, "usage: gl_expect seed outdir\n");
    return 1;
  }
  seed = atoi(argv[1]);

  /* satellite and sample counter */
  rng_init((uint32_t)seed);
  fe_base  = (uint64_t)(rng_next() & 0xffffu) << 32;
  fe_base |= rng_next();
  fe_base &= 0x7FFFFFFFFFFFull;
  prn           = rng_range(1, 32);
  doppler_hz    = 500.0 * rng_range(-10, 10);
  phase_samples = (double)rng_range(0, 2047);
  phase_samples += (double)rng_range(0, 99) / 100.0;
  g2 = ga_g2_for_prn(prn);

  if_word   = (uint32_t)(int64_t)llround(IF_HZ * 4294967296.0 / PORT_RATE);
  dopp_word = (uint32_t)(int64_t)llround(doppler_hz * 4294967296.0 / CAP_RATE);

  /* port samples */
  ga_siggen_init(&gen, seed, IF_HZ, NOISE_SIGMA);
  ga_siggen_add(&gen, g2, doppler_hz, phase_samples, CN0_DBHZ, NO_FLIP);
  for (n = 0; n < SAMPLE_COUNT; n++)
    samples[n] = (uint8_t)ga_siggen_next(&gen);

  f = open_out(argv[2], "gl_samples.hex");
  for (n = 0; n < SAMPLE_COUNT; n++)
    fprintf(f, "%x\n", samples[n]);
  close_out(f);

  /* job and sample counter, one word a line */
  f = open_out(argv[2], "gl_job.hex");
  fprintf(f, "%08x // sample counter 31:0\n", (uint32_t)fe_base);
  fprintf(f, "%08x // sample counter 47:32\n", (uint32_t)(fe_base >> 32));
  fprintf(f, "%08x // FE_IF\n", if_word);
  fprintf(f, "%08x // FE_DEC\n", GA_FE_DEC_RST);
  fprintf(f, "%08x // FE_QUANT\n", GA_FE_QUANT_RST);
  fprintf(f, "%08x // PRN\n", prn);
  fprintf(f, "%08x // G2_INIT\n", g2);
  fprintf(f, "%08x // CENTRE\n", dopp_word);
  fprintf(f, "%08x // BINS\n", JOB_BINS);
  fprintf(f, "%08x // LEN\n", JOB_LEN);
  fprintf(f, "%08x // THRESH\n", JOB_THRESH);
  fprintf(f, "%08x // samples\n", SAMPLE_COUNT);
  fprintf(f, "%08x // tag window\n", TAG_WINDOW);
  close_out(f);

  /* model result for a capture starting at each sample of the window */
  ga_model_init(&model);
  f = open_out(argv[2], "gl_expect.hex");
  for (k = 0; k < TAG_WINDOW; k++) {
    int status;
    const ga_result *r = &model.result;

    ga_model_reset(&model);
    ga_model_fe_config(&model, if_word, 0, GA_FE_DEC_RST, GA_FE_QUANT_RST);
    ga_model_capture_begin(&model, JOB_LEN);
    for (n = k; n < SAMPLE_COUNT && model.cap_running; n++)
      ga_model_port_sample(&model, samples[n]);
    if (model.cap_running) {
      fprintf(stderr, "gl_expect: %d samples do not fill the capture\n", SAMPLE_COUNT);
      return 1;
    }
    status = ga_model_job(&model, GA_MODE_EXACT, g2, dopp_word, JOB_BINS, JOB_LEN,
                          JOB_THRESH);
    if (status != GA_ST_OK) {
      fprintf(stderr, "gl_expect: model status %d at tag offset %d\n", status, k);
      return 1;
    }
    fprintf(f, "%08x %08x %08x %08x %08x %08x // offset %d\n", r->detect, r->bin,
            r->phase, r->peak1, r->peak2, r->exp, k);
  }
  close_out(f);
  ga_model_free(&model);

  printf("gl_expect: seed %d  PRN %d  doppler %.1f Hz  phase %.2f samples  "
         "counter 0x%012llx\n",
         seed, prn, doppler_hz, phase_samples, (unsigned long long)fe_base);
  return 0;
}
