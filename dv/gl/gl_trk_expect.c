/* =============================================================================
 * gl_trk_expect.c : stimulus and model results for the tracking netlist test
 * ============================================================================= */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "ga_trk_model.h"

/* -----------------------------------------------------------------------------
 * Scenario
 * ----------------------------------------------------------------------------- */
#define TWO_32        4294967296.0
#define IF_HZ         4.1304e6
#define MS_SAMPLES    16368
#define CN0_DBHZ      45.0
#define DOPPLER_SPAN  3000
#define DOPP_ERR_HZ   100.0
#define CODE_ERR_CHIP 0.2

/* Samples are sent one per cycle. The START falls in block 2, and a TIC
   every 2 ms from 3 ms after it gives measurement sets during the run. */
#define BLOCKS        104
#define SAMPLE_COUNT  (BLOCKS * TRK_BLOCK)
#define SAMPLE_PERIOD 1
#define START_MIN     (2 * TRK_BLOCK + 100)
#define TIC_AFTER     (3 * MS_SAMPLES)
#define TIC_PERIOD    (2 * MS_SAMPLES)

#define WRITES_MAX    64
#define REPORTS_MAX   256
#define SETS_MAX      32
#define SET_WORDS     11

/* -----------------------------------------------------------------------------
 * Example coefficient sets 0 and 1, design specification section 7
 * ----------------------------------------------------------------------------- */
typedef struct {
  uint32_t k1, s1, k2, s2, k3, s3, f1, sf1, f2, sf2, d1, sd1, d2, sd2;
  uint32_t spacing, fll_2q, lock_shift, cos_thr, lock_n, lost_n, pwr_thr;
} coef_values;

static const coef_values example_sets[2] = {
    {50405, 2, 38741, 7, 0,     0,  41984, 2, 0, 0, 56005, 4, 47828, 11, 16, 1, 3, 154, 20, 100, 11},
    {48165, 2, 54029, 9, 60105, 15, 0,     0, 0, 0, 33603, 4, 45915, 13, 8,  0, 3, 154, 50, 200, 11},
};

/* -----------------------------------------------------------------------------
 * Random numbers, as in gl_expect.c
 * ----------------------------------------------------------------------------- */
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

static double rng_unit(void)
{
  return (double)rng_next() / TWO_32;
}

/* -----------------------------------------------------------------------------
 * Register writes, applied to the model and listed for the testbench
 * ----------------------------------------------------------------------------- */
static uint32_t write_addr[WRITES_MAX];
static uint32_t write_data[WRITES_MAX];
static int      write_count;

static void wr(trk_model *m, uint32_t addr, uint32_t data)
{
  if (write_count == WRITES_MAX) {
    fprintf(stderr, "gl_trk_expect: more than %d writes\n", WRITES_MAX);
    exit(1);
  }
  if (trk_mdl_write(m, addr, data, -1)) {
    fprintf(stderr, "gl_trk_expect: model refused 0x%08x to 0x%03x\n", data, addr);
    exit(1);
  }
  write_addr[write_count] = addr;
  write_data[write_count] = data;
  write_count++;
}

static void coef_load(trk_model *m)
{
  int s;

  for (s = 0; s < 2; s++) {
    const coef_values *c    = &example_sets[s];
    uint32_t           base = TRK_R_COEF + 32u * (uint32_t)s;
    wr(m, base + 0, c->k1 | c->k2 << 16);
    wr(m, base + 4, c->k3 | c->f1 << 16);
    wr(m, base + 8, c->f2 | c->d1 << 16);
    wr(m, base + 12, c->d2 | c->spacing << 16 | c->fll_2q << 24 | c->lock_shift << 28);
    wr(m, base + 16,
       c->s1 | c->s2 << 5 | c->s3 << 10 | c->sf1 << 15 | c->sf2 << 20 | c->sd1 << 25);
    wr(m, base + 20, c->sd2 | c->cos_thr << 8 | c->lock_n << 16 | c->lost_n << 24);
    wr(m, base + 24, c->pwr_thr);
  }
}

/* -----------------------------------------------------------------------------
 * Output
 * ----------------------------------------------------------------------------- */
static FILE *open_out(const char *dir, const char *name)
{
  char  path[1024];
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
    fprintf(stderr, "gl_trk_expect: write failed\n");
    exit(1);
  }
}

/* =============================================================================
 * Main
 * ============================================================================= */
int main(int argc, char **argv)
{
  static uint8_t  samples[SAMPLE_COUNT];
  static uint64_t reports[REPORTS_MAX];
  static uint32_t sets[SETS_MAX][SET_WORDS];
  trk_model      *model;
  trk_siggen     *gen;
  uint64_t        fe_base, n_start, report, written, tic;
  uint32_t        frac, carr, code, seq;
  double          doppler, dopp_err, code_err;
  int             seed, chan, prn, sig, g2, bit_offset, n, w;
  int             report_count = 0, set_count = 0, prompt_count = 0;
  FILE           *f;

  if (argc != 3) {
    fprintf(stderr, "usage: gl_trk_expect seed outdir\n");
    return 1;
  }
  seed = atoi(argv[1]);

  /* scenario */
  rng_init((uint32_t)seed);
  fe_base  = (uint64_t)(rng_next() & 0x7fffu) << 32;
  fe_base |= rng_next();
  chan       = rng_range(0, TRK_CHANNELS - 1);
  prn        = rng_range(1, 32);
  doppler    = (double)rng_range(-DOPPLER_SPAN, DOPPLER_SPAN);
  dopp_err   = rng_range(0, 1) ? DOPP_ERR_HZ : -DOPP_ERR_HZ;
  code_err   = rng_range(0, 1) ? CODE_ERR_CHIP : -CODE_ERR_CHIP;
  bit_offset = rng_range(0, 19);

  gen = trk_gen_new((uint64_t)seed, IF_HZ);
  model = trk_mdl_new(1);
  if (!gen || !model) {
    fprintf(stderr, "gl_trk_expect: out of memory\n");
    return 1;
  }
  sig = trk_gen_add(gen, prn, CN0_DBHZ, doppler, 0.0, 1023.0 * rng_unit(), rng_unit(), 1,
                    bit_offset);
  trk_gen_start(gen, sig, START_MIN, dopp_err, code_err, &n_start, &frac, &carr, &code, &g2);
  tic = fe_base + n_start + TIC_AFTER + (uint64_t)rng_range(0, TRK_BLOCK - 1);

  /* set-up, all before the first sample */
  wr(model, TRK_R_IF_WORD, (uint32_t)llround(IF_HZ / TRK_FS_HZ * TWO_32));
  coef_load(model);
  wr(model, TRK_R_IRQ_ENABLE, 0x3u);
  wr(model, TRK_R_CTRL, 1);
  wr(model, TRK_R_TIC_PERIOD, TIC_PERIOD);
  wr(model, TRK_R_TIC_LO, (uint32_t)tic);
  wr(model, TRK_R_TIC_HI, (uint32_t)(tic >> 32));
  wr(model, TRK_R_CMD_SMP_LO, (uint32_t)(fe_base + n_start));
  wr(model, TRK_R_CMD_SMP_HI, (uint32_t)((fe_base + n_start) >> 32));
  wr(model, TRK_R_CMD_CARR, carr);
  wr(model, TRK_R_CMD_CODE, code);
  wr(model, TRK_R_CMD_FRAC, frac);
  wr(model, TRK_R_CMD_PARAM, (uint32_t)g2 | (uint32_t)bit_offset << 16 | 0u << 24 | 1u << 28);
  wr(model, TRK_R_CMD, 1u | (uint32_t)chan << 8);

  /* samples through the model */
  for (n = 0; n < SAMPLE_COUNT; n++) {
    int fe_i, fe_q;
    trk_gen_next(gen, &fe_i, &fe_q);
    samples[n] = (uint8_t)((fe_i & 3) << 2 | (fe_q & 3));
    trk_mdl_sample(model, fe_i, fe_q, fe_base + (uint64_t)n);
  }

  while (trk_mdl_report_pop(model, &report)) {
    if (report_count == REPORTS_MAX) {
      fprintf(stderr, "gl_trk_expect: more than %d reports\n", REPORTS_MAX);
      return 1;
    }
    prompt_count += (int)(report >> 52 & 1u);
    reports[report_count++] = report;
  }
  while (trk_mdl_set_pop(model, &seq, &written)) {
    if (set_count == SETS_MAX) {
      fprintf(stderr, "gl_trk_expect: more than %d sets\n", SETS_MAX);
      return 1;
    }
    sets[set_count][0] = seq;
    sets[set_count][1] = (uint32_t)written;
    sets[set_count][2] = (uint32_t)(written >> 32);
    for (w = 0; w < 8; w++)
      sets[set_count][3 + w] = trk_mdl_set_word(model, chan, w);
    set_count++;
  }

  /* files */
  f = open_out(argv[2], "gl_trk_job.hex");
  fprintf(f, "%08x // sample counter 31:0\n", (uint32_t)fe_base);
  fprintf(f, "%08x // sample counter 47:32\n", (uint32_t)(fe_base >> 32));
  fprintf(f, "%08x // samples\n", SAMPLE_COUNT);
  fprintf(f, "%08x // sample period in cycles\n", SAMPLE_PERIOD);
  fprintf(f, "%08x // writes\n", write_count);
  fprintf(f, "%08x // reports\n", report_count);
  fprintf(f, "%08x // sets\n", set_count);
  fprintf(f, "%08x // channel\n", chan);
  fprintf(f, "%08x // CMD_ERR\n", trk_mdl_cmd_err(model));
  fprintf(f, "%08x // prompt reports\n", prompt_count);
  fprintf(f, "%08x // blocks\n", trk_mdl_blocks(model));
  close_out(f);

  f = open_out(argv[2], "gl_trk_writes.hex");
  for (n = 0; n < write_count; n++)
    fprintf(f, "%04x%08x\n", write_addr[n], write_data[n]);
  close_out(f);

  f = open_out(argv[2], "gl_trk_samples.hex");
  for (n = 0; n < SAMPLE_COUNT; n++)
    fprintf(f, "%x\n", samples[n]);
  close_out(f);

  f = open_out(argv[2], "gl_trk_reports.hex");
  for (n = 0; n < report_count; n++)
    fprintf(f, "%016llx\n", (unsigned long long)reports[n]);
  close_out(f);

  f = open_out(argv[2], "gl_trk_sets.hex");
  for (n = 0; n < set_count; n++) {
    for (w = 0; w < SET_WORDS; w++)
      fprintf(f, "%08x ", sets[n][w]);
    fprintf(f, "\n");
  }
  close_out(f);

  f = open_out(argv[2], "gl_trk_status.hex");
  for (n = 0; n < TRK_CHANNELS; n++)
    fprintf(f, "%08x\n", trk_mdl_status(model, n));
  close_out(f);

  printf("gl_trk_expect: seed %d  channel %d  PRN %d  Doppler %.0f Hz  errors %.0f Hz %.1f chip"
         "  START 0x%012llx  reports %d (prompt %d)  sets %d  state %u\n",
         seed, chan, prn, doppler, dopp_err, code_err, (unsigned long long)(fe_base + n_start),
         report_count, prompt_count, set_count, trk_mdl_status(model, chan) & 7u);
  trk_mdl_free(model);
  trk_gen_free(gen);
  return 0;
}
