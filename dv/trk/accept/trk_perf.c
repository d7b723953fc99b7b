/* =============================================================================
 * trk_perf.c : performance runs of the tracking bank model
 * ============================================================================= */
#define _POSIX_C_SOURCE 200809L

#include <errno.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#include "ga_trk_model.h"

#define TWO_32      4294967296.0
#define IF_HZ       4.1304e6
#define MS_SAMPLES  16368
#define ONE_G_HZ_S  51.53 /* 9.80665 m/s^2 over the L1 wavelength */
#define CHAN        5
#define PROCS_MAX   3

/* -----------------------------------------------------------------------------
 * Targets
 * ----------------------------------------------------------------------------- */
#define PULLIN_MS        500.0
#define PULLIN_SHARE     0.95
#define FALSE_LOCK_HZ    25.0
#define STEADY_CODE_CHIP 0.05
#define STEADY_CARR_DEG  10.0
#define STEADY_WINDOW_MS 2000.0
#define FXP_MARGIN       1.10
#define DYN_HOLD_MS      3000.0

/* Loss-of-signal bound of the 1 ms example sets, interface datasheet 4.3.
   The harness sees a LOST at the end of its block, up to one block after
   the integration that made it, so that block is allowed on top. */
#define LOST_BOUND_MS    239.0
#define BLOCK_MS         (2048.0 / MS_SAMPLES)

/* -----------------------------------------------------------------------------
 * Example coefficient sets, design specification section 7
 * ----------------------------------------------------------------------------- */
typedef struct {
  uint32_t k1, s1, k2, s2, k3, s3, f1, sf1, f2, sf2, d1, sd1, d2, sd2;
  uint32_t spacing, fll_2q, lock_shift, cos_thr, lock_n, lost_n, pwr_thr;
} coef_values;

static const coef_values example_sets[4] = {
    {50405, 2, 38741, 7, 0,     0,  41984, 2, 0,     0, 56005, 4, 47828, 11, 16, 1, 3, 154, 20, 100, 11},
    {48165, 2, 54029, 9, 60105, 15, 0,     0, 0,     0, 33603, 4, 45915, 13, 8,  0, 3, 154, 50, 200, 11},
    {51376, 3, 38420, 6, 56988, 9,  44804, 4, 38262, 7, 44804, 6, 38262, 11, 16, 1, 2, 154, 5,  10,  625},
    {64220, 4, 60032, 8, 55653, 11, 0,     0, 0,     0, 33603, 6, 57394, 13, 8,  0, 2, 154, 10, 20,  625},
};

/* =============================================================================
 * Runs and trials
 * ============================================================================= */
enum { RUN_PULLIN, RUN_STEADY, RUN_FXP, RUN_DYN, RUN_LOST };

typedef struct {
  const char *name;
  int         kind, trials;
  uint64_t    seed;
} run_def;

static const run_def runs[] = {
    {"pullin", RUN_PULLIN, 100, 7101},
    {"steady", RUN_STEADY, 24, 7201},
    {"fxp", RUN_FXP, 24, 7301},
    {"dyn", RUN_DYN, 20, 7401},
    {"lost", RUN_LOST, 20, 7501},
};

typedef struct {
  int      prn, zero_doppler, models;
  double   cn0, doppler, rate, dopp_err, code_err;
  double   lock_limit_ms, window_ms, stop_after_ms, tail_ms;
} scenario;

/* one record per trial, written by a worker and read by the parent */
typedef struct {
  int      trial, complete;
  uint64_t seed;
  scenario sc;
  double   track_ms[2], track_freq_err[2];
  int      left_track[2], lost_present[2];
  double   lost_delay_ms;
  int      lost_reason;
  double   code_sq[2], carr_sq[2];
  int      points[2];
  double   code_rms[2], carr_rms[2];
} trial_result;

/* -----------------------------------------------------------------------------
 * Random numbers for the scenario
 * ----------------------------------------------------------------------------- */
static uint64_t mix64(uint64_t x)
{
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

static double draw(uint64_t *state)
{
  *state = mix64(*state);
  return (double)(*state >> 11) / 9007199254740992.0;
}

static double draw_span(uint64_t *state, double span)
{
  return span * (2.0 * draw(state) - 1.0);
}

/* =============================================================================
 * Bank set-up
 * ============================================================================= */
static void wr(trk_model *m, uint32_t addr, uint32_t data)
{
  if (trk_mdl_write(m, addr, data, -1)) {
    fprintf(stderr, "trk_perf: write of 0x%08x to 0x%03x refused\n", data, addr);
    exit(2);
  }
}

static void coef_load(trk_model *m)
{
  int s;

  for (s = 0; s < 4; s++) {
    const coef_values *c    = &example_sets[s];
    uint32_t           base = 0x100 + 32u * (uint32_t)s;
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

static void bank_start(trk_model *m, uint64_t start, uint32_t carr, uint32_t code,
                       uint32_t frac, int g2, uint64_t tic)
{
  wr(m, TRK_R_IF_WORD, (uint32_t)llround(IF_HZ / TRK_FS_HZ * TWO_32));
  coef_load(m);
  wr(m, TRK_R_CTRL, 1);

  /* 1 ms integrations, pull-in set 0, tracking set 1 */
  wr(m, TRK_R_CMD_SMP_LO, (uint32_t)start);
  wr(m, TRK_R_CMD_SMP_HI, (uint32_t)(start >> 32));
  wr(m, TRK_R_CMD_CARR, carr);
  wr(m, TRK_R_CMD_CODE, code);
  wr(m, TRK_R_CMD_FRAC, frac);
  wr(m, TRK_R_CMD_PARAM, (uint32_t)g2 | 0u << 24 | 1u << 28);
  wr(m, TRK_R_CMD, 1u | (uint32_t)CHAN << 8);

  wr(m, TRK_R_TIC_PERIOD, MS_SAMPLES);
  wr(m, TRK_R_TIC_LO, (uint32_t)tic);
  wr(m, TRK_R_TIC_HI, (uint32_t)(tic >> 32));
}

/* =============================================================================
 * Scenarios
 * ============================================================================= */
static scenario scenario_for(int kind, int trial, uint64_t seed)
{
  uint64_t r = seed * 0x9e3779b97f4a7c15ull;
  scenario sc;

  memset(&sc, 0, sizeof(sc));
  sc.prn           = 1 + (int)(draw(&r) * 32.0);
  sc.doppler       = draw_span(&r, 4500.0);
  sc.dopp_err      = draw_span(&r, 250.0);
  sc.code_err      = draw_span(&r, 0.5);
  sc.models        = 1;
  sc.lock_limit_ms = PULLIN_MS;

  switch (kind) {
  case RUN_PULLIN:
    sc.cn0 = 40.0;
    break;
  case RUN_STEADY:
  case RUN_FXP:
    sc.cn0           = 35.0;
    sc.lock_limit_ms = 1500.0;
    sc.window_ms     = STEADY_WINDOW_MS;
    sc.models        = kind == RUN_FXP ? 2 : 1;
    sc.lock_limit_ms = kind == RUN_FXP ? 3000.0 : 1500.0;
    /* every third trial has no Doppler, so no code Doppler either */
    if (trial % 3 == 0) {
      sc.doppler      = 0.0;
      sc.zero_doppler = 1;
    }
    break;
  case RUN_DYN:
    sc.cn0           = 40.0;
    sc.dopp_err      = sc.dopp_err / 5.0;
    sc.code_err      = sc.code_err / 5.0;
    sc.rate          = (trial & 1) ? -ONE_G_HZ_S : ONE_G_HZ_S;
    sc.lock_limit_ms = 1000.0;
    sc.window_ms     = DYN_HOLD_MS;
    break;
  default:
    sc.cn0           = 35.0 + 5.0 * (trial % 4);
    sc.dopp_err      = sc.dopp_err / 5.0;
    sc.code_err      = sc.code_err / 5.0;
    sc.lock_limit_ms = 3000.0;
    sc.window_ms     = 300.0;
    sc.stop_after_ms = 300.0;
    sc.tail_ms       = LOST_BOUND_MS + 100.0;
    break;
  }
  return sc;
}

/* -----------------------------------------------------------------------------
 * Errors against the generator's truth
 * ----------------------------------------------------------------------------- */
static double wrap(double x, double span)
{
  return x - span * floor(x / span + 0.5);
}

/* Code error in chips and carrier error in cycles of one snapshot. The
   carrier error is taken modulo half a cycle, because the Costas loop may
   settle on either sign of the navigation data. */
static void snapshot_errors(trk_model *m, trk_siggen *g, uint64_t n, double *code_err,
                            double *carr_err)
{
  double   code, carr, doppler, replica_code, replica_carr;
  uint32_t chip  = trk_mdl_set_word(m, CHAN, 1) & 0x3ffu;
  uint32_t frac  = trk_mdl_set_word(m, CHAN, 2);
  uint32_t phase = trk_mdl_set_word(m, CHAN, 4);
  int32_t  cyc   = (int32_t)trk_mdl_set_word(m, CHAN, 5);

  trk_gen_truth(g, 0, n, &code, &carr, &doppler);
  replica_code = chip + frac / TWO_32;
  replica_carr = cyc + phase / TWO_32;
  *code_err    = wrap(replica_code - code, TRK_CODE_LEN);
  *carr_err    = wrap(replica_carr - carr, 0.5);
}

/* =============================================================================
 * One trial
 * ============================================================================= */
typedef struct {
  trk_model *m;
  uint32_t   carr_word;
  int        state, tracked;
  uint64_t   lock_n, lost_n;
  int        lost_reason;
} model_track;

/* Drains the model's outputs after a block. State changes come from the
   prompt and state reports of the channel. The words of an integration are
   made before its report, so carr_word is the one its update wrote. */
static void service(model_track *t, trial_result *res, int idx, trk_siggen *g, uint64_t n_end,
                    uint64_t stop_n, int stopped)
{
  uint64_t rpt;
  int      chan, epoch;
  uint32_t carr, code;
  double   sums[6];

  while (trk_mdl_words_pop(t->m, &chan, &carr, &code))
    if (chan == CHAN)
      t->carr_word = carr;
  while (trk_mdl_int_pop(t->m, &chan, &epoch, sums))
    ;
  while (trk_mdl_report_pop(t->m, &rpt)) {
    int state  = (int)((rpt >> 53) & 7u);
    int reason = (int)((rpt >> 56) & 3u);

    if ((int)(rpt >> 58) != CHAN || !((rpt >> 51) & 1u))
      continue;
    if (state == TRK_ST_TRACK && !t->tracked) {
      double code_chips, carr_cycles, doppler;
      trk_gen_truth(g, 0, n_end, &code_chips, &carr_cycles, &doppler);
      res->track_freq_err[idx] = (int32_t)t->carr_word / TWO_32 * TRK_FS_HZ - IF_HZ - doppler;
      t->tracked               = 1;
      t->lock_n          = n_end;
      res->track_ms[idx] = (double)(int)((rpt >> 32) & 0x7ffffu);
    } else if (t->tracked && t->state == TRK_ST_TRACK && state != TRK_ST_TRACK && !stopped) {
      res->left_track[idx]++;
    }
    if (state == TRK_ST_LOST && !t->lost_n) {
      t->lost_n        = n_end;
      t->lost_reason   = reason;
      if (stopped && idx == 0) {
        res->lost_delay_ms = (double)(n_end - stop_n) / MS_SAMPLES;
        res->lost_reason   = reason;
      } else {
        res->lost_present[idx] = 1;
      }
    }
    t->state = state;
  }
}

static void run_trial(int kind, int trial, uint64_t seed, trial_result *res)
{
  scenario     sc = scenario_for(kind, trial, seed);
  uint64_t     r  = mix64(seed ^ 0x5eed);
  trk_siggen  *g;
  model_track  t[2];
  uint64_t     base, n_start, n, tic, stop_n = 0, window_lo = 0, window_hi = 0, end_n;
  uint32_t     frac, carr_word, code_word;
  int          g2, i, sig, stopped = 0;

  memset(res, 0, sizeof(*res));
  memset(t, 0, sizeof(t));
  res->trial         = trial;
  res->seed          = seed;
  res->sc            = sc;
  res->track_ms[0]   = res->track_ms[1] = -1.0;
  res->lost_delay_ms = -1.0;

  /* signal and handover */
  g   = trk_gen_new(seed, IF_HZ);
  sig = trk_gen_add(g, sc.prn, sc.cn0, sc.doppler, sc.rate, draw(&r) * TRK_CODE_LEN, draw(&r), 1,
                    (int)(draw(&r) * 20.0));
  if (!g || sig != 0) {
    fprintf(stderr, "trk_perf: generator set-up failed in trial %d\n", trial);
    exit(2);
  }
  trk_gen_start(g, sig, 3000, sc.dopp_err, sc.code_err, &n_start, &frac, &carr_word, &code_word,
                &g2);
  base = ((uint64_t)1 << 36) + (mix64(seed) & 0xffffffu);
  tic  = base + n_start + 1000;

  for (i = 0; i < sc.models; i++) {
    t[i].m = trk_mdl_new(i == 0);
    if (!t[i].m) {
      fprintf(stderr, "trk_perf: out of memory\n");
      exit(2);
    }
    bank_start(t[i].m, base + n_start, carr_word, code_word, frac, g2, tic);
  }

  /* Block 0 starts at generator sample 0, so every block ends on a multiple
     of 2,048 samples. */
  end_n = n_start + (uint64_t)(sc.lock_limit_ms * MS_SAMPLES) + TRK_BLOCK;
  for (n = 0; n < end_n; n++) {
    int fe_i, fe_q;

    if (sc.stop_after_ms > 0.0 && !stopped && window_lo && n == stop_n) {
      trk_gen_off(g, sig);
      stopped = 1;
    }
    trk_gen_next(g, &fe_i, &fe_q);
    for (i = 0; i < sc.models; i++)
      trk_mdl_sample(t[i].m, fe_i, fe_q, base + n);
    if ((n + 1) % TRK_BLOCK)
      continue;

    for (i = 0; i < sc.models; i++)
      service(&t[i], res, i, g, n + 1, stop_n, stopped);

    /* measurement window once every model is in TRACK */
    if (!window_lo && t[0].tracked && (sc.models < 2 || t[1].tracked)) {
      window_lo = n + 1;
      window_hi = window_lo + (uint64_t)(sc.window_ms * MS_SAMPLES);
      end_n     = window_hi + TRK_BLOCK;
      if (sc.stop_after_ms > 0.0) {
        stop_n = window_lo + (uint64_t)(sc.stop_after_ms * MS_SAMPLES);
        end_n  = stop_n + (uint64_t)(sc.tail_ms * MS_SAMPLES);
      }
      if (kind == RUN_PULLIN)
        end_n = n + 1;
    }

    /* sets: TIC j lies at tic + j ms */
    for (i = 0; i < sc.models; i++) {
      uint32_t seq;
      uint64_t written;
      while (trk_mdl_set_pop(t[i].m, &seq, &written)) {
        uint64_t at = tic + (uint64_t)(seq / 2 - 1) * MS_SAMPLES - base;
        double   code_err, carr_err;
        if (!((written >> CHAN) & 1u) || !window_lo || at < window_lo || at >= window_hi ||
            (stopped && at >= stop_n))
          continue;
        snapshot_errors(t[i].m, g, at, &code_err, &carr_err);
        res->code_sq[i] += code_err * code_err;
        res->carr_sq[i] += carr_err * carr_err;
        res->points[i]++;
      }
    }
  }

  for (i = 0; i < sc.models; i++) {
    if (res->points[i]) {
      res->code_rms[i] = sqrt(res->code_sq[i] / res->points[i]);
      res->carr_rms[i] = 360.0 * sqrt(res->carr_sq[i] / res->points[i]);
    }
    trk_mdl_free(t[i].m);
  }
  trk_gen_free(g);
  res->complete = 1;
}

/* =============================================================================
 * Workers
 * ============================================================================= */
static int write_all(int fd, const void *buf, size_t len)
{
  const char *p = (const char *)buf;

  while (len) {
    ssize_t w = write(fd, p, len);
    if (w < 0 && errno == EINTR)
      continue;
    if (w <= 0)
      return -1;
    p += w;
    len -= (size_t)w;
  }
  return 0;
}

/* Trials are dealt round the workers. A worker that dies leaves its
   trials without a record, which the parent reports as a failure. */
static int run_parallel(const run_def *rd, int trials, uint64_t seed, int procs,
                        trial_result *out)
{
  pid_t pid[PROCS_MAX];
  int   fd[PROCS_MAX], p, k, failed = 0;

  for (p = 0; p < procs; p++) {
    int pipe_fd[2];
    if (pipe(pipe_fd)) {
      perror("trk_perf: pipe");
      return -1;
    }
    pid[p] = fork();
    if (pid[p] < 0) {
      perror("trk_perf: fork");
      return -1;
    }
    if (pid[p] == 0) {
      close(pipe_fd[0]);
      for (k = p; k < trials; k += procs) {
        trial_result res;
        run_trial(rd->kind, k, seed + (uint64_t)k, &res);
        if (write_all(pipe_fd[1], &res, sizeof(res)))
          _exit(3);
      }
      close(pipe_fd[1]);
      _exit(0);
    }
    close(pipe_fd[1]);
    fd[p] = pipe_fd[0];
  }

  for (p = 0; p < procs; p++) {
    trial_result res;
    for (;;) {
      size_t  got = 0;
      ssize_t rd_n;
      while (got < sizeof(res)) {
        rd_n = read(fd[p], (char *)&res + got, sizeof(res) - got);
        if (rd_n < 0 && errno == EINTR)
          continue;
        if (rd_n <= 0)
          break;
        got += (size_t)rd_n;
      }
      if (got != sizeof(res))
        break;
      if (res.trial >= 0 && res.trial < trials)
        out[res.trial] = res;
    }
    close(fd[p]);
  }

  for (p = 0; p < procs; p++) {
    int status;
    if (waitpid(pid[p], &status, 0) < 0 || !WIFEXITED(status) || WEXITSTATUS(status)) {
      fprintf(stderr, "trk_perf: worker %d did not finish cleanly\n", p);
      failed = 1;
    }
  }
  return failed ? -1 : 0;
}

/* =============================================================================
 * Figures
 * ============================================================================= */
static int cmp_double(const void *a, const void *b)
{
  double x = *(const double *)a, y = *(const double *)b;
  return x < y ? -1 : x > y;
}

static const char *verdict(int pass)
{
  return pass ? "PASS" : "FAIL";
}

static void print_trial(const run_def *rd, const trial_result *t)
{
  const scenario *sc = &t->sc;

  printf("trial %3d  seed %llu  PRN %2d  %4.1f dB-Hz  Doppler %7.1f Hz  rate %6.2f Hz/s  "
         "errors %7.1f Hz %6.3f chip  TRACK %s",
         t->trial, (unsigned long long)t->seed, sc->prn, sc->cn0, sc->doppler, sc->rate,
         sc->dopp_err, sc->code_err, t->track_ms[0] < 0.0 ? "never" : "");
  if (t->track_ms[0] >= 0.0)
    printf("%.1f ms %+.1f Hz", t->track_ms[0], t->track_freq_err[0]);
  if (rd->kind == RUN_FXP)
    printf(" (double %.1f ms)", t->track_ms[1]);
  if (rd->kind == RUN_STEADY || rd->kind == RUN_FXP || rd->kind == RUN_DYN)
    printf("  code %.4f chip  carrier %.2f deg", t->code_rms[0], t->carr_rms[0]);
  if (rd->kind == RUN_FXP)
    printf("  double %.4f chip %.2f deg", t->code_rms[1], t->carr_rms[1]);
  if (rd->kind == RUN_LOST) {
    if (t->lost_delay_ms >= 0.0)
      printf("  LOST %.1f ms after the stop, reason %d", t->lost_delay_ms, t->lost_reason);
    else
      printf("  not LOST after the stop");
  }
  if (t->left_track[0])
    printf("  left TRACK %d times", t->left_track[0]);
  if (t->lost_present[0])
    printf("  LOST with the signal present");
  printf("\n");
}

typedef struct {
  double code_sq, carr_sq;
  long   points;
} pool;

static void pool_add(pool *p, const trial_result *t, int idx)
{
  p->code_sq += t->code_sq[idx];
  p->carr_sq += t->carr_sq[idx];
  p->points += t->points[idx];
}

static double pool_code(const pool *p)
{
  return p->points ? sqrt(p->code_sq / p->points) : NAN;
}

static double pool_carr(const pool *p)
{
  return p->points ? 360.0 * sqrt(p->carr_sq / p->points) : NAN;
}

/* Returns 0 on PASS, 1 on FAIL. Every figure needs every trial. */
static int judge(const run_def *rd, const trial_result *res, int trials)
{
  int    k, pass = 1, locked = 0, in_time = 0, left = 0, lost_present = 0, missing = 0;
  int    false_lock = 0;
  double times[1000];
  int    n_times = 0;

  for (k = 0; k < trials; k++) {
    if (!res[k].complete) {
      printf("trial %d: no result\n", k);
      missing++;
      continue;
    }
    print_trial(rd, &res[k]);
    if (res[k].track_ms[0] >= 0.0) {
      locked++;
      if (n_times < 1000)
        times[n_times++] = res[k].track_ms[0];
      if (res[k].track_ms[0] <= PULLIN_MS && fabs(res[k].track_freq_err[0]) <= FALSE_LOCK_HZ)
        in_time++;
      false_lock += fabs(res[k].track_freq_err[0]) > FALSE_LOCK_HZ;
    }
    left += res[k].left_track[0] != 0;
    lost_present += res[k].lost_present[0] || res[k].lost_present[1];
  }
  if (missing) {
    printf("%s: %d of %d trials did not complete  FAIL\n", rd->name, missing, trials);
    return 1;
  }
  qsort(times, (size_t)n_times, sizeof(double), cmp_double);

  switch (rd->kind) {
  case RUN_PULLIN: {
    int ok = in_time >= (int)ceil(PULLIN_SHARE * trials - 1e-9);
    printf("pull-in: TRACK within %.0f ms, carrier within %.0f Hz, in %d of %d trials (%.1f%%), "
           "target at least %.0f%%  %s\n",
           PULLIN_MS, FALSE_LOCK_HZ, in_time, trials, 100.0 * in_time / trials, 100.0 * PULLIN_SHARE,
           verdict(ok));
    if (n_times)
      printf("pull-in: time to TRACK median %.1f ms, worst %.1f ms, %d trials never in TRACK, "
             "%d in TRACK more than %.0f Hz from the truth\n",
             times[n_times / 2], times[n_times - 1], trials - locked, false_lock, FALSE_LOCK_HZ);
    pass = ok;
    break;
  }
  case RUN_STEADY:
  case RUN_DYN: {
    pool   all = {0, 0, 0}, zero = {0, 0, 0};
    double worst_code = 0.0, worst_carr = 0.0;
    int    unlocked = trials - locked;
    for (k = 0; k < trials; k++) {
      pool_add(&all, &res[k], 0);
      if (res[k].sc.zero_doppler)
        pool_add(&zero, &res[k], 0);
      worst_code = fmax(worst_code, res[k].code_rms[0]);
      worst_carr = fmax(worst_carr, res[k].carr_rms[0]);
    }
    if (unlocked)
      printf("%s: %d trials never reached TRACK, so their window is missing  FAIL\n", rd->name,
             unlocked);
    if (rd->kind == RUN_STEADY) {
      int ok_code = pool_code(&all) <= STEADY_CODE_CHIP && pool_code(&zero) <= STEADY_CODE_CHIP;
      int ok_carr = pool_carr(&all) <= STEADY_CARR_DEG && pool_carr(&zero) <= STEADY_CARR_DEG;
      printf("steady state: RMS code error %.4f chip over %d trials, %.4f chip over the %s, "
             "worst trial %.4f, target at most %.2f chip  %s\n",
             pool_code(&all), trials, pool_code(&zero), "zero-Doppler trials", worst_code,
             STEADY_CODE_CHIP, verdict(ok_code && !unlocked));
      printf("steady state: RMS carrier phase error %.2f deg over %d trials, %.2f deg over the "
             "%s, worst trial %.2f, target at most %.0f deg  %s\n",
             pool_carr(&all), trials, pool_carr(&zero), "zero-Doppler trials", worst_carr,
             STEADY_CARR_DEG, verdict(ok_carr && !unlocked));
      printf("steady state: %ld snapshots in %.0f ms windows after TRACK\n", all.points,
             STEADY_WINDOW_MS);
      printf("loss of signal: LOST with the 35 dB-Hz signal present in %d of %d trials, "
             "target none  %s\n",
             lost_present, trials, verdict(!lost_present));
      pass = ok_code && ok_carr && !unlocked && !lost_present;
    } else {
      printf("dynamics: TRACK held for %.0f ms at 1 g in %d of %d trials (left in %d, never "
             "reached in %d), target every trial  %s\n",
             DYN_HOLD_MS, trials - left - unlocked - lost_present, trials, left, unlocked,
             verdict(!left && !unlocked && !lost_present));
      printf("dynamics: RMS code error %.4f chip, RMS carrier phase error %.2f deg\n",
             pool_code(&all), pool_carr(&all));
      pass = !left && !unlocked && !lost_present;
    }
    break;
  }
  case RUN_FXP: {
    pool exact = {0, 0, 0}, dbl = {0, 0, 0};
    int  both  = 0, enough, ok_code, ok_carr;
    for (k = 0; k < trials; k++) {
      if (!res[k].points[0] || res[k].points[0] != res[k].points[1])
        continue;
      pool_add(&exact, &res[k], 0);
      pool_add(&dbl, &res[k], 1);
      both++;
    }
    enough  = 3 * both >= 2 * trials;
    ok_code = enough && pool_code(&exact) <= FXP_MARGIN * pool_code(&dbl);
    ok_carr = enough && pool_carr(&exact) <= FXP_MARGIN * pool_carr(&dbl);
    printf("fixed-point loss: %d of %d trials with both models in TRACK, at least two thirds "
           "needed  %s\n",
           both, trials, verdict(enough));
    printf("fixed-point loss: RMS code error %.4f chip bit-exact, %.4f chip double, ratio %.3f, "
           "target at most %.2f  %s\n",
           pool_code(&exact), pool_code(&dbl), pool_code(&exact) / pool_code(&dbl), FXP_MARGIN,
           verdict(ok_code));
    printf("fixed-point loss: RMS carrier phase error %.2f deg bit-exact, %.2f deg double, "
           "ratio %.3f, target at most %.2f  %s\n",
           pool_carr(&exact), pool_carr(&dbl), pool_carr(&exact) / pool_carr(&dbl), FXP_MARGIN,
           verdict(ok_carr));
    printf("fixed-point loss: %ld snapshots per model over those trials\n", exact.points);
    pass = ok_code && ok_carr;
    break;
  }
  default: {
    int    late = 0, never = 0, weak = 1, unlocked = trials - locked;
    double worst = 0.0;
    for (k = 0; k < trials; k++) {
      if (res[k].track_ms[0] < 0.0)
        continue;
      if (res[k].lost_delay_ms < 0.0) {
        never++;
        continue;
      }
      worst = fmax(worst, res[k].lost_delay_ms);
      late += res[k].lost_delay_ms > LOST_BOUND_MS + BLOCK_MS;
      weak &= res[k].lost_reason == TRK_RS_WEAK;
    }
    printf("loss of signal: LOST (WEAK) within %.0f ms of the stop in %d of %d trials, worst "
           "%.1f ms, %d never LOST, %d never in TRACK, target every trial  %s\n",
           LOST_BOUND_MS, locked - late - never, trials, worst, never, unlocked,
           verdict(!late && !never && !unlocked && weak && !lost_present));
    printf("loss of signal: LOST before the stop in %d trials, target none  %s\n", lost_present,
           verdict(!lost_present));
    pass = !late && !never && !unlocked && weak && !lost_present;
    break;
  }
  }
  return pass ? 0 : 1;
}

/* =============================================================================
 * Main
 * ============================================================================= */
static void usage(void)
{
  fprintf(stderr, "usage: trk_perf pullin|steady|fxp|dyn|lost [-n trials] [-s seed] [-j procs]\n");
  exit(2);
}

int main(int argc, char **argv)
{
  const run_def *rd = NULL;
  trial_result  *res;
  int            trials, procs = PROCS_MAX, i, verdict_code;
  uint64_t       seed;
  time_t         t0 = time(NULL);

  if (argc < 2)
    usage();
  for (i = 0; i < (int)(sizeof(runs) / sizeof(runs[0])); i++)
    if (!strcmp(argv[1], runs[i].name))
      rd = &runs[i];
  if (!rd)
    usage();
  trials = rd->trials;
  seed   = rd->seed;
  for (i = 2; i + 1 < argc; i += 2) {
    if (!strcmp(argv[i], "-n"))
      trials = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-s"))
      seed = strtoull(argv[i + 1], NULL, 10);
    else if (!strcmp(argv[i], "-j"))
      procs = atoi(argv[i + 1]);
    else
      usage();
  }
  if (i != argc || trials < 1 || trials > 1000 || procs < 1 || procs > PROCS_MAX)
    usage();
  if (procs > trials)
    procs = trials;

  printf("trk_perf %s: %d trials, seeds %llu to %llu, %d processes\n", rd->name, trials,
         (unsigned long long)seed, (unsigned long long)(seed + (uint64_t)trials - 1), procs);
  fflush(stdout);

  res = (trial_result *)calloc((size_t)trials, sizeof(*res));
  if (!res)
    return 2;
  if (run_parallel(rd, trials, seed, procs, res)) {
    judge(rd, res, trials);
    printf("%s: a worker failed, the run is incomplete  FAIL\n", rd->name);
    free(res);
    return 2;
  }
  verdict_code = judge(rd, res, trials);
  printf("%s: wall time %ld s\n", rd->name, (long)(time(NULL) - t0));
  free(res);
  return verdict_code;
}
