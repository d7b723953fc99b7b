/* =============================================================================
 * test_trk_model.c : tracking model self-checks and NumPy dump
 * ============================================================================= */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "ga_trk_model.h"

#define TWO_PI 6.283185307179586476925286766559
#define TWO_32 4294967296.0
#define IF_HZ  4.092e6

/* noiseless-run bounds on the prompt sums, relative to the prompt magnitude */
#define TABLE_GAIN 0.9742
#define DIRECT_REL 0.015
#define DOUBLE_REL 0.04
#define SUM_ABS    700.0
#define TRACE_MAX  4000

static int failures;
static int checks;

#define CHECK(cond, ...)                                                                          \
  do {                                                                                            \
    checks++;                                                                                     \
    if (!(cond)) {                                                                                \
      failures++;                                                                                 \
      printf("FAIL %s:%d: ", __FILE__, __LINE__);                                                 \
      printf(__VA_ARGS__);                                                                        \
      printf("\n");                                                                               \
    }                                                                                             \
  } while (0)

static uint64_t rng_state = 0x243f6a8885a308d3ull;

static uint32_t rnd32(void)
{
  uint64_t x = rng_state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  rng_state = x;
  return (uint32_t)((x * 0x2545f4914f6cdd1dull) >> 32);
}

/* =============================================================================
 * Bank set-up helpers
 * ============================================================================= */
typedef struct {
  uint32_t k1, s1, k2, s2, k3, s3, f1, sf1, f2, sf2, d1, sd1, d2, sd2;
  uint32_t spacing, fll_2q, lock_shift, cos_thr, lock_n, lost_n, pwr_thr;
} coef_values;

static const coef_values pull_1ms  = {50405, 2, 38741, 7,  0,     0,  41984, 2, 0,   0, 56005,
                                      4,     47828, 11, 16, 1,  3,  154, 20, 100, 11};
static const coef_values track_1ms = {48165, 2, 54029, 9,  60105, 15, 0,  0,  0,   0, 33603,
                                      4,     45915, 13, 8, 0,   3,  154, 50, 200, 11};
static const coef_values frozen    = {0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                                      0, 0, 0, 8, 0, 3, 154, 255, 0, 0};

static int wr(trk_model *m, uint32_t addr, uint32_t data)
{
  return trk_mdl_write(m, addr, data, -1);
}

static void coef_write(trk_model *m, int set, const coef_values *c)
{
  uint32_t base = 0x100 + 32u * (uint32_t)set;

  wr(m, base + 0, c->k1 | c->k2 << 16);
  wr(m, base + 4, c->k3 | c->f1 << 16);
  wr(m, base + 8, c->f2 | c->d1 << 16);
  wr(m, base + 12, c->d2 | c->spacing << 16 | c->fll_2q << 24 | c->lock_shift << 28);
  wr(m, base + 16,
     c->s1 | c->s2 << 5 | c->s3 << 10 | c->sf1 << 15 | c->sf2 << 20 | c->sd1 << 25);
  wr(m, base + 20, c->sd2 | c->cos_thr << 8 | c->lock_n << 16 | c->lost_n << 24);
  wr(m, base + 24, c->pwr_thr);
}

static uint32_t param_word(int g2, int len, int bp, int pull, int track)
{
  return (uint32_t)g2 | (uint32_t)len << 12 | (uint32_t)bp << 16 | (uint32_t)pull << 24 |
         (uint32_t)track << 28;
}

static int start_cmd(trk_model *m, int chan, uint64_t sample, uint32_t carr, uint32_t code,
                     uint32_t frac, uint32_t param)
{
  wr(m, 0x080, (uint32_t)sample);
  wr(m, 0x084, (uint32_t)(sample >> 32));
  wr(m, 0x088, carr);
  wr(m, 0x08C, code);
  wr(m, 0x090, frac);
  wr(m, 0x094, param);
  return wr(m, 0x098, 1u | (uint32_t)chan << 8);
}

static int other_cmd(trk_model *m, int op, int chan, uint64_t sample, uint32_t param)
{
  wr(m, 0x080, (uint32_t)sample);
  wr(m, 0x084, (uint32_t)(sample >> 32));
  wr(m, 0x094, param);
  return wr(m, 0x098, (uint32_t)op | (uint32_t)chan << 8);
}

static uint32_t if_word(void)
{
  return (uint32_t)llround(IF_HZ / TRK_FS_HZ * TWO_32);
}

/* =============================================================================
 * Gold codes
 * ============================================================================= */
static void test_gold(void)
{
  static const int first10[10] = {01440, 01620, 01710, 01744, 01133,
                                  01455, 01131, 01454, 01626, 01504};
  int8_t v[32][TRK_CODE_LEN];
  int    prn, a, b, shift, i, bad = 0;

  for (prn = 1; prn <= 32; prn++) {
    uint8_t bits[TRK_CODE_LEN];
    int     ones = 0, head = 0;
    trk_gold_chips(trk_g2_for_prn(prn), bits);
    for (i = 0; i < TRK_CODE_LEN; i++) {
      ones += bits[i];
      v[prn - 1][i] = bits[i] ? -1 : 1;
    }
    for (i = 0; i < 10; i++)
      head = head << 1 | bits[i];
    CHECK(ones == 512, "PRN %d has %d ones", prn, ones);
    if (prn <= 10)
      CHECK(head == first10[prn - 1], "PRN %d first chips %o", prn, head);
  }

  for (a = 0; a < 32; a++)
    for (b = a; b < 32; b++) {
      if (b != a && b != a + 1 && b != (a * 7 + 3) % 32)
        continue;
      for (shift = 0; shift < TRK_CODE_LEN; shift++) {
        int sum = 0;
        if (a == b && shift == 0)
          continue;
        for (i = 0; i < TRK_CODE_LEN; i++)
          sum += v[a][i] * v[b][(i + shift) % TRK_CODE_LEN];
        if (sum != -1 && sum != -65 && sum != 63)
          bad++;
      }
    }
  CHECK(bad == 0, "%d correlation values outside {-1, -65, 63}", bad);
  printf("gold codes: 32 PRNs balanced, correlations checked\n");
}

/* =============================================================================
 * CORDIC, divider, LFSR
 * ============================================================================= */
/* The rounded angle table, the residual after the 15th iteration and the
   final rounding bound the error of the specified CORDIC; the shift
   truncation of x and y adds a term that shrinks with the radius. */
static void test_cordic(void)
{
  double radii[] = {4096.0, 20000.0, 300000.0, 8388607.0};
  double table_err = 0.0, worst_full = 0.0;
  int    r, n, i, bad = 0;

  for (i = 0; i < 15; i++) {
    static const int angle[15] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                                  652,    326,   163,   81,    41,    20,   10};
    table_err += fabs(angle[i] - 1048576.0 * atan(ldexp(1.0, -i)) / TWO_PI) / 16.0;
  }
  table_err += 65536.0 * atan(ldexp(1.0, -14)) / TWO_PI + 0.5;

  for (r = 0; r < 4; r++) {
    /* shift truncation: at most 2 LSB of x or y lost per iteration */
    double bound = table_err + 30.0 / radii[r] * 65536.0 / TWO_PI, worst = 0.0;
    for (n = 0; n < 65536; n += 3) {
      double  ang = (n + 0.37) / 65536.0 * TWO_PI;
      int32_t ip  = (int32_t)lround(radii[r] * cos(ang));
      int32_t qp  = (int32_t)lround(radii[r] * sin(ang));
      double  ref = atan2((double)qp, (double)ip) / TWO_PI * 65536.0;
      double  err = trk_cordic(ip, qp) - ref;
      err -= 65536.0 * floor((err + 32768.0) / 65536.0);
      worst = fabs(err) > worst ? fabs(err) : worst;
    }
    CHECK(worst <= bound, "CORDIC error %.2f LSB at radius %.0f above %.2f", worst, radii[r],
          bound);
    bad += worst > bound;
    if (r == 3)
      worst_full = worst;
  }

  CHECK(abs(trk_cordic(8388607, 8388607) - 8192) <= 2, "CORDIC at 45 deg gives %d",
        trk_cordic(8388607, 8388607));
  CHECK(trk_cordic(0, 0) == 0 || abs(trk_cordic(0, 0)) < 65536, "CORDIC at zero");
  CHECK(trk_fold(16384) == -16384 && trk_fold(-16385) == 16383 && trk_fold(100) == 100,
        "fold");
  printf("cordic: worst %.2f LSB at full scale, bound %.2f LSB; %s 2 LSB\n", worst_full,
         table_err, worst_full <= 2.0 ? "within" : "NOT within");
  (void)bad;
}

/* The 2 LSB figure asked of the CORDIC at full scale */
static int cordic_2lsb(void)
{
  long over = 0, total = 0;
  int  n;

  for (n = 0; n < 65536; n++) {
    double  ang = (n + 0.37) / 65536.0 * TWO_PI;
    int32_t ip  = (int32_t)lround(8388607.0 * cos(ang));
    int32_t qp  = (int32_t)lround(8388607.0 * sin(ang));
    double  err = trk_cordic(ip, qp) - atan2((double)qp, (double)ip) / TWO_PI * 65536.0;
    err -= 65536.0 * floor((err + 32768.0) / 65536.0);
    over += fabs(err) > 2.0;
    total++;
  }
  if (over) {
    printf("FAIL trk_cordic_2lsb: %ld of %ld angles at full scale more than 2 LSB from atan2\n",
           over, total);
    return 1;
  }
  printf("PASS trk_cordic_2lsb: %ld angles within 2 LSB\n", total);
  return 0;
}

static int disc_ref(int32_t me, int32_t ml)
{
  int64_t n = (int64_t)me - ml, s = (int64_t)me + ml, q;

  if (s == 0)
    return 0;
  q = ((n < 0 ? -n : n) << 15) / s;
  if (q > 32767)
    q = 32767;
  return n < 0 ? -(int)q : (int)q;
}

static void test_divider(void)
{
  int bad = 0, i, a, b;

  for (a = 0; a < 200; a++)
    for (b = 0; b < 200; b++)
      bad += trk_dll_disc(a, b) != disc_ref(a, b);
  for (i = 0; i < 2000000; i++) {
    int32_t me = (int32_t)(rnd32() % 8000000u), ml = (int32_t)(rnd32() % 8000000u);
    if (i & 1)
      ml = me + (int32_t)(rnd32() % 64u) - 32;
    if (ml < 0)
      ml = 0;
    bad += trk_dll_disc(me, ml) != disc_ref(me, ml);
  }
  CHECK(bad == 0, "divider differs from integer division in %d cases", bad);
  CHECK(trk_dll_disc(5, 0) == 32767 && trk_dll_disc(0, 5) == -32767, "divider clamp");
  printf("divider: exact over 2,040,000 pairs\n");
}

static void test_lfsr(void)
{
  uint32_t s = TRK_LFSR_SEED;
  long     hist[8] = {0};
  int      i, j, lo = 1 << 30, hi = -(1 << 30);

  for (i = 0; i < 48 * 4000; i++) {
    int d;
    for (j = 0; j < 12; j++)
      s = trk_lfsr_step(s);
    d = (int)(s & 0xfffu) - 2048;
    lo = d < lo ? d : lo;
    hi = d > hi ? d : hi;
    hist[(d + 2048) >> 9]++;
  }
  CHECK(lo >= -2048 && hi <= 2047, "dither range %d to %d", lo, hi);
  for (i = 0; i < 8; i++)
    CHECK(labs(hist[i] - 48 * 4000 / 8) < 48 * 4000 / 40, "dither bin %d holds %ld", i, hist[i]);
}

/* =============================================================================
 * Code NCO, lane positions and epochs
 * ============================================================================= */
typedef struct {
  long pos, epoch, chip, count;
  long late, carried, found;
} nco_tally;

/* sample index of the first sample whose exact code phase reaches crossing j */
static uint64_t crossing_sample(uint64_t start, uint32_t code_word, uint64_t j)
{
  uint64_t target = j * ((uint64_t)TRK_CODE_LEN << 32);

  return target <= start ? 0 : (target - start + code_word - 1) / code_word;
}

/* Every lane position and every epoch is checked against the exact phase of
   its sample, start + n x code_word. Truncation may only delay an epoch, and
   by one sample at most, because the lag is far below one code step. */
static void code_run(uint32_t code_word, uint32_t chip, uint32_t frac, long cycles, nco_tally *t)
{
  uint64_t start  = ((uint64_t)chip << 32) | frac;
  uint64_t next   = crossing_sample(start, code_word, 1);
  uint64_t epochs = 0, end;
  long     cyc;

  for (cyc = 0; cyc < cycles; cyc++) {
    uint64_t first = 16ull * (uint64_t)cyc;
    uint32_t pos[TRK_LANES];
    int      k, lane;

    trk_lane_pos(frac, code_word, pos);
    for (k = 0; k < TRK_LANES; k++) {
      uint64_t exact = (uint64_t)frac + (uint64_t)k * code_word;
      uint64_t held  = (uint64_t)pos[k] << 16;
      if (pos[k] != (frac >> 16) + (uint32_t)k * (code_word >> 16))
        t->pos++;
      if (held > exact || exact - held >= 16ull << 16)
        t->pos++;
    }

    if (chip >= TRK_CODE_LEN && next != first && next + 1 != first)
      t->chip++;
    lane = trk_code_cycle(&chip, &frac, code_word);
    if (chip > 1024)
      t->chip++;

    /* epoch at the exact sample or the one after */
    if (lane >= 0) {
      uint64_t at = first + (uint64_t)lane;
      if (at < next || at > next + 1)
        t->epoch++;
      if (at == next + 1) {
        t->late++;
        if (lane == 0)
          t->carried++;
      }
      t->found++;
      epochs++;
      next = crossing_sample(start, code_word, epochs + 1);
    } else if (next < first + TRK_LANES - 1) {
      t->epoch++;
    }
  }

  /* one epoch per 1023 chips, with a crossing at the last sample pending */
  if ((((uint64_t)chip << 32) | frac) + epochs * ((uint64_t)TRK_CODE_LEN << 32) !=
      start + 16ull * (uint64_t)cycles * code_word)
    t->count++;
  end = 16ull * (uint64_t)cycles;
  if (chip >= TRK_CODE_LEN && (next + 1 < end || next > end))
    t->count++;
  if (chip < TRK_CODE_LEN && next < end)
    t->count++;
}

static void test_code_nco(void)
{
  nco_tally t = {0}, grid = {0}, edge = {0};
  uint32_t  cw;
  int       r;

  /* random words, half of them with a large truncated part */
  for (r = 0; r < 40; r++) {
    cw = TRK_CODE_MIN + rnd32() % (TRK_CODE_MAX - TRK_CODE_MIN + 1);
    if (r & 1)
      cw |= 0xfff0u;
    code_run(cw, rnd32() % TRK_CODE_LEN, rnd32(), 200000, &t);
  }

  /* word and fraction on the 2^-16 grid, so no lane position is truncated */
  code_run(0x10000000u, 17, 0x12340000u, 100000, &grid);
  code_run(0x0f020000u, 1000, 0u, 100000, &grid);

  /* exact crossing at 1023.0 on lane 15, which the truncated P_15 misses */
  cw = 0x0fffffffu;
  code_run(cw, 1022, 0u - 15u * cw, 1, &edge);
  code_run(cw, 1022, 0u - 15u * cw, 2, &edge);
  code_run(cw, 1022, 0u - 15u * cw, 100000, &edge);

  CHECK(t.pos == 0 && grid.pos == 0 && edge.pos == 0,
        "%ld lane positions off F + k x W, ahead of the exact phase or 16 x 2^-16 chip behind",
        t.pos + grid.pos + edge.pos);
  CHECK(t.epoch == 0 && grid.epoch == 0 && edge.epoch == 0,
        "%ld epochs early, more than one sample late or missed", t.epoch + grid.epoch + edge.epoch);
  CHECK(t.chip == 0 && grid.chip == 0 && edge.chip == 0,
        "%ld cycles with code_chip past 1022 away from a crossing, or past 1024",
        t.chip + grid.chip + edge.chip);
  CHECK(t.count == 0 && grid.count == 0 && edge.count == 0,
        "%ld runs with an epoch count off the chips travelled", t.count + grid.count + edge.count);
  CHECK(grid.late == 0 && grid.found > 100, "untruncated runs: %ld of %ld epochs late",
        grid.late, grid.found);
  CHECK(edge.carried >= 2 && edge.found >= 2, "lane 15 crossing carried %ld times in %ld epochs",
        edge.carried, edge.found);
  CHECK(t.late > 0 && t.late < t.found / 20, "random runs: %ld of %ld epochs one sample late",
        t.late, t.found);
  printf("code NCO: %ld epochs, %ld one sample late, %ld of them carried to lane 0\n",
         t.found + grid.found + edge.found, t.late + grid.late + edge.late,
         t.carried + grid.carried + edge.carried);
}

/* =============================================================================
 * NCO stepping through the bank, against a direct computation
 * ============================================================================= */
static void test_nco_bank(void)
{
  trk_model *m = trk_mdl_new(1);
  uint32_t   carr[3] = {0x40000000u + 0x12345u, 0x3fedcba9u, 0xc0000007u};
  uint32_t   code[3] = {0x10000000u + 0x2345u, 0x0f000000u, 0x11000000u};
  uint32_t   frac[3] = {0x00001234u, 0x0effffffu, 0u};
  uint64_t   s[3]    = {3000, 2048 + 7, 9000};
  uint64_t   n, tic = 12345, period = 16368 * 7 + 5;
  int        c, sets = 0, bad = 0, back = 0;
  double     last[3] = {-1, -1, -1};

  coef_write(m, 0, &frozen);
  wr(m, 0x00C, if_word());
  wr(m, 0x004, 1);
  for (c = 0; c < 3; c++)
    CHECK(start_cmd(m, c * 20, s[c], carr[c], code[c], frac[c], param_word(0x3ff, 0, 0, 0, 0)) ==
              0,
          "START refused");
  wr(m, 0x018, (uint32_t)period);
  wr(m, 0x010, (uint32_t)tic);
  wr(m, 0x014, 0);

  for (n = 0; n < 16368 * 300; n++) {
    uint32_t seq;
    uint64_t written;

    trk_mdl_sample(m, (int)(rnd32() & 3), (int)(rnd32() & 3), n);
    while (trk_mdl_set_pop(m, &seq, &written)) {
      sets++;
      for (c = 0; c < 3; c++) {
        uint64_t dn = tic - s[c];
        uint64_t cd = (uint64_t)frac[c] + dn * code[c];
        uint64_t cc = dn * (uint64_t)(int64_t)(int32_t)carr[c];
        uint32_t ep = (uint32_t)((cd >> 32) / TRK_CODE_LEN);
        uint32_t ch = (uint32_t)((cd >> 32) % TRK_CODE_LEN);
        double   tot;
        if (!((written >> (c * 20)) & 1u)) {
          bad++;
          continue;
        }
        bad += trk_mdl_set_word(m, c * 20, 0) != ep;
        bad += (trk_mdl_set_word(m, c * 20, 1) & 0x3ffu) != ch;
        bad += ((trk_mdl_set_word(m, c * 20, 1) >> 16) & 7u) != TRK_ST_PULL_IN;
        bad += trk_mdl_set_word(m, c * 20, 2) != (uint32_t)cd;
        bad += trk_mdl_set_word(m, c * 20, 3) != code[c];
        bad += trk_mdl_set_word(m, c * 20, 4) != (uint32_t)cc;
        bad += trk_mdl_set_word(m, c * 20, 5) != (uint32_t)(cc >> 32);
        bad += trk_mdl_set_word(m, c * 20, 6) != carr[c];
        tot = (double)trk_mdl_set_word(m, c * 20, 0) * 1023.0 +
              (trk_mdl_set_word(m, c * 20, 1) & 0x3ffu) + trk_mdl_set_word(m, c * 20, 2) / TWO_32;
        back += tot <= last[c];
        last[c] = tot;
      }
      CHECK((seq & 1u) == 0, "SEQ %u odd after a set", seq);
      tic += period;
    }
  }
  CHECK(sets >= 40, "only %d measurement sets", sets);
  CHECK(bad == 0, "%d snapshot words differ from the direct NCO computation", bad);
  CHECK(back == 0, "%d snapshots with a total code phase that did not increase", back);
  printf("bank NCO: %d sets of 3 channels equal to the direct 64-bit computation\n", sets);
  trk_mdl_free(m);
}

/* =============================================================================
 * Commands, time windows and reports
 * ============================================================================= */
static int report_state(uint64_t r)
{
  return (int)((r >> 53) & 7u);
}

static void feed(trk_model *m, uint64_t *count, long n)
{
  while (n-- > 0) {
    trk_mdl_sample(m, (int)(rnd32() & 3), (int)(rnd32() & 3), *count);
    (*count)++;
  }
}

static void test_commands(void)
{
  trk_model *m = trk_mdl_new(1);
  uint64_t   count = 1000, r;
  uint32_t   p = param_word(0x3ff, 0, 0, 0, 1);

  coef_write(m, 0, &pull_1ms);
  coef_write(m, 1, &track_1ms);
  wr(m, 0x00C, if_word());

  /* refused at the write */
  CHECK(start_cmd(m, 0, 5000, if_word(), 0x10000000u, 0, p) == 1, "START while disabled taken");
  CHECK(trk_mdl_cmd_err(m) == 1u, "CMD_ERR %x after a disabled START", trk_mdl_cmd_err(m));
  wr(m, 0x028, 0xf);
  wr(m, 0x004, 1);
  CHECK(start_cmd(m, 48, 5000, if_word(), 0x10000000u, 0, p) == 1, "channel 48 taken");
  CHECK(start_cmd(m, 1, 5000, if_word(), 0x11000001u, 0, p) == 1, "code word above range taken");
  CHECK(start_cmd(m, 1, 5000, if_word(), 0x10000000u, 0x10000000u, p) == 1,
        "fraction at the code word taken");
  CHECK(start_cmd(m, 1, 5000, if_word(), 0x10000000u, 0, param_word(0x3ff, 6, 0, 0, 0)) == 1,
        "length code 6 taken");
  CHECK(wr(m, 0x10C, 1u << 16) == 1 && wr(m, 0x10C, 17u << 16) == 1 && wr(m, 0x10C, 2u << 16) == 0,
        "SPACING range");
  coef_write(m, 0, &pull_1ms);
  CHECK(wr(m, 0x018, 2047) == 1 && wr(m, 0x018, 2048) == 0 && wr(m, 0x018, 0) == 0,
        "TIC_PERIOD range");
  CHECK(wr(m, 0x049, 0) == 1 && wr(m, 0x04C, 0) == 1 && wr(m, 0x180, 0) == 1 &&
            wr(m, 0x2C0, 0) == 1 && wr(m, 0x1600, 0) == 1 && wr(m, 0x15FC, 0) == 0,
        "address map");
  CHECK((trk_mdl_cmd_err(m) & 0x3f0fu) == (1u | 1u << 8), "CMD_ERR %x", trk_mdl_cmd_err(m));
  wr(m, 0x028, 0xf);

  /* START, OUTSTANDING, STATE */
  CHECK(start_cmd(m, 1, 5000, if_word(), 0x10000000u, 0, p) == 0, "START refused");
  CHECK(trk_mdl_status(m, 1) == (TRK_ST_WAIT | 1u << 8), "status %x", trk_mdl_status(m, 1));
  CHECK(start_cmd(m, 1, 5000, if_word(), 0x10000000u, 0, p) == 0 &&
            (trk_mdl_cmd_err(m) & 0x3f0fu) == (2u | 1u << 8),
        "second START: CMD_ERR %x", trk_mdl_cmd_err(m));
  wr(m, 0x028, 0xf);
  CHECK(other_cmd(m, 3, 2, 5000, p) == 0 && (trk_mdl_cmd_err(m) & 0x3f0fu) == (4u | 2u << 8),
        "CONFIG of IDLE: CMD_ERR %x", trk_mdl_cmd_err(m));
  wr(m, 0x028, 0xf);

  /* a START whose sample lies in a processed block is late */
  feed(m, &count, 2048 * 3);
  CHECK(trk_mdl_status(m, 1) == TRK_ST_PULL_IN, "channel 1 status %x", trk_mdl_status(m, 1));
  CHECK(trk_mdl_report_pop(m, &r) && report_state(r) == TRK_ST_PULL_IN && ((r >> 51) & 3u) == 1u &&
            (r >> 58) == 1u,
        "START_DONE report %016llx", (unsigned long long)r);
  CHECK(start_cmd(m, 3, count - 100, if_word(), 0x10000000u, 0, p) == 0, "late START refused");
  feed(m, &count, 2048);
  CHECK(trk_mdl_status(m, 3) == (TRK_ST_IDLE | TRK_RS_LATE << 4), "late START status %x",
        trk_mdl_status(m, 3));
  CHECK((trk_mdl_cmd_err(m) & 0x3f0fu) == (8u | 3u << 8), "late START CMD_ERR %x",
        trk_mdl_cmd_err(m));
  CHECK(trk_mdl_report_pop(m, &r) && report_state(r) == TRK_ST_IDLE && ((r >> 56) & 3u) == 2u,
        "late START report %016llx", (unsigned long long)r);

  /* prompt reports every ms, then STOP at a sample */
  while (trk_mdl_report_pop(m, &r))
    ;
  feed(m, &count, 16368 * 3);
  {
    int prompts = 0;
    while (trk_mdl_report_pop(m, &r))
      prompts += ((r >> 52) & 1u) && (r >> 58) == 1u;
    CHECK(prompts >= 2 && prompts <= 4, "%d prompt reports in 3 ms", prompts);
  }
  CHECK(other_cmd(m, 2, 1, count + 5000, p) == 0, "STOP refused");
  CHECK(trk_mdl_status(m, 1) >> 8 == 1u, "STOP not outstanding");
  feed(m, &count, 8192);
  CHECK(trk_mdl_status(m, 1) == TRK_ST_IDLE, "status after STOP %x", trk_mdl_status(m, 1));

  /* STOP of an IDLE channel acts at once without a report */
  while (trk_mdl_report_pop(m, &r))
    ;
  CHECK(other_cmd(m, 2, 5, count, p) == 0 && !trk_mdl_report_pop(m, &r) &&
            trk_mdl_status(m, 5) == TRK_ST_IDLE,
        "STOP of IDLE");

  /* overrun: live channels LOST in channel order, bank halted */
  start_cmd(m, 7, count + 100000, if_word(), 0x10000000u, 0, p);
  start_cmd(m, 4, count + 100000, if_word(), 0x10000000u, 0, p);
  trk_mdl_overrun(m);
  feed(m, &count, 2048);
  CHECK(trk_mdl_report_pop(m, &r) && (r >> 58) == 4u && report_state(r) == TRK_ST_LOST &&
            ((r >> 56) & 3u) == 3u,
        "first overrun report %016llx", (unsigned long long)r);
  CHECK(trk_mdl_report_pop(m, &r) && (r >> 58) == 7u, "second overrun report");
  CHECK(start_cmd(m, 9, count + 100000, if_word(), 0x10000000u, 0, p) == 1, "START while halted");
  {
    int before = trk_mdl_blocks(m);
    feed(m, &count, 4096);
    CHECK(trk_mdl_blocks(m) == before, "samples taken while halted");
  }
  wr(m, 0x004, 0);
  CHECK(trk_mdl_status(m, 4) == TRK_ST_IDLE && trk_mdl_blocks(m) == 0, "disable clears");
  trk_mdl_free(m);
  printf("commands: refusals, late START, STOP, overrun and disable\n");
}

/* =============================================================================
 * Command entries that meet a channel their command no longer owns
 * ============================================================================= */
/* Set 3 keeps the START words, and its power test fails on every
   integration, so the third one makes the channel LOST (WEAK). The INT of
   that integration is held, a STOP or CONFIG too late for the next block
   is taken before it, and the next block's LATE is held behind it. The INT
   is then taken, a START is taken, and the LATE must find the channel in
   WAIT and be dropped. */
static void stale_late_round(trk_model *m, uint64_t *count, uint64_t block0, int op)
{
  const int chan = 24;
  uint32_t  p    = param_word(trk_g2_for_prn(7), 0, 0, 3, 3);
  uint64_t  s0, third, b, r;
  int       type, ch, states = 0;

  while (trk_mdl_report_pop(m, &r))
    ;
  s0    = *count + 6000;
  third = s0 + 3 * 16368;
  if ((third - block0) % 2048 < 200 || (third - block0) % 2048 > 1800)
    s0 += 1024, third += 1024;
  b = block0 + (third - block0) / 2048 * 2048;
  CHECK(start_cmd(m, chan, s0, if_word(), 0x10000000u, 0, p) == 0, "START refused");
  feed(m, count, (long)(b - *count));
  CHECK(trk_mdl_status(m, chan) == TRK_ST_PULL_IN, "op %d: status %x before the third INT", op,
        trk_mdl_status(m, chan));

  /* third INT held, the late command taken before it */
  trk_mdl_overrun_hold(m);
  feed(m, count, 2048);
  CHECK(trk_mdl_held_entry(m, 0, &type, &ch) && type == 0 && ch == chan &&
            !trk_mdl_held_entry(m, 1, &type, &ch),
        "op %d: held entries are not the INT alone", op);
  CHECK(other_cmd(m, op, chan, b + 100, param_word(0, 0, 0, 3, 3)) == 0, "late command refused");
  CHECK(trk_mdl_status(m, chan) == (TRK_ST_PULL_IN | 1u << 8), "op %d: status %x with the command",
        op, trk_mdl_status(m, chan));

  /* next block: the LATE of that command queued behind the INT */
  trk_mdl_overrun_hold(m);
  feed(m, count, 2048);
  CHECK(trk_mdl_held_entry(m, 1, &type, &ch) && type == 3 && ch == chan,
        "op %d: no LATE held behind the INT", op);

  /* INT, START, then the LATE */
  while (trk_mdl_report_pop(m, &r))
    ;
  CHECK(trk_mdl_hold_take(m, 1) == 1, "op %d: INT not taken", op);
  CHECK(trk_mdl_status(m, chan) == (TRK_ST_LOST | TRK_RS_WEAK << 4),
        "op %d: status %x after the INT", op, trk_mdl_status(m, chan));
  CHECK(trk_mdl_report_pop(m, &r) && ((r >> 52) & 1u) && ((r >> 51) & 1u) &&
            report_state(r) == TRK_ST_LOST && (r >> 58) == (uint64_t)chan,
        "op %d: no LOST prompt report", op);
  wr(m, 0x028, 0xf);
  CHECK(start_cmd(m, chan, *count + 6000, if_word(), 0x10000000u, 0, p) == 0,
        "second START refused");
  CHECK(trk_mdl_status(m, chan) == (TRK_ST_WAIT | 1u << 8), "op %d: status %x after the START", op,
        trk_mdl_status(m, chan));
  CHECK(trk_mdl_hold_cut(m, 64) == 1, "op %d: the LATE was not left held", op);
  CHECK(trk_mdl_status(m, chan) == (TRK_ST_WAIT | 1u << 8) && (trk_mdl_cmd_err(m) & 0xfu) == 0,
        "op %d: LATE acted on WAIT: status %x, CMD_ERR %x", op, trk_mdl_status(m, chan),
        trk_mdl_cmd_err(m));
  CHECK(!trk_mdl_report_pop(m, &r), "op %d: report %016llx from the dropped LATE", op,
        (unsigned long long)r);

  /* the START acts at its sample */
  feed(m, count, 6000 + 2 * 2048);
  while (trk_mdl_report_pop(m, &r))
    if (!((r >> 52) & 1u)) {
      states++;
      CHECK(report_state(r) == TRK_ST_PULL_IN, "op %d: state report %016llx", op,
            (unsigned long long)r);
    }
  CHECK(states == 1 && trk_mdl_status(m, chan) == TRK_ST_PULL_IN,
        "op %d: %d state reports, status %x after the START's sample", op, states,
        trk_mdl_status(m, chan));

  /* a LATE of the same kind still acts on a running channel */
  CHECK(other_cmd(m, op, chan, *count - 2048 - 10, param_word(0, 0, 0, 3, 3)) == 0,
        "late command refused");
  feed(m, count, 2048);
  CHECK(trk_mdl_status(m, chan) == (TRK_ST_LOST | TRK_RS_LATE << 4) &&
            (trk_mdl_cmd_err(m) & 0x3f0fu) == (8u | (uint32_t)chan << 8),
        "op %d: late command of a running channel: status %x, CMD_ERR %x", op,
        trk_mdl_status(m, chan), trk_mdl_cmd_err(m));
  other_cmd(m, TRK_OP_STOP, chan, *count, 0);
  wr(m, 0x028, 0xf);
}

static void test_stale_late(void)
{
  trk_model  *m = trk_mdl_new(1);
  coef_values weak = frozen;
  uint64_t    count = 5000, block0 = count;

  weak.lost_n  = 3;
  weak.pwr_thr = 65535;
  coef_write(m, 3, &weak);
  wr(m, 0x00C, if_word());
  wr(m, 0x004, 1);
  stale_late_round(m, &count, block0, TRK_OP_STOP);
  stale_late_round(m, &count, block0, TRK_OP_CONFIG);
  trk_mdl_free(m);
  printf("stale LATE: a LATE of a STOP or CONFIG behind the INT that made the channel LOST\n");
}

/* =============================================================================
 * A START written just after the block that holds its sample
 * ============================================================================= */
/* Channel 6 on set 3 goes LOST (WEAK) at its third integration, in the last
   word of block 26. A second START has its sample in block 27 and is
   written after that block's last sample, so it is in time or too late.
   Runs that write it one sample earlier, or at the same point unmarked,
   give the two outcomes, and the marked write must resolve to the one that
   is handed over, and to neither if one prompt report differs. Once two
   samples of block 28 have come before the write, only the late placement
   is tried. */
#define HELD_BLOCKS 45
#define HELD_BASE   7000u
#define HELD_S0     6183
#define HELD_SAVE   (21 * 2048)
#define HELD_START  (27 * 2048 + 1439)
#define HELD_AT     (28 * 2048 - 1)

static uint8_t held_smp[HELD_BLOCKS * 2048];

static void held_feed(trk_model *m, long from, long to)
{
  long i;
  for (i = from; i < to; i++)
    trk_mdl_sample(m, held_smp[i] >> 2, held_smp[i] & 3, HELD_BASE + (uint64_t)i);
}

/* The second START is written after sample index at. */
static trk_model *held_run(long at, int marked)
{
  trk_model  *m    = trk_mdl_new(1);
  coef_values weak = frozen;
  uint32_t    carr, code;
  uint64_t    r;
  int         chan;

  weak.lost_n  = 3;
  weak.pwr_thr = 65535;
  coef_write(m, 0, &pull_1ms);
  coef_write(m, 1, &track_1ms);
  coef_write(m, 3, &weak);
  wr(m, 0x00C, if_word());
  wr(m, 0x004, 1);
  start_cmd(m, 6, HELD_BASE + HELD_S0, if_word(), 0x10000000u, 0,
            param_word(trk_g2_for_prn(5), 0, 0, 3, 3));
  held_feed(m, 0, HELD_SAVE);
  while (trk_mdl_report_pop(m, &r))
    ;
  while (trk_mdl_words_pop(m, &chan, &carr, &code))
    ;

  if (marked) {
    trk_mdl_save(m);
    trk_mdl_mark_cmd(m);
  }
  wr(m, 0x080, HELD_BASE + HELD_START);
  wr(m, 0x084, 0);
  wr(m, 0x088, if_word() + (uint32_t)llround(2500.0 / TRK_FS_HZ * TWO_32));
  wr(m, 0x08C, 0x10000000u);
  wr(m, 0x090, 0);
  wr(m, 0x094, param_word(trk_g2_for_prn(5), 0, 0, 0, 1));
  held_feed(m, HELD_SAVE, at + 1);
  trk_mdl_write(m, 0x098, 1u | 6u << 8, (int64_t)HELD_BASE + at);
  held_feed(m, at + 1, HELD_BLOCKS * 2048);
  return m;
}

/* What ref made after its save point goes to m as the DUT's output. With
   flip set, the last prompt report of channel 6 gets a different IP. */
static int held_hand_over(trk_model *m, trk_model *ref, int flip)
{
  uint64_t r, rep[256];
  uint32_t carr, code;
  int      chan, c, n = 0, last = -1, prompts = 0;

  while (trk_mdl_words_pop(ref, &chan, &carr, &code))
    trk_mdl_seen_words(m, chan, carr, code);
  while (n < 256 && trk_mdl_report_pop(ref, &r)) {
    if (((r >> 52) & 1u) && (r >> 58) == 6u) {
      last = n;
      prompts++;
    }
    rep[n++] = r;
  }
  if (flip && last >= 0)
    rep[last] ^= 1u;
  for (c = 0; c < n; c++)
    trk_mdl_seen_report(m, rep[c]);
  for (c = 0; c < TRK_CHANNELS; c++)
    trk_mdl_seen_status(m, c, trk_mdl_status(ref, c));
  trk_mdl_seen_status(m, -1, trk_mdl_cmd_err(ref));
  trk_mdl_seen_set(m, trk_mdl_seq(ref), trk_mdl_written(ref));
  return prompts;
}

static void test_held_start(void)
{
  trk_model *ref, *m;
  int        tried, matched, prompts;
  long       i;

  for (i = 0; i < HELD_BLOCKS * 2048; i++)
    held_smp[i] = (uint8_t)(rnd32() & 15u);

  /* in time */
  ref = held_run(HELD_AT - 1, 0);
  CHECK(trk_mdl_status(ref, 6) == TRK_ST_PULL_IN, "START before the last sample: status %x",
        trk_mdl_status(ref, 6));
  m       = held_run(HELD_AT, 1);
  prompts = held_hand_over(m, ref, 0);
  trk_mdl_resolve(m, &tried, &matched);
  CHECK(prompts >= 3 && tried == 2 && matched == 1 && trk_mdl_status(m, 6) == TRK_ST_PULL_IN,
        "in time: %d prompt reports, %d of %d placements match, status %x: %s", prompts, matched,
        tried, trk_mdl_status(m, 6), trk_mdl_timing_note(m));
  trk_mdl_free(m);

  /* one prompt report of the in-time run changed */
  trk_mdl_free(ref);
  ref = held_run(HELD_AT - 1, 0);
  m   = held_run(HELD_AT, 1);
  held_hand_over(m, ref, 1);
  trk_mdl_resolve(m, &tried, &matched);
  CHECK(tried == 2 && matched == 0, "changed report: %d of %d placements match", matched, tried);
  trk_mdl_free(m);

  /* samples of block 28 before the write leave only the late placement */
  trk_mdl_free(ref);
  ref = held_run(HELD_AT - 1, 0);
  m   = held_run(HELD_AT + 2, 1);
  held_hand_over(m, ref, 0);
  trk_mdl_resolve(m, &tried, &matched);
  CHECK(tried == 1 && matched == 0, "write after block 28 began: %d of %d placements match",
        matched, tried);
  trk_mdl_free(m);
  trk_mdl_free(ref);

  /* too late */
  ref = held_run(HELD_AT, 0);
  CHECK(trk_mdl_status(ref, 6) == (TRK_ST_IDLE | TRK_RS_LATE << 4) &&
            (trk_mdl_cmd_err(ref) & 0x3f0fu) == (8u | 6u << 8),
        "START after the last sample: status %x, CMD_ERR %x", trk_mdl_status(ref, 6),
        trk_mdl_cmd_err(ref));
  m = held_run(HELD_AT, 1);
  held_hand_over(m, ref, 0);
  trk_mdl_resolve(m, &tried, &matched);
  CHECK(tried == 2 && matched == 1 && trk_mdl_status(m, 6) == (TRK_ST_IDLE | TRK_RS_LATE << 4),
        "too late: %d of %d placements match, status %x: %s", matched, tried,
        trk_mdl_status(m, 6), trk_mdl_timing_note(m));
  trk_mdl_free(m);
  trk_mdl_free(ref);
  printf("held START: a marked CMD write resolved to in time or too late\n");
}

/* =============================================================================
 * CONFIG at its sample, snapshot at the start sample, STOP
 * ============================================================================= */
typedef struct {
  int spacing[TRACE_MAX];
  int blocks;
} spacing_log;

static void spacing_cb(void *ctx, const trk_slot_info *info)
{
  spacing_log *t = (spacing_log *)ctx;
  if (t->blocks < TRACE_MAX)
    t->spacing[t->blocks++] = info->spacing;
}

static void test_config(void)
{
  trk_model  *m = trk_mdl_new(1);
  spacing_log sl;
  coef_values a = pull_1ms, b = track_1ms;
  uint64_t    count = 0, s_start = 5000 + 3, s_cfg, r, written;
  uint32_t    frac = 0x0abcdef0u, seq;
  int         chan, epoch, last = 0, cfg_epoch = -1, after = 0, bad = 0, i, seen_new = 0;
  double      sums[6];

  memset(&sl, 0, sizeof(sl));
  a.lost_n = 0;
  b.lost_n = 0;
  b.spacing = 4;
  coef_write(m, 0, &a);
  coef_write(m, 1, &b);
  wr(m, 0x00C, if_word());
  wr(m, 0x004, 1);
  CHECK(start_cmd(m, 2, s_start, if_word() + 777u, 0x10000123u, frac,
                  param_word(trk_g2_for_prn(9), 0, 0, 0, 0)) == 0,
        "START refused");
  trk_mdl_trace(m, 2, spacing_cb, &sl);

  /* TIC on the start sample: chip 0 of epoch 0 with the START fraction */
  wr(m, 0x018, 0);
  wr(m, 0x010, (uint32_t)s_start);
  wr(m, 0x014, 0);
  feed(m, &count, 16368 * 10);
  CHECK(trk_mdl_set_pop(m, &seq, &written) && seq == 2 && written == 1ull << 2,
        "set at the start sample: SEQ %u written %llx", seq, (unsigned long long)written);
  CHECK(trk_mdl_set_word(m, 2, 0) == 0 && trk_mdl_set_word(m, 2, 1) == (TRK_ST_PULL_IN << 16) &&
            trk_mdl_set_word(m, 2, 2) == frac && trk_mdl_set_word(m, 2, 4) == 0 &&
            trk_mdl_set_word(m, 2, 5) == 0 && trk_mdl_set_word(m, 2, 3) == 0x10000123u,
        "snapshot at the start sample %x %x %x", trk_mdl_set_word(m, 2, 0),
        trk_mdl_set_word(m, 2, 1), trk_mdl_set_word(m, 2, 2));
  CHECK(trk_mdl_set_word(m, 5, 1) == 0 && trk_mdl_set_word(m, 5, 0) == 0, "unwritten channel");
  CHECK(!trk_mdl_set_pop(m, &seq, &written), "single TIC made a second set");
  while (trk_mdl_int_pop(m, &chan, &epoch, sums))
    last = epoch;
  CHECK(last >= 8 && last <= 10, "%d epochs in 10 ms", last);

  /* CONFIG to 20 ms with bit phase 3 and the sets of index 1 */
  s_cfg = count + 20000;
  CHECK(other_cmd(m, 3, 2, s_cfg, param_word(0, 5, 3, 1, 1)) == 0 &&
            trk_mdl_status(m, 2) == (TRK_ST_PULL_IN | 1u << 8),
        "CONFIG not outstanding");
  feed(m, &count, 16368 * 80);
  while (trk_mdl_int_pop(m, &chan, &epoch, sums)) {
    if (getenv("TRK_DEBUG"))
      printf("int epoch %d\n", epoch);
    if (cfg_epoch < 0 && epoch != last + 1)
      bad++;
    if (cfg_epoch < 0 && (uint64_t)(s_start + (uint64_t)epoch * 16368) >= s_cfg + 20)
      cfg_epoch = epoch;
    else if (cfg_epoch >= 0) {
      after++;
      if ((epoch - 3) % 20 != 0 || (after > 1 && epoch - last != 20))
        bad++;
    }
    last = epoch;
  }
  CHECK(cfg_epoch > 0 && after >= 3 && bad == 0, "CONFIG at epoch %d, %d later, %d bad",
        cfg_epoch, after, bad);
  CHECK(trk_mdl_status(m, 2) == TRK_ST_PULL_IN, "status after CONFIG %x", trk_mdl_status(m, 2));
  for (i = 1; i < sl.blocks; i++)
    seen_new |= sl.spacing[i] == 4 && sl.spacing[i - 1] == 16;
  CHECK(seen_new && sl.spacing[sl.blocks - 1] == 4, "spacing of the new set not in use");

  /* STOP: no integration after it, STOP_DONE report last */
  while (trk_mdl_report_pop(m, &r))
    ;
  CHECK(other_cmd(m, 2, 2, count + 10000, 0) == 0, "STOP refused");
  feed(m, &count, 16368 * 30);
  CHECK(!trk_mdl_int_pop(m, &chan, &epoch, sums), "integration after STOP");
  last = -1;
  while (trk_mdl_report_pop(m, &r))
    last = (int)((r >> 52) & 7u);
  CHECK(last == (TRK_ST_IDLE << 1), "last report is not the STOP state report");

  /* a TIC in a processed block is skipped; a set without snapshots steps SEQ by 2 */
  wr(m, 0x010, (uint32_t)(count - 5000));
  wr(m, 0x014, 0);
  feed(m, &count, 8192);
  CHECK(!trk_mdl_set_pop(m, &seq, &written), "set made for a TIC in a processed block");
  wr(m, 0x010, (uint32_t)(count + 3000));
  wr(m, 0x014, 0);
  feed(m, &count, 8192);
  CHECK(trk_mdl_set_pop(m, &seq, &written) && seq == 4 && written == 0,
        "empty set: SEQ %u written %llx", seq, (unsigned long long)written);
  CHECK(trk_mdl_set_word(m, 2, 1) == 0 && trk_mdl_set_word(m, 2, 2) == 0,
        "IDLE channel words of an empty set");
  trk_mdl_free(m);
  printf("config: CONFIG at its sample, snapshot at the start sample, STOP\n");
}

/* =============================================================================
 * Loop engine against a second reading of its formulas
 * ============================================================================= */
typedef struct {
  int64_t  cr, cf, cd, fd, fp;
  int      theta_prev, first, lock, weak, state;
  uint32_t carr, code;
} ref_loop;

static int64_t ref_sat48(int64_t v)
{
  const int64_t hi = ((int64_t)1 << 47) - 1;
  return v > hi ? hi : v < -hi - 1 ? -hi - 1 : v;
}

static int64_t ref_term(uint32_t g, uint32_t shift, int x)
{
  int64_t p = (int64_t)g * x;
  return (shift ? p + ((int64_t)1 << (shift - 1)) : p) >> shift;
}

static int ref_mag(double i, double q)
{
  int64_t a = (int64_t)fabs(i), b = (int64_t)fabs(q);
  return (int)((30 * (a > b ? a : b) + 15 * (a > b ? b : a)) / 64);
}

static int ref_sat16(int64_t v)
{
  return (int)(v > 32767 ? 32767 : v < -32768 ? -32768 : v);
}

static void ref_update(ref_loop *l, const coef_values *c, const double *sum, uint32_t ifw)
{
  int     theta = trk_cordic((int32_t)sum[2], (int32_t)sum[3]);
  int     phi = trk_fold(theta), f = 0, e, ps, qs, phase_ok, power_fail;
  int     me = ref_mag(sum[0], sum[1]), ml = ref_mag(sum[4], sum[5]);
  int64_t cr, cf, cd, v, w, a, nbd, nbp;

  if (!l->first) {
    f = (int16_t)(uint16_t)((theta - l->theta_prev) & 0xffff);
    if (c->fll_2q)
      f = trk_fold(f);
  }
  l->theta_prev = theta;
  l->first      = 0;
  e = me + ml == 0 ? 0 : (int)(((int64_t)abs(me - ml) << 15) / (me + ml));
  e = e > 32767 ? 32767 : e;
  e = me < ml ? -e : e;

  cr = ref_sat48(l->cr + ref_term(c->k3, c->s3, phi) + ref_term(c->f2, c->sf2, f));
  cf = ref_sat48(l->cf + ((l->cr + cr) >> 1) + ref_term(c->k2, c->s2, phi) +
                 ref_term(c->f1, c->sf1, f));
  v  = ((l->cf + cf) >> 1) + ref_term(c->k1, c->s1, phi);
  l->cr   = cr;
  l->cf   = cf;
  l->carr = (uint32_t)(v >> 16);

  a  = ((int64_t)(int32_t)(l->carr - ifw) * 2788937) >> 32;
  cd = ref_sat48(l->cd + ref_term(c->d2, c->sd2, e));
  w  = ((l->cd + cd) >> 1) + ref_term(c->d1, c->sd1, e);
  l->cd   = cd;
  v       = 0x10000000 + a + (w >> 16);
  l->code = (uint32_t)(v < 0x0f000000 ? 0x0f000000 : v > 0x11000000 ? 0x11000000 : v);

  ps    = ref_sat16((int64_t)floor(sum[2] / 256.0));
  qs    = ref_sat16((int64_t)floor(sum[3] / 256.0));
  nbd   = (int64_t)ps * ps - (int64_t)qs * qs;
  nbp   = (int64_t)ps * ps + (int64_t)qs * qs;
  l->fd = l->fd + ((nbd - l->fd) >> c->lock_shift);
  l->fp = l->fp + ((nbp - l->fp) >> c->lock_shift);
  phase_ok   = 256 * l->fd >= (int64_t)c->cos_thr * l->fp;
  power_fail = l->fp < 16 * (int64_t)c->pwr_thr;

  l->weak = power_fail ? (l->weak < 255 ? l->weak + 1 : 255) : 0;
  if (c->lost_n && l->weak >= (int)c->lost_n) {
    l->state = TRK_ST_LOST;
  } else if (l->state == TRK_ST_PULL_IN) {
    l->lock = phase_ok ? l->lock + (l->lock < 255) : 0;
    if (l->lock >= (int)c->lock_n) {
      l->state = TRK_ST_TRACK;
      l->lock  = 0;
    }
  } else {
    l->lock = phase_ok ? 0 : l->lock + (l->lock < 255);
    if (l->lock >= (int)c->lock_n) {
      l->state = TRK_ST_PULL_IN;
      l->lock  = 0;
    }
  }
}

static void test_loop_engine(void)
{
  trk_siggen *g   = trk_gen_new(5, IF_HZ);
  trk_model  *m   = trk_mdl_new(1);
  uint32_t    ifw = if_word();
  uint64_t    n_start, n, r;
  uint32_t    frac, carr, code, wc, wk;
  int         g2, k, chan, epoch, ints = 0, bad = 0, states = 0, prev;
  double      sum[6];
  ref_loop    l;
  coef_values pull = pull_1ms, track = track_1ms;

  pull.lost_n  = 30;
  track.lost_n = 30;
  coef_write(m, 2, &pull);
  coef_write(m, 3, &track);
  wr(m, 0x00C, ifw);
  wr(m, 0x004, 1);
  k = trk_gen_add(g, 23, 47.0, -900.0, 0.0, 600.0, 0.4, 1, 13);
  trk_gen_start(g, k, 2000, 15.0, 0.1, &n_start, &frac, &carr, &code, &g2);
  CHECK(start_cmd(m, 40, n_start, carr, code, frac, param_word(g2, 0, 0, 2, 3)) == 0,
        "START refused");
  CHECK(trk_mdl_words_pop(m, &chan, &wc, &wk) && chan == 40 && wc == carr && wk == code,
        "START row 0 write");

  memset(&l, 0, sizeof(l));
  l.first = 1;
  l.state = TRK_ST_PULL_IN;
  l.cf    = (int64_t)(int32_t)carr * 65536;
  l.cd    = ((int64_t)code - 0x10000000 - (((int64_t)(int32_t)(carr - ifw) * 2788937) >> 32)) *
         65536;

  for (n = 0; n < 16368L * 700 && l.state != TRK_ST_LOST; n++) {
    int fi, fq;
    if (n == 16368L * 500)
      trk_gen_off(g, k);
    trk_gen_next(g, &fi, &fq);
    trk_mdl_sample(m, fi, fq, n);
    while (trk_mdl_int_pop(m, &chan, &epoch, sum)) {
      prev = l.state;
      ref_update(&l, l.state == TRK_ST_TRACK ? &track : &pull, sum, ifw);
      ints++;
      while (trk_mdl_report_pop(m, &r) && ((r >> 52) & 1u) == 0)
        ;
      bad += (int)((r >> 53) & 7u) != l.state || (int)((r >> 51) & 1u) != (prev != l.state);
      bad += (int16_t)(r & 0xffffu) != ref_sat16((int64_t)floor(sum[2] / 256.0));
      bad += (int16_t)(r >> 16) != ref_sat16((int64_t)floor(sum[3] / 256.0));
      bad += (int)((r >> 32) & 0x7ffffu) != (epoch & 0x7ffff) || (int)(r >> 58) != 40;
      states += prev != l.state;
      if (l.state != TRK_ST_LOST)
        bad += !trk_mdl_words_pop(m, &chan, &wc, &wk) || wc != l.carr || wk != l.code;
      else
        bad += trk_mdl_words_pop(m, &chan, &wc, &wk) ||
               trk_mdl_status(m, 40) != (TRK_ST_LOST | TRK_RS_WEAK << 4);
    }
  }
  CHECK(ints > 400 && bad == 0, "%d of %d loop updates differ from the second reading", bad,
        ints);
  CHECK(states >= 2 && l.state == TRK_ST_LOST, "%d state changes, final state %d", states,
        l.state);
  printf("loop engine: %d updates and %d state changes equal to the second reading\n", ints,
         states);
  trk_mdl_free(m);
  trk_gen_free(g);
}

/* =============================================================================
 * Noiseless single signal: direct correlation, lock, double mode
 * ============================================================================= */
typedef struct {
  int      blocks;
  int      block[TRACE_MAX];
  uint64_t start[TRACE_MAX];
  int      dither[TRACE_MAX];
  double   carr[TRACE_MAX], code[TRACE_MAX];
  int      spacing[TRACE_MAX];
} trace_log;

static void trace_cb(void *ctx, const trk_slot_info *info)
{
  trace_log *t = (trace_log *)ctx;

  if (t->blocks < TRACE_MAX) {
    t->block[t->blocks]   = info->block;
    t->start[t->blocks]   = info->start;
    t->dither[t->blocks]  = info->dither;
    t->carr[t->blocks]    = info->carr_word;
    t->code[t->blocks]    = info->code_word;
    t->spacing[t->blocks] = info->spacing;
    t->blocks++;
  }
}

/* direct double correlation from exact integer NCO phases, one integration
   per call, up to the sample at which the code phase reaches the epoch */
typedef struct {
  uint64_t n, code, carr;
  int      b;
} direct_state;

static void direct_prompt(direct_state *st, const uint8_t *smp, const trace_log *tr,
                          const uint8_t *bits, int32_t epoch, uint64_t n_max, double *ip,
                          double *qp)
{
  uint64_t end = (uint64_t)(uint32_t)epoch * ((uint64_t)TRK_CODE_LEN << 32);
  double   re = 0.0, im = 0.0;

  while (st->code < end && st->n < n_max) {
    double ph = (double)(uint32_t)st->carr / TWO_32;
    double si, sq, c;
    int    chip;
    while (st->b + 1 < tr->blocks && st->n >= tr->start[st->b + 1])
      st->b++;
    chip = (int)(((st->code + (uint64_t)((int64_t)tr->dither[st->b] * 65536)) >> 32) %
                 TRK_CODE_LEN);
    si = (smp[st->n] & 8) ? -1 : 1;
    si *= (smp[st->n] & 4) ? 3 : 1;
    sq = (smp[st->n] & 2) ? -1 : 1;
    sq *= (smp[st->n] & 1) ? 3 : 1;
    c = bits[chip] ? -7.0 : 7.0;
    re += c * (si * cos(TWO_PI * ph) + sq * sin(TWO_PI * ph));
    im += c * (sq * cos(TWO_PI * ph) - si * sin(TWO_PI * ph));
    st->carr += (uint64_t)(int64_t)(int32_t)(uint32_t)(int64_t)tr->carr[st->b];
    st->code += (uint64_t)tr->code[st->b];
    st->n++;
  }
  *ip = re;
  *qp = im;
}

static void test_noiseless(void)
{
  const long  total = 16368L * 400;
  trk_siggen *g     = trk_gen_new(11, IF_HZ);
  trk_model  *mx    = trk_mdl_new(1);
  trk_model  *md    = trk_mdl_new(0);
  trace_log  *tr    = (trace_log *)calloc(1, sizeof(trace_log));
  uint8_t    *smp   = (uint8_t *)malloc((size_t)total);
  uint8_t     bits[TRK_CODE_LEN];
  uint64_t    n_start, n;
  direct_state dst;
  uint32_t    frac, carr, code;
  int         g2, k, ints = 0, bad_direct = 0, bad_double = 0, track_at = -1, lost = 0;
  double      worst_direct = 0.0, worst_double = 0.0, worst_code = 0.0, worst_phase = 0.0;
  double      worst_freq = 0.0;

  k = trk_gen_add(g, 5, 75.0, 1234.5, -0.8, 300.3, 0.2, 0, 0);
  trk_gen_noise(g, 0);
  trk_gen_start(g, k, 5000, 0.0, 0.0, &n_start, &frac, &carr, &code, &g2);
  trk_gold_chips(g2, bits);

  trk_mdl_trace(mx, 0, trace_cb, tr);
  {
    trk_model *both[2] = {mx, md};
    int        i;
    for (i = 0; i < 2; i++) {
      coef_write(both[i], 0, &pull_1ms);
      coef_write(both[i], 1, &track_1ms);
      wr(both[i], 0x00C, if_word());
      wr(both[i], 0x004, 1);
      CHECK(start_cmd(both[i], 0, n_start, carr, code, frac, param_word(g2, 0, 0, 0, 1)) == 0,
            "START refused");
      wr(both[i], 0x018, 16368 * 10);
      wr(both[i], 0x010, 16368 * 5 + 11);
      wr(both[i], 0x014, 0);
    }
  }

  dst.n    = n_start;
  dst.code = frac;
  dst.carr = 0;
  dst.b    = 0;
  for (n = 0; n < (uint64_t)total; n++) {
    int      fi, fq, chan, ex, ed;
    double   sx[6], sd[6];
    uint32_t seq;
    uint64_t written;

    trk_gen_next(g, &fi, &fq);
    smp[n] = (uint8_t)(fi << 2 | fq);
    trk_mdl_sample(mx, fi, fq, n);
    trk_mdl_sample(md, fi, fq, n);

    while (trk_mdl_int_pop(mx, &chan, &ex, sx)) {
      double ip, qp, mag, dx, dd;
      ints++;
      CHECK(trk_mdl_int_pop(md, &chan, &ed, sd) && ed == ex, "double mode integration %d missing",
            ex);
      direct_prompt(&dst, smp, tr, bits, ex, n + 1, &ip, &qp);
      /* the carrier table has a correlation gain of 0.9742 against exact mixing */
      mag = sqrt(ip * ip + qp * qp);
      dx  = fmax(fabs(sx[2] - TABLE_GAIN * ip), fabs(sx[3] - TABLE_GAIN * qp));
      dd  = fmax(fabs(sx[2] - TABLE_GAIN * sd[2]), fabs(sx[3] - TABLE_GAIN * sd[3]));
      if (ints > 3) {
        bad_direct += dx > DIRECT_REL * mag + SUM_ABS;
        bad_double += dd > DOUBLE_REL * mag + SUM_ABS;
        worst_direct = fmax(worst_direct, dx / (mag + 1.0));
        worst_double = fmax(worst_double, dd / (mag + 1.0));
      }
      if (ints > 100) {
        double ph = fabs(atan2(sx[3], sx[2]) / TWO_PI);
        ph        = ph > 0.25 ? 0.5 - ph : ph;
        if (ph > worst_phase)
          worst_phase = ph;
      }
    }

    while (trk_mdl_set_pop(mx, &seq, &written)) {
      double tc, tcar, td, rep, f;
      uint64_t t = 16368 * 5 + 11 + (uint64_t)16368 * 10 * (uint64_t)(seq / 2 - 1);
      if (!(written & 1u))
        continue;
      trk_gen_truth(g, k, t, &tc, &tcar, &td);
      rep = trk_mdl_set_word(mx, 0, 0) * 1023.0 + (trk_mdl_set_word(mx, 0, 1) & 0x3ffu) +
            trk_mdl_set_word(mx, 0, 2) / TWO_32;
      trk_gen_truth(g, k, n_start, &f, &tcar, &td);
      rep += floor(f / 1023.0 + 0.5) * 1023.0;
      trk_gen_truth(g, k, t, &tc, &tcar, &td);
      f = (double)(int32_t)trk_mdl_set_word(mx, 0, 6) / TWO_32 * TRK_FS_HZ - IF_HZ;
      if (t > n_start + 16368 * 150) {
        if (fabs(rep - tc) > worst_code)
          worst_code = fabs(rep - tc);
        if (fabs(f - td) > worst_freq)
          worst_freq = fabs(f - td);
      }
    }
    if (track_at < 0 && (trk_mdl_status(mx, 0) & 7u) == TRK_ST_TRACK)
      track_at = (int)(n / 16368);
    if (track_at >= 0 && (trk_mdl_status(mx, 0) & 7u) != TRK_ST_TRACK)
      lost++;
  }

  CHECK(ints >= 390, "only %d integrations", ints);
  CHECK(bad_direct == 0, "%d prompt sums off the direct correlation by more than 1.5%% + 700",
        bad_direct);
  CHECK(bad_double == 0, "%d double-mode sums off the bit-exact ones by more than 4%% + 700",
        bad_double);
  CHECK(track_at >= 0 && track_at < 200 && lost == 0, "TRACK at %d ms, left TRACK %d times",
        track_at, lost);
  CHECK(worst_code < 0.05, "code phase error %.4f chip", worst_code);
  CHECK(worst_phase < 0.04, "PLL phase error %.4f cycle", worst_phase);
  CHECK(worst_freq < 5.0, "carrier frequency error %.2f Hz", worst_freq);
  printf("noiseless: %d integrations, direct %.4f, double %.4f relative, TRACK at %d ms,\n"
         "  code error %.4f chip, phase error %.4f cycle, frequency error %.2f Hz\n",
         ints, worst_direct, worst_double, track_at, worst_code, worst_phase, worst_freq);

  free(smp);
  free(tr);
  trk_mdl_free(mx);
  trk_mdl_free(md);
  trk_gen_free(g);
}

/* =============================================================================
 * Generator against its truth
 * ============================================================================= */
static void test_siggen(void)
{
  trk_siggen *g = trk_gen_new(3, IF_HZ);
  int         k = trk_gen_add(g, 12, 45.0, -2500.0, 3.0, 100.0, 0.0, 1, 7);
  uint64_t    n_start;
  uint32_t    frac, carr, code;
  int         g2;
  double      c0, c1, p, d, rate;
  long        n, ones = 0, big = 0;

  trk_gen_start(g, k, 1000, 0.0, 0.0, &n_start, &frac, &carr, &code, &g2);
  trk_gen_truth(g, k, n_start, &c0, &p, &d);
  rate = code / TWO_32;
  CHECK(g2 == trk_g2_for_prn(12) && frac < code, "START G2 %x fraction %u", g2, frac);
  CHECK(fabs(fmod(c0, 1023.0) - frac / TWO_32) < 1e-3 || fabs(fmod(c0, 1023.0) - 1023.0) < 1e-3,
        "START fraction %.6f against truth %.6f", frac / TWO_32, fmod(c0, 1023.0));
  CHECK(fabs(code / TWO_32 * TRK_FS_HZ - TRK_CHIP_HZ * (1.0 + d / TRK_L1_HZ)) < 0.01,
        "START code word %08x", code);
  CHECK(fabs((double)(int32_t)carr / TWO_32 * TRK_FS_HZ - IF_HZ - d) < 0.01,
        "START carrier word %08x", carr);
  trk_gen_truth(g, k, n_start + 16368000, &c1, &p, &d);
  CHECK(fabs(c1 - c0 - 16368000 * rate) < 0.1 && fabs(d - (-2500.0 + 3.0 * (n_start + 16368000.0) /
                                                                          TRK_FS_HZ)) < 1e-6,
        "truth after 1 s: %.4f chips, %.4f Hz", c1 - c0, d);

  /* noise statistics of the quantizer */
  for (n = 0; n < 200000; n++) {
    int fi, fq;
    trk_gen_next(g, &fi, &fq);
    ones += (fi >> 1) + (fq >> 1);
    big += (fi & 1) + (fq & 1);
  }
  CHECK(labs(ones - 200000) < 3000, "sign bits set %ld of 400000", ones);
  CHECK(fabs(big / 400000.0 - 0.3173) < 0.01, "magnitude bits set %.4f", big / 400000.0);
  trk_gen_free(g);
}

/* =============================================================================
 * Speed: 48 channels over one second of samples
 * ============================================================================= */
static void test_speed(void)
{
  trk_model *m = trk_mdl_new(1);
  uint64_t   n;
  int        c;
  clock_t    t0;
  double     secs;
  long        reports = 0;
  uint64_t    r;
  coef_values never_lost = pull_1ms;

  /* random samples never lock, so the set never declares a channel LOST */
  never_lost.lost_n = 0;
  coef_write(m, 0, &never_lost);
  coef_write(m, 1, &never_lost);
  wr(m, 0x00C, if_word());
  wr(m, 0x004, 1);
  for (c = 0; c < TRK_CHANNELS; c++)
    start_cmd(m, c, 4096 + 97u * (uint32_t)c, if_word() + (rnd32() % 2000u) * 100u,
              0x10000000u + rnd32() % 4096u, rnd32() % 0x0f000000u,
              param_word(trk_g2_for_prn(1 + c % 32), 0, 0, 0, 1));
  t0 = clock();
  for (n = 0; n < 16368000; n++) {
    trk_mdl_sample(m, (int)(n * 2654435761u >> 30) & 3, (int)(n * 40503u >> 14) & 3, n);
    if ((n & 0xffff) == 0 || n == 16368000 - 1)
      while (trk_mdl_report_pop(m, &r))
        reports++;
  }
  secs = (double)(clock() - t0) / CLOCKS_PER_SEC;
  CHECK(secs < 60.0, "48 channels over 1 s took %.1f s", secs);
  CHECK(reports >= 48L * 990, "only %ld reports from 48 channels over 1 s", reports);
  printf("speed: 48 channels over 16,368,000 samples in %.1f s\n", secs);
  trk_mdl_free(m);
}

/* =============================================================================
 * NumPy dump: port samples, START, slot trace and double-mode sums
 * ============================================================================= */
static int numpy_dump(const char *dir)
{
  const long  total = 16368L * 14;
  trk_siggen *g     = trk_gen_new(21, IF_HZ);
  trk_model  *m     = trk_mdl_new(0);
  trace_log  *tr    = (trace_log *)calloc(1, sizeof(trace_log));
  char        path[1024];
  FILE       *fs, *fi, *ft, *fp;
  uint64_t    n_start, n;
  uint32_t    frac, carr, code;
  int         g2, k, i, count = 0;

  k = trk_gen_add(g, 17, 48.0, -3210.0, 1.5, 812.6, 0.7, 1, 3);
  trk_gen_add(g, 3, 44.0, 2100.0, 0.0, 55.5, 0.1, 1, 11);
  trk_gen_start(g, k, 3000, 40.0, 0.2, &n_start, &frac, &carr, &code, &g2);

  coef_write(m, 0, &pull_1ms);
  coef_write(m, 1, &track_1ms);
  wr(m, 0x00C, if_word());
  wr(m, 0x004, 1);
  start_cmd(m, 6, n_start, carr, code, frac, param_word(g2, 0, 0, 0, 1));
  trk_mdl_trace(m, 6, trace_cb, tr);

  snprintf(path, sizeof(path), "%s/numpy_samples.bin", dir);
  fs = fopen(path, "wb");
  snprintf(path, sizeof(path), "%s/numpy_ints.txt", dir);
  fi = fopen(path, "w");
  snprintf(path, sizeof(path), "%s/numpy_trace.txt", dir);
  ft = fopen(path, "w");
  snprintf(path, sizeof(path), "%s/numpy_start.txt", dir);
  fp = fopen(path, "w");
  if (!fs || !fi || !ft || !fp) {
    printf("FAIL cannot write the NumPy files in %s\n", dir);
    return 1;
  }

  for (n = 0; n < (uint64_t)total; n++) {
    int     fe_i, fe_q, chan, epoch;
    uint8_t b;
    double  s[6];

    trk_gen_next(g, &fe_i, &fe_q);
    b = (uint8_t)(fe_i << 2 | fe_q);
    fwrite(&b, 1, 1, fs);
    trk_mdl_sample(m, fe_i, fe_q, n);
    while (trk_mdl_int_pop(m, &chan, &epoch, s)) {
      fprintf(fi, "%d %d %.17g %.17g %.17g %.17g %.17g %.17g\n", chan, epoch, s[0], s[1], s[2],
              s[3], s[4], s[5]);
      count++;
    }
  }
  for (i = 0; i < tr->blocks; i++)
    fprintf(ft, "%d %llu %d %d %.17g %.17g\n", tr->block[i], (unsigned long long)tr->start[i],
            tr->dither[i], tr->spacing[i], tr->carr[i], tr->code[i]);
  fprintf(fp, "%d %llu %u %u %u %d %d\n", 6, (unsigned long long)n_start, frac, carr, code, g2,
          TRK_CHANNELS);

  fclose(fs);
  fclose(fi);
  fclose(ft);
  fclose(fp);
  free(tr);
  trk_mdl_free(m);
  trk_gen_free(g);
  printf("numpy dump: %ld samples, %d integrations in %s\n", total, count, dir);
  return count >= 10 ? 0 : 1;
}

/* =============================================================================
 * Main
 * ============================================================================= */
int main(int argc, char **argv)
{
  if (argc == 3 && !strcmp(argv[1], "--numpy"))
    return numpy_dump(argv[2]);
  if (argc == 2 && !strcmp(argv[1], "--cordic-2lsb"))
    return cordic_2lsb();

  test_gold();
  test_cordic();
  test_divider();
  test_lfsr();
  test_code_nco();
  test_nco_bank();
  test_commands();
  test_stale_late();
  test_held_start();
  test_config();
  test_loop_engine();
  test_siggen();
  test_noiseless();
  if (!(argc == 2 && !strcmp(argv[1], "--quick")))
    test_speed();

  if (failures) {
    printf("FAIL trk_model: %d of %d checks failed\n", failures, checks);
    return 1;
  }
  printf("PASS trk_model: %d checks\n", checks);
  return 0;
}
