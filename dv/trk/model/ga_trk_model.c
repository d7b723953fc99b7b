/* =============================================================================
 * ga_trk_model.c : tracking bank transaction-level model
 * ============================================================================= */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "ga_trk_model.h"

#define TWO_PI     6.283185307179586476925286766559
#define TWO_32     4294967296.0
#define INTEG_MAX  ((int64_t)0x7fffffffffffll)
#define INTEG_MIN  (-INTEG_MAX - 1)
#define ACC_MAX    8388607
#define ACC_MIN    (-8388608)

/* =============================================================================
 * Queues
 * ============================================================================= */
typedef struct {
  unsigned char *buf;
  size_t         elem, head, count, cap;
} fifo;

static void fifo_init(fifo *f, size_t elem)
{
  memset(f, 0, sizeof(*f));
  f->elem = elem;
}

static void fifo_push(fifo *f, const void *e)
{
  if (f->count == f->cap) {
    size_t         cap = f->cap ? 2 * f->cap : 64;
    unsigned char *buf = (unsigned char *)malloc(cap * f->elem);
    size_t         i;

    if (!buf) {
      fprintf(stderr, "ga_trk_model: out of memory\n");
      exit(2);
    }
    for (i = 0; i < f->count; i++)
      memcpy(buf + i * f->elem, f->buf + ((f->head + i) % f->cap) * f->elem, f->elem);
    free(f->buf);
    f->buf  = buf;
    f->cap  = cap;
    f->head = 0;
  }
  memcpy(f->buf + ((f->head + f->count) % f->cap) * f->elem, e, f->elem);
  f->count++;
}

static int fifo_pop(fifo *f, void *e)
{
  if (!f->count)
    return 0;
  memcpy(e, f->buf + f->head * f->elem, f->elem);
  f->head = (f->head + 1) % f->cap;
  f->count--;
  return 1;
}

static void fifo_free(fifo *f)
{
  free(f->buf);
  f->buf = NULL;
}

/* =============================================================================
 * State
 * ============================================================================= */
struct trk_model;
static void timed_update(struct trk_model *m);
static void timed_block(struct trk_model *m, uint64_t start);
static void timed_sample(struct trk_model *m, int fe_i, int fe_q, uint64_t count);
static void timing_free(struct trk_model *m);

typedef struct {
  int      chan;
  uint32_t carr, code;
} words_rec;

typedef struct {
  uint32_t seq;
  uint64_t written;
  uint32_t word[TRK_CHANNELS][8];
} set_rec;

typedef struct {
  int    chan, epoch;
  double sums[6];
} int_rec;

typedef struct {
  uint32_t k1, k2, k3, f1, f2, d1, d2;
  int      spacing, fll_2q, lock_shift;
  int      s1, s2, s3, sf1, sf2, sd1, sd2;
  int      cos_thr, lock_n, lost_n, pwr_thr;
} coef_set;

typedef struct {
  /* loop engine: channel state */
  int state, reason, outstanding;
  int pull_set, track_set, new_pull, new_track;

  /* control rows */
  uint32_t carr_word, code_word;
  double   carr_real, code_real;
  uint32_t frac;
  int      g2, len, bp, spacing, op;
  uint64_t sample;

  /* loop state */
  int64_t cr, cf, cd, fd, fp;
  double  cr_real, cf_real, cd_real, fd_real, fp_real;
  int     theta_prev;
  double  theta_prev_real;
  int     first, lock, weak;

  /* correlator state */
  int      started;
  uint64_t carr;
  uint32_t code_chip, code_frac;
  int64_t  carr_cycles_real;
  double   carr_frac_real, code_frac_real;
  int      code_chip_real;
  int32_t  epoch;
  int      ms20, len_use, bp_use, armed;
  int32_t  acc[6];
  double   acc_real[6];
  int8_t   chip_val[TRK_CODE_LEN + 8];
} trk_chan;

typedef struct trk_timing trk_timing;

struct trk_model {
  int exact;

  /* registers */
  int      enable, halted;
  uint32_t if_word, tic_lo, tic_hi, tic_period;
  uint32_t seq, irq_status, irq_enable, cmd_err;
  uint32_t smp_lo, smp_hi, cmd_carr, cmd_code, cmd_frac, cmd_param;
  uint32_t coef[4][8];

  /* measurement */
  uint64_t tic;
  int      tic_armed, set_open;
  uint64_t written;
  uint32_t window[TRK_CHANNELS][8];
  set_rec  last_set;

  /* samples and blocks */
  uint8_t  blk[TRK_BLOCK];
  int      fill, blocks, overrun_req, count_warned;
  int      hold_req, holding, cut_wait;
  fifo     held;
  int64_t  last_accepted;
  uint64_t blk_start;
  uint32_t lfsr;

  trk_chan ch[TRK_CHANNELS];
  fifo     reports, words, sets, ints;

  int          trace_chan;
  trk_trace_fn trace_fn;
  void        *trace_ctx;

  /* register writes while channels run */
  uint64_t    rpt_en;
  long        int_count;
  long        blk_int[4];
  uint64_t    blk_first[4];
  trk_timing *timing;
  int         mark, near_next;
  int         trig_kind, trig_block, trig_last_block, trig_done, trig_bad;
  long        trig_int;
  uint32_t    trig_addr, trig_data;
};

/* mixing products per 4-bit sample code and table index */
static int  mix_i[16][16], mix_q[16][16];
static int  tables_ready;
static const int carr_table[16] = {7, 6, 5, 3, 0, -3, -5, -6, -7, -6, -5, -3, 0, 3, 5, 6};
/* CORDIC angles in 2^-20 cycle, 4 guard bits below the 16-bit angle */
static const int cordic_angle[15] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                                     652,    326,   163,   81,    41,    20,   10};

static int sample_value(int two_bits)
{
  int v = (two_bits & 1) ? 3 : 1;
  return (two_bits & 2) ? -v : v;
}

static void tables_init(void)
{
  int s, idx;

  if (tables_ready)
    return;
  for (s = 0; s < 16; s++) {
    int si = sample_value(s >> 2), sq = sample_value(s & 3);
    for (idx = 0; idx < 16; idx++) {
      int c  = carr_table[idx];
      int sn = carr_table[(idx - 4) & 15];
      mix_i[s][idx] = si * c + sq * sn;
      mix_q[s][idx] = sq * c - si * sn;
    }
  }
  tables_ready = 1;
}

/* =============================================================================
 * Code generator
 * ============================================================================= */
static const int g2_delay[32] = {
    5,   6,   7,   8,   17,  18,  139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
    469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862};

static unsigned g1_step(unsigned g)
{
  return ((g << 1) & 0x3ffu) | (((g >> 2) ^ (g >> 9)) & 1u);
}

static unsigned g2_step(unsigned g)
{
  unsigned fb = ((g >> 1) ^ (g >> 2) ^ (g >> 5) ^ (g >> 7) ^ (g >> 8) ^ (g >> 9)) & 1u;
  return ((g << 1) & 0x3ffu) | fb;
}

int trk_g2_for_prn(int prn)
{
  unsigned g = 0x3ffu;
  int      i;

  if (prn < 1 || prn > 32)
    return -1;
  for (i = 0; i < TRK_CODE_LEN - g2_delay[prn - 1]; i++)
    g = g2_step(g);
  return (int)g;
}

void trk_gold_chips(int g2_init, uint8_t bits[TRK_CODE_LEN])
{
  unsigned g1 = 0x3ffu, g2 = (unsigned)g2_init & 0x3ffu;
  int      c;

  for (c = 0; c < TRK_CODE_LEN; c++) {
    bits[c] = (uint8_t)(((g1 >> 9) ^ (g2 >> 9)) & 1u);
    g1      = g1_step(g1);
    g2      = g2_step(g2);
  }
}

/* chip_val[i + 1] holds the value of chip (i mod 1023) for i = -1 upwards, so
   code_chip + offset indexes it directly, lazy wrap included. */
static void chip_values(trk_chan *ch, int g2_init)
{
  uint8_t bits[TRK_CODE_LEN];
  int     i;

  trk_gold_chips(g2_init, bits);
  for (i = 0; i < TRK_CODE_LEN + 8; i++)
    ch->chip_val[i] = bits[(i - 1 + TRK_CODE_LEN) % TRK_CODE_LEN] ? -1 : 1;
}

/* =============================================================================
 * Arithmetic units
 * ============================================================================= */
uint32_t trk_lfsr_step(uint32_t state)
{
  return (state >> 1) ^ ((state & 1u) ? TRK_LFSR_MASK : 0u);
}

int trk_carr_index(uint32_t carr_phase, uint32_t carr_word, int lane)
{
  uint32_t v = (carr_phase >> 16) + (uint32_t)lane * (carr_word >> 16) + 2048u;
  return (int)((v & 0xffffu) >> 12);
}

void trk_lane_pos(uint32_t code_frac, uint32_t code_word, uint32_t pos[TRK_LANES])
{
  uint32_t f = code_frac >> 16;
  uint32_t w = code_word >> 16;
  int      k;

  for (k = 0; k < TRK_LANES; k++)
    pos[k] = f + (uint32_t)k * w;
}

int trk_code_cycle(uint32_t *chip, uint32_t *frac, uint32_t code_word)
{
  uint32_t pos[TRK_LANES];
  uint64_t sum;
  int      k, lane = -1;

  trk_lane_pos(*frac, code_word, pos);
  for (k = 0; k < TRK_LANES; k++)
    if (*chip + (pos[k] >> 16) >= TRK_CODE_LEN) {
      lane = k;
      break;
    }
  sum = (uint64_t)*frac + 16ull * code_word;
  *chip += (uint32_t)(sum >> 32);
  *frac = (uint32_t)sum;
  if (lane >= 0)
    *chip -= TRK_CODE_LEN;
  return lane;
}

static int sext16(int v)
{
  return (int)(int16_t)(uint16_t)(v & 0xffff);
}

int trk_cordic(int32_t ip, int32_t qp)
{
  int32_t x, y, nx, ny;
  int     z, i;

  if (ip < 0 && qp >= 0) {
    x = qp;
    y = -ip;
    z = 1 << 18;
  } else if (ip < 0) {
    x = -qp;
    y = ip;
    z = -(1 << 18);
  } else {
    x = ip;
    y = qp;
    z = 0;
  }

  for (i = 0; i < 15; i++) {
    if (y >= 0) {
      nx = x + (y >> i);
      ny = y - (x >> i);
      z += cordic_angle[i];
    } else {
      nx = x - (y >> i);
      ny = y + (x >> i);
      z -= cordic_angle[i];
    }
    x = nx;
    y = ny;
  }

  /* round off the guard bits; the offset keeps the shift on a positive value */
  return sext16((z + 8 + (1 << 24)) >> 4);
}

int trk_fold(int a)
{
  if (a >= 16384)
    return a - 32768;
  if (a < -16384)
    return a + 32768;
  return a;
}

static double fold_real(double a)
{
  if (a >= 16384.0)
    return a - 32768.0;
  if (a < -16384.0)
    return a + 32768.0;
  return a;
}

int trk_mag(int32_t i, int32_t q)
{
  int32_t a  = i < 0 ? -i : i;
  int32_t b  = q < 0 ? -q : q;
  int32_t hi = a > b ? a : b;
  int32_t lo = a > b ? b : a;
  return (30 * hi + 15 * lo) >> 6;
}

/* shift-subtract divider, 16 quotient bits from weight 2^15 down */
int trk_dll_disc(int32_t me, int32_t ml)
{
  int32_t  n = me - ml, s = me + ml;
  uint32_t r, q = 0;
  int      i;

  if (s == 0)
    return 0;
  r = (uint32_t)(n < 0 ? -n : n);
  for (i = 15; i >= 0; i--) {
    if (i < 15)
      r <<= 1;
    if (r >= (uint32_t)s) {
      r -= (uint32_t)s;
      q |= 1u << i;
    }
  }
  if (q > 32767)
    q = 32767;
  return n < 0 ? -(int)q : (int)q;
}

int64_t trk_term(uint32_t gain, int shift, int x)
{
  int64_t p = (int64_t)gain * x;
  if (shift > 0)
    p += (int64_t)1 << (shift - 1);
  return p >> shift;
}

static double term_real(uint32_t gain, int shift, double x)
{
  return (double)gain * x / ldexp(1.0, shift);
}

static int64_t sat48(int64_t v)
{
  return v > INTEG_MAX ? INTEG_MAX : v < INTEG_MIN ? INTEG_MIN : v;
}

static double sat48_real(double v)
{
  double hi = ldexp(1.0, 47);
  return v > hi ? hi : v < -hi ? -hi : v;
}

static int32_t sat_acc(int64_t v)
{
  return (int32_t)(v > ACC_MAX ? ACC_MAX : v < ACC_MIN ? ACC_MIN : v);
}

static int sat16(int64_t v)
{
  return (int)(v > 32767 ? 32767 : v < -32768 ? -32768 : v);
}

static int64_t carrier_aid(int32_t dc)
{
  return ((int64_t)dc * 2788937) >> 32;
}

static uint32_t clamp_code(int64_t v)
{
  if (v < (int64_t)TRK_CODE_MIN)
    return TRK_CODE_MIN;
  if (v > (int64_t)TRK_CODE_MAX)
    return TRK_CODE_MAX;
  return (uint32_t)v;
}

static double clamp_code_real(double v)
{
  if (v < (double)TRK_CODE_MIN)
    return (double)TRK_CODE_MIN;
  if (v > (double)TRK_CODE_MAX)
    return (double)TRK_CODE_MAX;
  return v;
}

/* real carrier word as signed cycles x 2^32 per sample, wrapped into 32 bits */
static double wrap_word_real(double v)
{
  return v - TWO_32 * floor((v + 2147483648.0) / TWO_32);
}

static uint32_t round_word(double v)
{
  return (uint32_t)(int64_t)llround(v);
}

/* =============================================================================
 * Registers and coefficient sets
 * ============================================================================= */
static coef_set coef_get(const trk_model *m, int set)
{
  const uint32_t *w = m->coef[set & 3];
  coef_set        c;

  c.k1         = w[0] & 0xffffu;
  c.k2         = w[0] >> 16;
  c.k3         = w[1] & 0xffffu;
  c.f1         = w[1] >> 16;
  c.f2         = w[2] & 0xffffu;
  c.d1         = w[2] >> 16;
  c.d2         = w[3] & 0xffffu;
  c.spacing    = (int)((w[3] >> 16) & 31u);
  c.fll_2q     = (int)((w[3] >> 24) & 1u);
  c.lock_shift = (int)((w[3] >> 28) & 7u);
  c.s1         = (int)(w[4] & 31u);
  c.s2         = (int)((w[4] >> 5) & 31u);
  c.s3         = (int)((w[4] >> 10) & 31u);
  c.sf1        = (int)((w[4] >> 15) & 31u);
  c.sf2        = (int)((w[4] >> 20) & 31u);
  c.sd1        = (int)((w[4] >> 25) & 31u);
  c.sd2        = (int)(w[5] & 31u);
  c.cos_thr    = (int)((w[5] >> 8) & 0xffu);
  c.lock_n     = (int)((w[5] >> 16) & 0xffu);
  c.lost_n     = (int)((w[5] >> 24) & 0xffu);
  c.pwr_thr    = (int)(w[6] & 0xffffu);
  return c;
}

static int is_live(int state)
{
  return state == TRK_ST_WAIT || state == TRK_ST_PULL_IN || state == TRK_ST_TRACK;
}

static int is_running(int state)
{
  return state == TRK_ST_PULL_IN || state == TRK_ST_TRACK;
}

static int set_in_use(const trk_chan *ch)
{
  return ch->state == TRK_ST_TRACK ? ch->track_set : ch->pull_set;
}

static void report(trk_model *m, int chan, int prompt, int change, int ip, int qp,
                   int32_t epoch)
{
  const trk_chan *ch = &m->ch[chan];
  uint64_t        r;

  r = (uint64_t)(uint16_t)ip | ((uint64_t)(uint16_t)qp << 16) |
      ((uint64_t)((uint32_t)epoch & 0x7ffffu) << 32) | ((uint64_t)(change & 1) << 51) |
      ((uint64_t)(prompt & 1) << 52) | ((uint64_t)(ch->state & 7) << 53) |
      ((uint64_t)(ch->reason & 3) << 56) | ((uint64_t)(chan & 63) << 58);
  if (prompt && !change && !((m->rpt_en >> chan) & 1u))
    return;
  fifo_push(&m->reports, &r);
  if (change)
    m->irq_status |= 1u << 2;
}

static void state_report(trk_model *m, int chan)
{
  report(m, chan, 0, 1, 0, 0, 0);
}

static void cmd_error(trk_model *m, int bit, int chan)
{
  m->cmd_err = (m->cmd_err & 0xfu) | (1u << bit) | ((uint32_t)(chan & 63) << 8);
  m->irq_status |= 1u << 3;
}

static void row0_write(trk_model *m, int chan)
{
  trk_chan *ch = &m->ch[chan];
  words_rec w;

  if (!m->exact) {
    ch->carr_word = round_word(ch->carr_real);
    ch->code_word = round_word(ch->code_real);
  }
  w.chan = chan;
  w.carr = ch->carr_word;
  w.code = ch->code_word;
  fifo_push(&m->words, &w);
}

static void clear_command(trk_chan *ch)
{
  ch->op          = TRK_OP_NONE;
  ch->outstanding = 0;
}

/* =============================================================================
 * Loop engine
 * ============================================================================= */
static void loop_start_state(trk_model *m, trk_chan *ch)
{
  int32_t dc = (int32_t)(ch->carr_word - m->if_word);

  ch->cr = 0;
  ch->cf = (int64_t)(int32_t)ch->carr_word * 65536;
  ch->cd = ((int64_t)ch->code_word - (int64_t)TRK_CODE_NOM - carrier_aid(dc)) * 65536;

  ch->cr_real = 0.0;
  ch->cf_real = (double)(int32_t)ch->carr_word * 65536.0;
  ch->cd_real = ((double)ch->code_word - (double)TRK_CODE_NOM - (double)dc / 1540.0) * 65536.0;

  ch->theta_prev      = 0;
  ch->theta_prev_real = 0.0;
  ch->first           = 1;
  ch->fd = ch->fp = 0;
  ch->fd_real = ch->fp_real = 0.0;
  ch->lock = ch->weak = 0;
}

/* lock counters and state change, shared by both modes */
static int lock_step(trk_chan *ch, const coef_set *cs, int phase_ok, int power_fail)
{
  int old = ch->state;

  if (power_fail) {
    if (ch->weak < 255)
      ch->weak++;
  } else {
    ch->weak = 0;
  }

  if (cs->lost_n > 0 && ch->weak >= cs->lost_n) {
    ch->state  = TRK_ST_LOST;
    ch->reason = TRK_RS_WEAK;
  } else if (ch->state == TRK_ST_PULL_IN) {
    ch->lock = phase_ok ? (ch->lock < 255 ? ch->lock + 1 : 255) : 0;
    if (ch->lock >= cs->lock_n) {
      ch->state = TRK_ST_TRACK;
      ch->lock  = 0;
    }
  } else {
    ch->lock = !phase_ok ? (ch->lock < 255 ? ch->lock + 1 : 255) : 0;
    if (ch->lock >= cs->lock_n) {
      ch->state = TRK_ST_PULL_IN;
      ch->lock  = 0;
    }
  }
  return ch->state != old;
}

static void loop_int_exact(trk_model *m, trk_chan *ch, const coef_set *cs, const int32_t *s,
                           int *phase_ok, int *power_fail)
{
  int     theta, phi, f, e, ps, qs, k;
  int64_t cr, cf, cd, v, w, nbd, nbp, fd, fp;
  int32_t dc;

  theta = trk_cordic(s[2], s[3]);
  phi   = trk_fold(theta);
  f     = ch->first ? 0 : sext16(theta - ch->theta_prev);
  if (cs->fll_2q)
    f = trk_fold(f);
  ch->theta_prev = theta;
  ch->first      = 0;
  e              = trk_dll_disc(trk_mag(s[0], s[1]), trk_mag(s[4], s[5]));

  cr = sat48(ch->cr + trk_term(cs->k3, cs->s3, phi) + trk_term(cs->f2, cs->sf2, f));
  cf = sat48(ch->cf + ((ch->cr + cr) >> 1) + trk_term(cs->k2, cs->s2, phi) +
             trk_term(cs->f1, cs->sf1, f));
  v  = ((ch->cf + cf) >> 1) + trk_term(cs->k1, cs->s1, phi);
  ch->cr        = cr;
  ch->cf        = cf;
  ch->carr_word = (uint32_t)((uint64_t)v >> 16);

  dc = (int32_t)(ch->carr_word - m->if_word);
  cd = sat48(ch->cd + trk_term(cs->d2, cs->sd2, e));
  w  = ((ch->cd + cd) >> 1) + trk_term(cs->d1, cs->sd1, e);
  ch->cd        = cd;
  ch->code_word = clamp_code((int64_t)TRK_CODE_NOM + carrier_aid(dc) + (w >> 16));

  ps  = sat16(s[2] >> 8);
  qs  = sat16(s[3] >> 8);
  nbd = (int64_t)ps * ps - (int64_t)qs * qs;
  nbp = (int64_t)ps * ps + (int64_t)qs * qs;
  k   = cs->lock_shift;
  fd  = ch->fd + ((nbd - ch->fd) >> k);
  fp  = ch->fp + ((nbp - ch->fp) >> k);
  ch->fd      = fd;
  ch->fp      = fp;
  *phase_ok   = 256 * fd >= (int64_t)cs->cos_thr * fp;
  *power_fail = fp < 16 * (int64_t)cs->pwr_thr;
}

static void loop_int_real(trk_model *m, trk_chan *ch, const coef_set *cs, const double *s,
                          int *phase_ok, int *power_fail)
{
  double theta, phi, f, e, me, ml, cr, cf, cd, v, w, dc, ps, qs, nbd, nbp, scale;

  theta = atan2(s[3], s[2]) / TWO_PI * 65536.0;
  if (theta >= 32768.0)
    theta -= 65536.0;
  phi = fold_real(theta);
  f   = 0.0;
  if (!ch->first) {
    f = theta - ch->theta_prev_real;
    f -= 65536.0 * floor((f + 32768.0) / 65536.0);
  }
  if (cs->fll_2q)
    f = fold_real(f);
  ch->theta_prev_real = theta;
  ch->first           = 0;

  me = 15.0 / 32.0 * hypot(s[0], s[1]);
  ml = 15.0 / 32.0 * hypot(s[4], s[5]);
  e  = 0.0;
  if (me + ml > 0.0) {
    e = (me - ml) / (me + ml) * 32768.0;
    if (e > 32767.0)
      e = 32767.0;
    if (e < -32767.0)
      e = -32767.0;
  }

  cr = sat48_real(ch->cr_real + term_real(cs->k3, cs->s3, phi) + term_real(cs->f2, cs->sf2, f));
  cf = sat48_real(ch->cf_real + 0.5 * (ch->cr_real + cr) + term_real(cs->k2, cs->s2, phi) +
                  term_real(cs->f1, cs->sf1, f));
  v  = 0.5 * (ch->cf_real + cf) + term_real(cs->k1, cs->s1, phi);
  ch->cr_real   = cr;
  ch->cf_real   = cf;
  ch->carr_real = wrap_word_real(v / 65536.0);

  dc = wrap_word_real(ch->carr_real - (double)(int32_t)m->if_word);
  cd = sat48_real(ch->cd_real + term_real(cs->d2, cs->sd2, e));
  w  = 0.5 * (ch->cd_real + cd) + term_real(cs->d1, cs->sd1, e);
  ch->cd_real   = cd;
  ch->code_real = clamp_code_real((double)TRK_CODE_NOM + dc / 1540.0 + w / 65536.0);

  ps = s[2] / 256.0;
  qs = s[3] / 256.0;
  ps = ps > 32767.0 ? 32767.0 : ps < -32768.0 ? -32768.0 : ps;
  qs = qs > 32767.0 ? 32767.0 : qs < -32768.0 ? -32768.0 : qs;
  nbd   = ps * ps - qs * qs;
  nbp   = ps * ps + qs * qs;
  scale = ldexp(1.0, -cs->lock_shift);
  ch->fd_real += (nbd - ch->fd_real) * scale;
  ch->fp_real += (nbp - ch->fp_real) * scale;
  *phase_ok   = 256.0 * ch->fd_real >= (double)cs->cos_thr * ch->fp_real;
  *power_fail = ch->fp_real < 16.0 * cs->pwr_thr;
}

/* queue entry types */
enum { ENT_INT = 0, ENT_START_DONE, ENT_STOP_DONE, ENT_LATE, ENT_SNAP, ENT_SET_DONE };

static int hold_entry(trk_model *m, int type, int chan, int config, int op, int32_t epoch,
                      const int32_t *sums, const double *sums_real, const void *snap);

/* An INT of a channel that is no longer running (made LOST by an earlier
   entry of the same block) is dropped. A START_DONE, STOP_DONE or LATE acts
   only on the state its command left: WAIT for a START, PULL_IN or TRACK
   for a STOP or CONFIG. A START taken after an INT made the channel LOST
   must not be undone by the old STOP's entry still behind that INT. */
static void loop_int(trk_model *m, int chan, int config, int32_t epoch, const int32_t *sums,
                     const double *sums_real)
{
  trk_chan *ch = &m->ch[chan];
  coef_set  cs;
  int       phase_ok, power_fail, change, ip, qp;

  if (hold_entry(m, ENT_INT, chan, config, TRK_OP_NONE, epoch, sums, sums_real, NULL))
    return;
  timed_update(m);
  if (!is_running(ch->state))
    return;
  cs = coef_get(m, set_in_use(ch));
  if (m->exact) {
    loop_int_exact(m, ch, &cs, sums, &phase_ok, &power_fail);
    ip = sat16(sums[2] >> 8);
    qp = sat16(sums[3] >> 8);
  } else {
    loop_int_real(m, ch, &cs, sums_real, &phase_ok, &power_fail);
    ip = sat16((int64_t)floor(sums_real[2] / 256.0));
    qp = sat16((int64_t)floor(sums_real[3] / 256.0));
  }
  change = lock_step(ch, &cs, phase_ok, power_fail);

  if (ch->state == TRK_ST_LOST) {
    clear_command(ch);
  } else {
    if (config) {
      ch->pull_set  = ch->new_pull;
      ch->track_set = ch->new_track;
      clear_command(ch);
    }
    ch->spacing = coef_get(m, set_in_use(ch)).spacing;
    row0_write(m, chan);
  }
  report(m, chan, 1, change, ip, qp, epoch);
}

static void loop_done(trk_model *m, int chan, int type)
{
  trk_chan *ch = &m->ch[chan];

  if (hold_entry(m, type == TRK_OP_START ? ENT_START_DONE : ENT_STOP_DONE, chan, 0, type, 0, NULL,
                 NULL, NULL))
    return;
  if (type == TRK_OP_START) {
    if (ch->state != TRK_ST_WAIT)
      return;
    ch->state = TRK_ST_PULL_IN;
  } else {
    if (!is_running(ch->state))
      return;
    ch->state = TRK_ST_IDLE;
  }
  ch->reason = TRK_RS_NONE;
  clear_command(ch);
  state_report(m, chan);
}

static void loop_late(trk_model *m, int chan, int op)
{
  trk_chan *ch = &m->ch[chan];

  if (hold_entry(m, ENT_LATE, chan, 0, op, 0, NULL, NULL, NULL)) {
    ch->started = 0;
    return;
  }
  if (op == TRK_OP_START ? ch->state != TRK_ST_WAIT : !is_running(ch->state))
    return;
  ch->state   = op == TRK_OP_START ? TRK_ST_IDLE : TRK_ST_LOST;
  ch->reason  = TRK_RS_LATE;
  ch->started = 0;
  clear_command(ch);
  cmd_error(m, 3, chan);
  state_report(m, chan);
}

/* =============================================================================
 * Measurements
 * ============================================================================= */
typedef struct {
  int      valid;
  int32_t  epoch;
  uint32_t chip, code_frac, phase, cycles, carr_word, code_word;
} snap_rec;

static void loop_snap(trk_model *m, int chan, const snap_rec *s)
{
  uint32_t *w = m->window[chan];

  if (hold_entry(m, ENT_SNAP, chan, 0, TRK_OP_NONE, 0, NULL, NULL, s))
    return;
  /* A set cut short by an overrun leaves SEQ odd, and the next set still
     has to step it to an odd value. */
  if (!m->set_open) {
    m->written  = 0;
    m->seq      = m->seq + ((m->seq & 1u) ? 2u : 1u);
    m->set_open = 1;
  }
  w[0] = (uint32_t)s->epoch;
  w[1] = (s->chip & 0x3ffu) | ((uint32_t)(m->ch[chan].state & 7) << 16);
  w[2] = s->code_frac;
  w[3] = s->code_word;
  w[4] = s->phase;
  w[5] = s->cycles;
  w[6] = s->carr_word;
  w[7] = 0;
  m->written |= 1ull << chan;
}

static void loop_set_done(trk_model *m)
{
  set_rec rec;
  int     c, i;

  if (hold_entry(m, ENT_SET_DONE, -1, 0, TRK_OP_NONE, 0, NULL, NULL, NULL))
    return;
  if (m->set_open) {
    m->seq      = m->seq + 1;
    m->set_open = 0;
  } else {
    m->written = 0;
    m->seq     = (m->seq | 1u) + 1u;
  }
  m->irq_status |= 1u << 1;

  rec.seq     = m->seq;
  rec.written = m->written;
  for (c = 0; c < TRK_CHANNELS; c++)
    for (i = 0; i < 8; i++) {
      if ((m->written >> c) & 1u)
        rec.word[c][i] = m->window[c][i];
      else
        rec.word[c][i] = i == 1 ? (uint32_t)(m->ch[c].state & 7) << 16 : 0u;
    }
  fifo_push(&m->sets, &rec);
}

/* =============================================================================
 * Correlator
 * ============================================================================= */
typedef struct {
  uint32_t carr_word, code_word;
  double   carr_real, code_real;
  int      spacing, op, len, bp;
  uint64_t sample;
} ctl_copy;

static int ends_integration(int ms20, int len_code, int bp)
{
  static const int len_ms[8] = {1, 2, 4, 5, 10, 20, 1, 1};
  int              v         = ((ms20 - bp) % 20 + 20) % 20;
  return v % len_ms[len_code & 7] == 0;
}

static void queue_int(trk_model *m, int chan, int config, int32_t epoch, const int32_t *acc,
                      const double *acc_real)
{
  int_rec r;
  int     i;

  r.chan  = chan;
  r.epoch = epoch;
  for (i = 0; i < 6; i++)
    r.sums[i] = m->exact ? (double)acc[i] : acc_real[i];
  fifo_push(&m->ints, &r);
  loop_int(m, chan, config, epoch, acc, acc_real);
}

/* epoch step of both modes: returns 1 when the sums restart */
static int epoch_step(trk_model *m, int chan, trk_chan *ch, const ctl_copy *cc,
                      uint64_t epoch_sample)
{
  ch->epoch = (int32_t)((uint32_t)ch->epoch + 1u);
  ch->ms20  = (ch->ms20 + 1) % 20;
  if (ch->epoch == 0)
    return 1;
  if (!ends_integration(ch->ms20, ch->len_use, ch->bp_use))
    return 0;
  if (ch->armed && epoch_sample >= cc->sample) {
    queue_int(m, chan, 1, ch->epoch, ch->acc, ch->acc_real);
    ch->len_use = cc->len;
    ch->bp_use  = cc->bp;
    ch->armed   = 0;
  } else {
    queue_int(m, chan, 0, ch->epoch, ch->acc, ch->acc_real);
  }
  return 1;
}

static void start_state(trk_model *m, trk_chan *ch, int k0)
{
  uint64_t code = ((uint64_t)TRK_CODE_LEN << 32) + ch->frac - (uint64_t)k0 * ch->code_word;
  uint64_t carr = (uint64_t)0 - (uint64_t)((int64_t)k0 * (int32_t)ch->carr_word);
  int      i;

  ch->carr             = carr;
  ch->code_chip        = (uint32_t)(code >> 32);
  ch->code_frac        = (uint32_t)code;
  ch->carr_cycles_real = (int64_t)(int32_t)(uint32_t)(carr >> 32);
  ch->carr_frac_real   = (double)(uint32_t)carr / TWO_32;
  ch->code_chip_real   = (int)(code >> 32);
  ch->code_frac_real   = (double)(uint32_t)code / TWO_32;
  ch->epoch            = -1;
  ch->ms20             = 19;
  ch->len_use          = ch->len;
  ch->bp_use           = ch->bp;
  ch->armed            = 0;
  for (i = 0; i < 6; i++) {
    ch->acc[i]      = 0;
    ch->acc_real[i] = 0.0;
  }
  chip_values(ch, ch->g2);
  ch->started = 1;
  (void)m;
}

static void add_sums(int32_t *acc, const int *part)
{
  int i;
  for (i = 0; i < 6; i++)
    acc[i] = sat_acc((int64_t)acc[i] + part[i]);
}

/* lanes [lo, hi) of one word into part[6], bit-exact */
static void lanes_exact(const trk_chan *ch, const uint8_t *smp, const ctl_copy *cc,
                        const uint32_t *pos, int dither, int lo, int hi, int *part)
{
  const int8_t *cv   = ch->chip_val + 1 + ch->code_chip;
  uint32_t      ph16 = (uint32_t)(ch->carr >> 16) & 0xffffu;
  uint32_t      w16  = cc->carr_word >> 16;
  int           h    = cc->spacing * 2048;
  int           k, i;

  for (i = 0; i < 6; i++)
    part[i] = 0;
  for (k = lo; k < hi; k++) {
    int idx = (int)(((ph16 + (uint32_t)k * w16 + 2048u) & 0xffffu) >> 12);
    int mi  = mix_i[smp[k]][idx];
    int mq  = mix_q[smp[k]][idx];
    int p   = (int)pos[k] + dither;
    int ce  = cv[(p + h) >> 16];
    int cp  = cv[p >> 16];
    int cl  = cv[(p - h) >> 16];
    part[0] += mi * ce;
    part[1] += mq * ce;
    part[2] += mi * cp;
    part[3] += mq * cp;
    part[4] += mi * cl;
    part[5] += mq * cl;
  }
}

static void snap_exact(const trk_chan *ch, const ctl_copy *cc, int lane, snap_rec *s)
{
  uint64_t x = (((uint64_t)ch->code_chip << 32) | ch->code_frac) + (uint64_t)lane * cc->code_word;
  uint64_t c = ch->carr + (uint64_t)((int64_t)lane * (int32_t)cc->carr_word);

  s->epoch = ch->epoch;
  if ((x >> 32) >= TRK_CODE_LEN) {
    x -= (uint64_t)TRK_CODE_LEN << 32;
    s->epoch = (int32_t)((uint32_t)s->epoch + 1u);
  }
  s->valid     = 1;
  s->chip      = (uint32_t)(x >> 32);
  s->code_frac = (uint32_t)x;
  s->phase     = (uint32_t)c;
  s->cycles    = (uint32_t)(c >> 32);
  s->carr_word = cc->carr_word;
  s->code_word = cc->code_word;
}

static uint32_t frac_word(double f)
{
  double v = floor(f * TWO_32);
  if (v < 0.0)
    v = 0.0;
  if (v > 4294967295.0)
    v = 4294967295.0;
  return (uint32_t)v;
}

static void snap_real(const trk_chan *ch, const ctl_copy *cc, int lane, snap_rec *s)
{
  double  x     = ch->code_frac_real + lane * (cc->code_real / TWO_32);
  double  c     = ch->carr_frac_real + lane * (cc->carr_real / TWO_32);
  int64_t chip  = ch->code_chip_real + (int64_t)floor(x);
  int64_t cycle = ch->carr_cycles_real + (int64_t)floor(c);

  x -= floor(x);
  c -= floor(c);
  s->epoch = ch->epoch;
  if (chip >= TRK_CODE_LEN) {
    chip -= TRK_CODE_LEN;
    s->epoch = (int32_t)((uint32_t)s->epoch + 1u);
  }
  s->valid     = 1;
  s->chip      = (uint32_t)chip;
  s->code_frac = frac_word(x);
  s->phase     = frac_word(c);
  s->cycles    = (uint32_t)cycle;
  s->carr_word = round_word(cc->carr_real);
  s->code_word = round_word(cc->code_real);
}

/* words w0 to w_end of one slot, bit-exact; lanes below lane_lo of w0 and
   from lane_hi of w_end on are masked */
static void run_exact(trk_model *m, int chan, const ctl_copy *cc, uint64_t B, int dither,
                      int w0, int lane_lo, int w_end, int lane_hi, int tic_word, int tic_lane,
                      snap_rec *snap)
{
  trk_chan *ch = &m->ch[chan];
  uint32_t  pos[TRK_LANES];
  int       part[6];
  int       w;

  for (w = w0; w <= w_end; w++) {
    const uint8_t *smp = m->blk + 16 * w;
    int            lo  = w == w0 ? lane_lo : 0;
    int            hi  = w == w_end ? lane_hi : TRK_LANES;
    int            e   = -1, k;
    uint64_t       sum;

    if (w == tic_word && tic_lane >= lo && tic_lane < hi)
      snap_exact(ch, cc, tic_lane, snap);

    trk_lane_pos(ch->code_frac, cc->code_word, pos);
    for (k = 0; k < hi; k++)
      if (ch->code_chip + (pos[k] >> 16) >= TRK_CODE_LEN) {
        e = k;
        break;
      }

    if (e < 0) {
      lanes_exact(ch, smp, cc, pos, dither, lo, hi, part);
      add_sums(ch->acc, part);
    } else {
      lanes_exact(ch, smp, cc, pos, dither, lo, e > lo ? e : lo, part);
      add_sums(ch->acc, part);
      if (epoch_step(m, chan, ch, cc, B + 16u * (unsigned)w + (unsigned)e))
        memset(ch->acc, 0, sizeof(ch->acc));
      lanes_exact(ch, smp, cc, pos, dither, e > lo ? e : lo, hi, part);
      add_sums(ch->acc, part);
    }

    ch->carr += (uint64_t)(16 * (int64_t)(int32_t)cc->carr_word);
    sum = (uint64_t)ch->code_frac + 16ull * cc->code_word;
    ch->code_chip += (uint32_t)(sum >> 32);
    ch->code_frac = (uint32_t)sum;
    if (e >= 0)
      ch->code_chip -= TRK_CODE_LEN;
  }
}

/* lanes [lo, hi) of one word into part[6], double precision */
static void lanes_real(const trk_chan *ch, const uint8_t *smp, const ctl_copy *cc,
                       double dither, int lo, int hi, double *part)
{
  const int8_t *cv   = ch->chip_val + 1 + ch->code_chip_real;
  double        step = cc->code_real / TWO_32;
  double        h    = cc->spacing / 16.0;
  double        ph   = ch->carr_frac_real + lo * (cc->carr_real / TWO_32);
  double        zr   = cos(TWO_PI * ph), zi = -sin(TWO_PI * ph);
  double        rr   = cos(TWO_PI * cc->carr_real / TWO_32);
  double        ri   = -sin(TWO_PI * cc->carr_real / TWO_32);
  int           k, i;

  for (i = 0; i < 6; i++)
    part[i] = 0.0;
  for (k = lo; k < hi; k++) {
    double p  = ch->code_frac_real + k * step + dither;
    double si = sample_value(smp[k] >> 2), sq = sample_value(smp[k] & 3);
    double mi = 7.0 * (si * zr - sq * zi);
    double mq = 7.0 * (sq * zr + si * zi);
    double ce = cv[(int)floor(p + h)];
    double cp = cv[(int)floor(p)];
    double cl = cv[(int)floor(p - h)];
    double t;

    part[0] += mi * ce;
    part[1] += mq * ce;
    part[2] += mi * cp;
    part[3] += mq * cp;
    part[4] += mi * cl;
    part[5] += mq * cl;
    t  = zr * rr - zi * ri;
    zi = zr * ri + zi * rr;
    zr = t;
  }
}

static void run_real(trk_model *m, int chan, const ctl_copy *cc, uint64_t B, int dither,
                     int w0, int lane_lo, int w_end, int lane_hi, int tic_word, int tic_lane,
                     snap_rec *snap)
{
  trk_chan *ch   = &m->ch[chan];
  double    step = cc->code_real / TWO_32;
  double    cstp = cc->carr_real / TWO_32;
  double    d    = dither / 65536.0;
  double    part[6], f;
  int       w, i;

  for (w = w0; w <= w_end; w++) {
    const uint8_t *smp = m->blk + 16 * w;
    int            lo  = w == w0 ? lane_lo : 0;
    int            hi  = w == w_end ? lane_hi : TRK_LANES;
    int            e   = -1, k, carry;

    if (w == tic_word && tic_lane >= lo && tic_lane < hi)
      snap_real(ch, cc, tic_lane, snap);

    for (k = 0; k < hi; k++)
      if (ch->code_chip_real + (int)floor(ch->code_frac_real + k * step) >= TRK_CODE_LEN) {
        e = k;
        break;
      }

    if (e < 0) {
      lanes_real(ch, smp, cc, d, lo, hi, part);
      for (i = 0; i < 6; i++)
        ch->acc_real[i] += part[i];
    } else {
      lanes_real(ch, smp, cc, d, lo, e > lo ? e : lo, part);
      for (i = 0; i < 6; i++)
        ch->acc_real[i] += part[i];
      if (epoch_step(m, chan, ch, cc, B + 16u * (unsigned)w + (unsigned)e))
        for (i = 0; i < 6; i++)
          ch->acc_real[i] = 0.0;
      lanes_real(ch, smp, cc, d, e > lo ? e : lo, hi, part);
      for (i = 0; i < 6; i++)
        ch->acc_real[i] += part[i];
    }

    f     = ch->carr_frac_real + 16.0 * cstp;
    carry = (int)floor(f);
    ch->carr_cycles_real += carry;
    ch->carr_frac_real = f - carry;
    f                  = ch->code_frac_real + 16.0 * step;
    carry              = (int)floor(f);
    ch->code_chip_real += carry;
    ch->code_frac_real = f - carry;
    if (e >= 0)
      ch->code_chip_real -= TRK_CODE_LEN;
  }
}

static void slot(trk_model *m, int chan, uint64_t B, int dither, int tic_blk)
{
  trk_chan *ch = &m->ch[chan];
  ctl_copy  cc;
  snap_rec  snap;
  int       w0 = 0, lane_lo = 0, w_end = TRK_WORDS - 1, lane_hi = TRK_LANES, stop = 0;
  int       tic_word = -1, tic_lane = 0;

  cc.carr_word = ch->carr_word;
  cc.code_word = ch->code_word;
  cc.carr_real = ch->carr_real;
  cc.code_real = ch->code_real;
  cc.spacing   = ch->spacing;
  cc.op        = ch->op;
  cc.len       = ch->len;
  cc.bp        = ch->bp;
  cc.sample    = ch->sample;

  if (cc.op != TRK_OP_NONE && !(cc.op == TRK_OP_CONFIG && ch->started && ch->armed)) {
    if (cc.sample < B) {
      loop_late(m, chan, cc.op);
      return;
    }
    if (cc.sample < B + TRK_BLOCK) {
      int k = (int)(cc.sample - B);
      if (cc.op == TRK_OP_START) {
        w0      = k >> 4;
        lane_lo = k & 15;
        start_state(m, ch, lane_lo);
        loop_done(m, chan, TRK_OP_START);
      } else if (cc.op == TRK_OP_STOP) {
        w_end   = k >> 4;
        lane_hi = k & 15;
        stop    = 1;
      } else {
        ch->armed = 1;
      }
    }
  }
  if (!ch->started)
    return;

  if (m->trace_fn && chan == m->trace_chan) {
    trk_slot_info info;
    info.block     = m->blocks;
    info.start     = B;
    info.chan      = chan;
    info.dither    = dither;
    info.spacing   = cc.spacing;
    info.carr_word = m->exact ? (double)(int32_t)cc.carr_word : cc.carr_real;
    info.code_word = m->exact ? (double)cc.code_word : cc.code_real;
    m->trace_fn(m->trace_ctx, &info);
  }

  if (tic_blk) {
    tic_word = (int)((m->tic - B) >> 4);
    tic_lane = (int)((m->tic - B) & 15);
  }
  snap.valid = 0;
  if (m->exact)
    run_exact(m, chan, &cc, B, dither, w0, lane_lo, w_end, lane_hi, tic_word, tic_lane, &snap);
  else
    run_real(m, chan, &cc, B, dither, w0, lane_lo, w_end, lane_hi, tic_word, tic_lane, &snap);

  if (stop) {
    ch->started = 0;
    loop_done(m, chan, TRK_OP_STOP);
  }
  if (snap.valid)
    loop_snap(m, chan, &snap);
}

static void overrun(trk_model *m)
{
  int c;

  m->halted   = 1;
  m->set_open = 0;
  m->irq_status |= 1u << 5;
  for (c = 0; c < TRK_CHANNELS; c++) {
    trk_chan *ch = &m->ch[c];
    if (!is_live(ch->state))
      continue;
    ch->state   = TRK_ST_LOST;
    ch->reason  = TRK_RS_OVERRUN;
    ch->started = 0;
    clear_command(ch);
    state_report(m, c);
  }
}

/* -----------------------------------------------------------------------------
 * Overrun with queue entries pending
 * ----------------------------------------------------------------------------- */
/* The RTL halts in the middle of the previous block, with part of that
   block's queue entries still to be processed, and drops them. The entries of
   that block are therefore held here, and the testbench gives the number the
   RTL processed once it has seen the overrun. */
typedef struct {
  int      type, chan, config, op;
  int32_t  epoch;
  int32_t  sums[6];
  double   sums_real[6];
  snap_rec snap;
} held_rec;

static int hold_entry(trk_model *m, int type, int chan, int config, int op, int32_t epoch,
                      const int32_t *sums, const double *sums_real, const void *snap)
{
  held_rec e;

  if (!m->holding)
    return 0;
  memset(&e, 0, sizeof(e));
  e.type   = type;
  e.chan   = chan;
  e.config = config;
  e.op     = op;
  e.epoch  = epoch;
  if (sums)
    memcpy(e.sums, sums, sizeof(e.sums));
  if (sums_real)
    memcpy(e.sums_real, sums_real, sizeof(e.sums_real));
  if (snap)
    memcpy(&e.snap, snap, sizeof(e.snap));
  fifo_push(&m->held, &e);
  return 1;
}

static void held_apply(trk_model *m, const held_rec *e)
{
  switch (e->type) {
  case ENT_INT:
    loop_int(m, e->chan, e->config, e->epoch, e->sums, e->sums_real);
    break;
  case ENT_START_DONE:
    loop_done(m, e->chan, TRK_OP_START);
    break;
  case ENT_STOP_DONE:
    loop_done(m, e->chan, TRK_OP_STOP);
    break;
  case ENT_LATE:
    loop_late(m, e->chan, e->op);
    break;
  case ENT_SNAP:
    loop_snap(m, e->chan, &e->snap);
    break;
  default:
    loop_set_done(m);
    break;
  }
}

/* The held entries of the block cut by a bank clear instead of an overrun:
   the first done are processed and the rest dropped, and the bank runs on
   until the clear. Returns the number held, or -1 if none are held. */
int trk_mdl_hold_cut(trk_model *m, int done)
{
  held_rec e;
  int      n = 0;

  if (!m->holding)
    return -1;
  m->holding  = 0;
  m->hold_req = 0;
  while (fifo_pop(&m->held, &e)) {
    if (n < done)
      held_apply(m, &e);
    n++;
  }
  return n;
}

/* The first n held entries are processed and the rest stay held. Returns
   the number processed, or -1 if none are held. */
int trk_mdl_hold_take(trk_model *m, int n)
{
  held_rec e;
  int      done = 0;

  if (!m->holding)
    return -1;
  while (done < n && fifo_pop(&m->held, &e)) {
    m->holding = 0;
    held_apply(m, &e);
    m->holding = 1;
    done++;
  }
  return done;
}

/* Length of the prefix of the held entries that holds exactly ints INT
   entries and the SNAP entries of the channels in snaps, or -1. The type of
   the entry after it goes to next_type (-1 if there is none). */
int trk_mdl_overrun_prefix(trk_model *m, int ints, uint64_t snaps, int *next_type)
{
  const held_rec *e;
  uint64_t        seen = 0;
  int             n_int = 0;
  size_t          i;

  *next_type = -1;
  if (!m->cut_wait)
    return -1;
  for (i = 0; i <= m->held.count; i++) {
    if (n_int == ints && seen == snaps) {
      if (i < m->held.count) {
        e          = (const held_rec *)(m->held.buf + ((m->held.head + i) % m->held.cap) *
                                                         m->held.elem);
        *next_type = e->type;
      }
      return (int)i;
    }
    if (i == m->held.count)
      break;
    e = (const held_rec *)(m->held.buf + ((m->held.head + i) % m->held.cap) * m->held.elem);
    if (e->type == ENT_INT)
      n_int++;
    else if (e->type == ENT_SNAP)
      seen |= 1ull << e->chan;
    else
      return -1;
    if (n_int > ints || (seen & ~snaps))
      return -1;
  }
  return -1;
}

/* Type and channel (-1 for SET_DONE) of held entry i, in queue order, while
   entries are held or wait for their cut. Returns 0 past the last one. */
int trk_mdl_held_entry(trk_model *m, int i, int *type, int *chan)
{
  const held_rec *e;

  *type = -1;
  *chan = -1;
  if (!(m->holding || m->cut_wait) || i < 0 || (size_t)i >= m->held.count)
    return 0;
  e     = (const held_rec *)(m->held.buf + ((m->held.head + (size_t)i) % m->held.cap) *
                                               m->held.elem);
  *type = e->type;
  *chan = e->chan;
  return 1;
}

void trk_mdl_overrun_hold(trk_model *m)
{
  m->hold_req = 1;
}

int trk_mdl_overrun_cut(trk_model *m, int done)
{
  held_rec e;
  int      n = 0;

  if (!m->cut_wait)
    return -1;
  m->cut_wait = 0;
  m->holding  = 0;
  while (fifo_pop(&m->held, &e)) {
    if (n < done)
      held_apply(m, &e);
    n++;
  }
  overrun(m);
  return n;
}

static void process_block(trk_model *m)
{
  uint64_t B       = m->blk_start;
  int      tic_blk = 0, c, i;

  timed_block(m, B);
  if (m->overrun_req) {
    m->overrun_req = 0;
    overrun(m);
    return;
  }
  if (m->hold_req == 2) {
    m->hold_req = 0;
    m->halted   = 1;
    m->cut_wait = 1;
    m->irq_status |= 1u << 5;
    return;
  }
  if (m->hold_req == 1) {
    m->hold_req = 2;
    m->holding  = 1;
  }

  if (m->tic_armed && m->tic < B) {
    if (m->tic_period)
      m->tic += m->tic_period;
    else
      m->tic_armed = 0;
  }
  tic_blk = m->tic_armed && m->tic >= B && m->tic < B + TRK_BLOCK;

  for (c = 0; c < TRK_CHANNELS; c++) {
    int d;
    for (i = 0; i < 12; i++)
      m->lfsr = trk_lfsr_step(m->lfsr);
    d = (int)(m->lfsr & 0xfffu) - 2048;
    if (is_live(m->ch[c].state))
      slot(m, c, B, d, tic_blk);
  }

  if (tic_blk) {
    loop_set_done(m);
    if (m->tic_period)
      m->tic += m->tic_period;
    else
      m->tic_armed = 0;
  }
  m->blocks++;
}

/* =============================================================================
 * Bank clear, commands and register writes
 * ============================================================================= */
static void bank_clear(trk_model *m)
{
  int c;

  for (c = 0; c < TRK_CHANNELS; c++) {
    trk_chan *ch    = &m->ch[c];
    ch->state       = TRK_ST_IDLE;
    ch->reason      = TRK_RS_NONE;
    ch->outstanding = 0;
    ch->op          = TRK_OP_NONE;
    ch->started     = 0;
  }
  m->tic_armed   = 0;
  m->halted      = 0;
  m->fill        = 0;
  m->blocks      = 0;
  m->overrun_req   = 0;
  m->hold_req      = 0;
  m->holding       = 0;
  m->cut_wait      = 0;
  m->held.head     = 0;
  m->held.count    = 0;
  m->last_accepted = -1;
  m->lfsr          = TRK_LFSR_SEED;
}

static int command(trk_model *m, uint32_t data)
{
  int      op    = (int)(data & 3u);
  int      chan  = (int)((data >> 8) & 63u);
  uint32_t param = m->cmd_param;
  int      len   = (int)((param >> 12) & 7u);
  int      bp    = (int)((param >> 16) & 31u);
  trk_chan *ch;

  if (!m->enable || m->halted || op == TRK_OP_NONE || chan >= TRK_CHANNELS || len > 5 ||
      bp > 19 ||
      (op == TRK_OP_START && (m->cmd_code < TRK_CODE_MIN || m->cmd_code > TRK_CODE_MAX ||
                              m->cmd_frac >= m->cmd_code))) {
    cmd_error(m, 0, chan);
    return 1;
  }

  ch = &m->ch[chan];
  if (ch->outstanding) {
    cmd_error(m, 1, chan);
    return 0;
  }
  if (op == TRK_OP_START && is_live(ch->state)) {
    cmd_error(m, 2, chan);
    return 0;
  }
  if (op == TRK_OP_STOP && !is_live(ch->state)) {
    int was_lost = ch->state == TRK_ST_LOST;
    ch->state    = TRK_ST_IDLE;
    ch->reason   = TRK_RS_NONE;
    if (was_lost)
      state_report(m, chan);
    return 0;
  }
  if (op == TRK_OP_CONFIG && !is_running(ch->state)) {
    cmd_error(m, 2, chan);
    return 0;
  }

  ch->op          = op;
  ch->sample      = ((uint64_t)(m->smp_hi & 0xffffu) << 32) | m->smp_lo;
  ch->outstanding = 1;
  if (op == TRK_OP_STOP)
    return 0;

  ch->len       = len;
  ch->bp        = bp;
  ch->new_pull  = (int)((param >> 24) & 3u);
  ch->new_track = (int)((param >> 28) & 3u);
  if (op == TRK_OP_START) {
    ch->state     = TRK_ST_WAIT;
    ch->reason    = TRK_RS_NONE;
    ch->started   = 0;
    ch->pull_set  = ch->new_pull;
    ch->track_set = ch->new_track;
    ch->carr_word = m->cmd_carr;
    ch->code_word = m->cmd_code;
    ch->carr_real = (double)(int32_t)m->cmd_carr;
    ch->code_real = (double)m->cmd_code;
    ch->frac      = m->cmd_frac;
    ch->g2        = (int)(param & 0x3ffu);
    ch->spacing   = coef_get(m, ch->pull_set).spacing;
    loop_start_state(m, ch);
    row0_write(m, chan);
  }
  return 0;
}

static int mapped(uint32_t addr)
{
  if (addr & 3u)
    return 0;
  return addr <= TRK_R_LOAD || (addr >= TRK_R_CMD_SMP_LO && addr <= TRK_R_CMD) ||
         (addr >= TRK_R_COEF && addr < TRK_R_COEF + 0x80) ||
         (addr >= TRK_R_CHAN_STS && addr < TRK_R_CHAN_STS + 4 * TRK_CHANNELS) ||
         (addr >= TRK_R_MEAS && addr < TRK_R_MEAS + 32 * TRK_CHANNELS);
}

static int write_reg(trk_model *m, uint32_t addr, uint32_t data, int64_t last_count)
{
  static const uint32_t coef_mask[8] = {0xffffffffu, 0xffffffffu, 0xffffffffu, 0x711fffffu,
                                        0x3fffffffu, 0xffffff1fu, 0x0000ffffu, 0u};
  /* A testbench that drives samples the model did not take, or the other way
     round, is out of step with the DUT; say so once rather than per write. */
  if (m->enable && last_count >= 0 && last_count != m->last_accepted && !m->count_warned) {
    fprintf(stderr, "ga_trk_model: write with last_count %lld, model last accepted %lld\n",
            (long long)last_count, (long long)m->last_accepted);
    m->count_warned = 1;
  }
  addr &= 0x3fffu;
  if (!mapped(addr))
    return 1;

  if (addr >= TRK_R_COEF && addr < TRK_R_COEF + 0x80) {
    int set = (int)((addr - TRK_R_COEF) >> 5), word = (int)((addr >> 2) & 7u);
    if (word == 3) {
      int spacing = (int)((data >> 16) & 31u);
      if (spacing < 2 || spacing > 16)
        return 1;
    }
    m->coef[set][word] = data & coef_mask[word];
    return 0;
  }

  switch (addr) {
  case TRK_R_CTRL:
    if ((data & 1u) && !m->enable) {
      m->enable = 1;
      bank_clear(m);
    } else if (!(data & 1u) && m->enable) {
      m->enable = 0;
      bank_clear(m);
    }
    break;
  case TRK_R_IF_WORD:
    m->if_word = data;
    break;
  case TRK_R_TIC_LO:
    m->tic_lo = data;
    break;
  case TRK_R_TIC_HI:
    m->tic_hi = data & 0xffffu;
    if (m->enable) {
      m->tic       = ((uint64_t)m->tic_hi << 32) | m->tic_lo;
      m->tic_armed = 1;
    }
    break;
  case TRK_R_TIC_PERIOD:
    if (data >= 1 && data < TRK_BLOCK)
      return 1;
    m->tic_period = data;
    break;
  case TRK_R_IRQ_STATUS:
    m->irq_status &= ~(data & 0x3fu);
    break;
  case TRK_R_IRQ_ENABLE:
    m->irq_enable = data & 0x3fu;
    break;
  case TRK_R_CMD_ERR:
    m->cmd_err &= ~(data & 0xfu);
    break;
  case TRK_R_RPT_EN_LO:
    m->rpt_en = (m->rpt_en & ~0xffffffffull) | data;
    break;
  case TRK_R_RPT_EN_HI:
    m->rpt_en = (m->rpt_en & 0xffffffffull) | ((uint64_t)(data & 0xffffu) << 32);
    break;
  case TRK_R_CMD_SMP_LO:
    m->smp_lo = data;
    break;
  case TRK_R_CMD_SMP_HI:
    m->smp_hi = data & 0xffffu;
    break;
  case TRK_R_CMD_CARR:
    m->cmd_carr = data;
    break;
  case TRK_R_CMD_CODE:
    m->cmd_code = data;
    break;
  case TRK_R_CMD_FRAC:
    m->cmd_frac = data;
    break;
  case TRK_R_CMD_PARAM:
    m->cmd_param = data & 0x331f73ffu;
    break;
  case TRK_R_CMD:
    return command(m, data);
  default:
    break;
  }
  return 0;
}

/* =============================================================================
 * Samples and outputs
 * ============================================================================= */
void trk_mdl_sample(trk_model *m, int fe_i, int fe_q, uint64_t count)
{
  if (m->timing)
    timed_sample(m, fe_i, fe_q, count);
  if (!m->enable || m->halted)
    return;
  if (m->fill == 0)
    m->blk_start = count;
  m->last_accepted  = (int64_t)count;
  m->blk[m->fill++] = (uint8_t)(((fe_i & 3) << 2) | (fe_q & 3));
  if (m->fill == TRK_BLOCK) {
    m->fill = 0;
    process_block(m);
  }
}

void trk_mdl_overrun(trk_model *m)
{
  m->overrun_req = 1;
}

trk_model *trk_mdl_new(int exact)
{
  trk_model *m = (trk_model *)calloc(1, sizeof(*m));
  int        s;

  if (!m)
    return NULL;
  tables_init();
  m->exact = exact ? 1 : 0;
  fifo_init(&m->reports, sizeof(uint64_t));
  fifo_init(&m->words, sizeof(words_rec));
  fifo_init(&m->sets, sizeof(set_rec));
  fifo_init(&m->ints, sizeof(int_rec));
  fifo_init(&m->held, sizeof(held_rec));
  m->cmd_code   = TRK_CODE_NOM;
  m->trace_chan = -1;
  m->rpt_en     = (1ull << TRK_CHANNELS) - 1u;
  for (s = 0; s < 4; s++)
    m->coef[s][3] = 0;
  bank_clear(m);
  return m;
}

void trk_mdl_free(trk_model *m)
{
  if (!m)
    return;
  timing_free(m);
  fifo_free(&m->reports);
  fifo_free(&m->words);
  fifo_free(&m->sets);
  fifo_free(&m->ints);
  fifo_free(&m->held);
  free(m);
}

int trk_mdl_report_pop(trk_model *m, uint64_t *report_out)
{
  return fifo_pop(&m->reports, report_out);
}

int trk_mdl_words_pop(trk_model *m, int *chan, uint32_t *carr, uint32_t *code)
{
  words_rec w;

  if (!fifo_pop(&m->words, &w))
    return 0;
  *chan = w.chan;
  *carr = w.carr;
  *code = w.code;
  return 1;
}

int trk_mdl_set_pop(trk_model *m, uint32_t *seq, uint64_t *written)
{
  if (!fifo_pop(&m->sets, &m->last_set))
    return 0;
  *seq     = m->last_set.seq;
  *written = m->last_set.written;
  return 1;
}

uint32_t trk_mdl_set_word(trk_model *m, int chan, int word)
{
  if (chan < 0 || chan >= TRK_CHANNELS || word < 0 || word > 7)
    return 0;
  return m->last_set.word[chan][word];
}

uint32_t trk_mdl_status(trk_model *m, int chan)
{
  const trk_chan *ch;

  if (chan < 0 || chan >= TRK_CHANNELS)
    return 0;
  ch = &m->ch[chan];
  return (uint32_t)(ch->state & 7) | ((uint32_t)(ch->reason & 3) << 4) |
         ((uint32_t)(ch->outstanding & 1) << 8);
}

uint32_t trk_mdl_cmd_err(trk_model *m)
{
  return m->cmd_err;
}

uint32_t trk_mdl_irq_status(trk_model *m)
{
  return m->irq_status;
}

uint32_t trk_mdl_seq(trk_model *m)
{
  return m->seq;
}

uint64_t trk_mdl_written(trk_model *m)
{
  return m->written;
}

uint32_t trk_mdl_window(trk_model *m, int chan, int word)
{
  if (chan < 0 || chan >= TRK_CHANNELS || word < 0 || word > 7)
    return 0;
  if ((m->written >> chan) & 1u)
    return m->window[chan][word];
  return word == 1 ? (uint32_t)(m->ch[chan].state & 7) << 16 : 0u;
}

int trk_mdl_blocks(trk_model *m)
{
  return m->blocks;
}

int trk_mdl_int_pop(trk_model *m, int *chan, int *epoch, double sums[6])
{
  int_rec r;
  int     i;

  if (!fifo_pop(&m->ints, &r))
    return 0;
  *chan  = r.chan;
  *epoch = r.epoch;
  for (i = 0; i < 6; i++)
    sums[i] = r.sums[i];
  return 1;
}

void trk_mdl_trace(trk_model *m, int chan, trk_trace_fn fn, void *ctx)
{
  m->trace_chan = chan;
  m->trace_fn   = fn;
  m->trace_ctx  = ctx;
}

/* =============================================================================
 * Register writes while channels run
 * ============================================================================= */
/* The model processes a block when its last sample arrives, while the loop
   engine can still be working on the two blocks before it. A write of
   IF_WORD, RPT_EN or COEF can therefore land between any two updates of those
   blocks (interface datasheet 3.4), and a TIC_HI write before or after the
   TIC check of the block that ended with the last sample. The testbench saves
   the model at a quiet point and marks the write under test. At the next quiet
   point it hands over what the DUT did, every allowed placement of the write
   is replayed from the saved state, and one of them must match exactly.
   Commands in the window are replayed at their writes. A START within 200
   cycles of an IF_WORD or COEF write is replayed with either value. A
   marked CMD write is placed like a TIC_HI write, so a command whose sample
   lies in the block that has just ended can be in time or too late
   (interface datasheet 5.5). */
enum { TIMED_NONE = 0, TIMED_UPDATE, TIMED_BLOCK };

/* A COEF write is applied within 200 cycles, so within 200 samples at most */
#define COEF_APPLY_SAMPLES 256

typedef struct {
  int      write, fe_i, fe_q;
  uint32_t addr, data;
  int64_t  last;
  uint64_t count;
} rec_event;

struct trk_timing {
  trk_model  base;
  rec_event *ev;
  size_t     n, cap;

  /* write under test, its old value, and the command next to it */
  int      kind, marked, block_free, last_block, next_block;
  size_t   at;
  long     k_lo, k_hi, near_at;
  uint32_t addr, data, old;

  /* what the DUT did */
  words_rec *words;
  size_t     n_words, cap_words;
  uint64_t  *reports;
  size_t     n_reports, cap_reports;
  uint32_t   status[TRK_CHANNELS], cmd_err, seq;
  uint64_t   written;
  uint32_t   set_word[TRK_CHANNELS][8];
};

static char timing_note[512];

static void *grow(void *buf, size_t *cap, size_t n, size_t elem)
{
  void *p;

  if (n < *cap)
    return buf;
  *cap = *cap ? 2 * *cap : 1024;
  p    = realloc(buf, *cap * elem);
  if (!p) {
    fprintf(stderr, "ga_trk_model: out of memory\n");
    exit(2);
  }
  return p;
}

static int timed_reg(uint32_t addr)
{
  return addr == TRK_R_IF_WORD || addr == TRK_R_RPT_EN_LO || addr == TRK_R_RPT_EN_HI ||
         addr == TRK_R_TIC_HI || (addr >= TRK_R_COEF && addr < TRK_R_COEF + 0x80);
}

/* The register a command reads when the loop engine takes it: IF_WORD and
   the COEF words (a START takes the spacing of its pull-in set). */
static uint32_t *cmd_target(trk_model *m, uint32_t addr)
{
  if (addr == TRK_R_IF_WORD)
    return &m->if_word;
  if (addr >= TRK_R_COEF && addr < TRK_R_COEF + 0x80)
    return &m->coef[(addr - TRK_R_COEF) >> 5][(addr >> 2) & 7u];
  return NULL;
}

static void timing_release(trk_timing *t)
{
  if (!t)
    return;
  free(t->ev);
  free(t->words);
  free(t->reports);
  free(t);
}

static void timing_free(trk_model *m)
{
  timing_release(m->timing);
  m->timing = NULL;
}

static void timed_fire(trk_model *m)
{
  m->trig_done = 1;
  write_reg(m, m->trig_addr, m->trig_data, -1);
}

static void timed_update(trk_model *m)
{
  if (m->trig_kind == TIMED_UPDATE && !m->trig_done && m->int_count == m->trig_int) {
    if (m->blocks > m->trig_last_block)
      m->trig_bad = 1;
    timed_fire(m);
  }
  m->int_count++;
}

static void timed_block(trk_model *m, uint64_t start)
{
  int b = m->blocks;

  if (m->trig_kind == TIMED_BLOCK && !m->trig_done && b == m->trig_block)
    timed_fire(m);
  m->blk_int[b & 3]   = m->int_count;
  m->blk_first[b & 3] = start;
}

static void timed_sample(trk_model *m, int fe_i, int fe_q, uint64_t count)
{
  trk_timing *t = m->timing;
  rec_event  *e;

  t->ev = (rec_event *)grow(t->ev, &t->cap, t->n, sizeof(rec_event));
  e     = &t->ev[t->n++];
  memset(e, 0, sizeof(*e));
  e->fe_i  = fe_i;
  e->fe_q  = fe_q;
  e->count = count;
}

/* Range of the write under test. nb is the block of the sample after the
   last one before the write, which is always handed over after the write. */
static void timed_mark(trk_model *m, trk_timing *t, uint32_t addr, uint32_t data,
                       int64_t last_count)
{
  int      first = t->base.blocks, cur = m->blocks, nb, b;
  uint64_t end;

  t->marked = 1;
  t->at     = t->n - 1;
  t->addr   = addr;
  t->data   = data;
  t->old    = cmd_target(m, addr) ? *cmd_target(m, addr) : 0u;

  nb = cur;
  if (last_count >= 0 && m->last_accepted > last_count && m->fill == 0 && cur > first)
    nb = cur - 1;
  t->next_block = nb;

  if (addr == TRK_R_TIC_HI || addr == TRK_R_CMD) {
    t->kind       = TIMED_BLOCK;
    t->block_free = 0;
    if (last_count >= 0 && nb - 1 >= first) {
      end           = m->blk_first[(nb - 1) & 3] + TRK_BLOCK - 1;
      t->block_free = end + 1 >= (uint64_t)last_count;
    }
    return;
  }

  t->kind       = TIMED_UPDATE;
  t->last_block = nb - 1;
  b             = nb - 2 < first ? first : nb - 2;
  t->k_lo       = b < cur ? m->blk_int[b & 3] : m->int_count;
  t->k_hi       = nb < cur ? m->blk_int[nb & 3] : m->int_count;
  if (last_count < 0)
    t->k_lo = t->k_hi;

  if (addr >= TRK_R_COEF && last_count >= 0) {
    if (nb < cur)
      end = m->blk_first[nb & 3] + TRK_BLOCK - 1;
    else if (m->fill > 0)
      end = m->blk_start + TRK_BLOCK - 1;
    else
      end = (uint64_t)last_count + TRK_BLOCK;
    if (end <= (uint64_t)last_count + COEF_APPLY_SAMPLES)
      t->last_block = nb;
  }
}

int trk_mdl_write(trk_model *m, uint32_t addr, uint32_t data, int64_t last_count)
{
  trk_timing *t = m->timing;
  uint32_t    a = addr & 0x3fffu;

  if (t) {
    rec_event *e;
    t->ev = (rec_event *)grow(t->ev, &t->cap, t->n, sizeof(rec_event));
    e     = &t->ev[t->n++];
    memset(e, 0, sizeof(*e));
    e->write = 1;
    e->addr  = a;
    e->data  = data;
    e->last  = last_count;
    if (m->mark && !t->marked && (m->mark == 2 ? a == TRK_R_CMD : timed_reg(a)) && mapped(a)) {
      m->mark = 0;
      timed_mark(m, t, a, data, last_count);
    }
    if (m->near_next && a == TRK_R_CMD) {
      m->near_next = 0;
      t->near_at   = (long)(t->n - 1);
    }
  }
  return write_reg(m, addr, data, last_count);
}

void trk_mdl_save(trk_model *m)
{
  trk_timing *t;

  timing_free(m);
  t = (trk_timing *)calloc(1, sizeof(*t));
  if (!t) {
    fprintf(stderr, "ga_trk_model: out of memory\n");
    exit(2);
  }
  t->base          = *m;
  t->base.timing   = NULL;
  t->base.trace_fn = NULL;
  fifo_init(&t->base.reports, sizeof(uint64_t));
  fifo_init(&t->base.words, sizeof(words_rec));
  fifo_init(&t->base.sets, sizeof(set_rec));
  fifo_init(&t->base.ints, sizeof(int_rec));
  fifo_init(&t->base.held, sizeof(held_rec));
  t->near_at   = -1;
  m->timing    = t;
  m->mark      = 0;
  m->near_next = 0;
}

void trk_mdl_mark(trk_model *m)
{
  m->mark = 1;
}

void trk_mdl_mark_cmd(trk_model *m)
{
  m->mark = 2;
}

void trk_mdl_near(trk_model *m)
{
  m->near_next = 1;
}

/* -----------------------------------------------------------------------------
 * What the DUT did
 * ----------------------------------------------------------------------------- */
void trk_mdl_seen_words(trk_model *m, int chan, uint32_t carr, uint32_t code)
{
  trk_timing *t = m->timing;

  if (!t)
    return;
  t->words = (words_rec *)grow(t->words, &t->cap_words, t->n_words, sizeof(words_rec));
  t->words[t->n_words].chan = chan;
  t->words[t->n_words].carr = carr;
  t->words[t->n_words].code = code;
  t->n_words++;
}

void trk_mdl_seen_report(trk_model *m, uint64_t report_word)
{
  trk_timing *t = m->timing;

  if (!t)
    return;
  t->reports = (uint64_t *)grow(t->reports, &t->cap_reports, t->n_reports, sizeof(uint64_t));
  t->reports[t->n_reports++] = report_word;
}

void trk_mdl_seen_status(trk_model *m, int chan, uint32_t value)
{
  if (!m->timing)
    return;
  if (chan < 0)
    m->timing->cmd_err = value;
  else if (chan < TRK_CHANNELS)
    m->timing->status[chan] = value;
}

void trk_mdl_seen_set(trk_model *m, uint32_t seq, uint64_t written)
{
  if (!m->timing)
    return;
  m->timing->seq     = seq;
  m->timing->written = written;
}

void trk_mdl_seen_set_word(trk_model *m, int chan, int word, uint32_t value)
{
  if (m->timing && chan >= 0 && chan < TRK_CHANNELS && word >= 0 && word < 8)
    m->timing->set_word[chan][word] = value;
}

/* -----------------------------------------------------------------------------
 * Replay and choice
 * ----------------------------------------------------------------------------- */
/* A command sees the write under test in the order of the two writes, and
   the command within 200 cycles of it sees either value (interface
   datasheet 3.4). The register is set for the command alone, because the
   updates take the write at their own placement. */
static void replay_cmd(trk_model *r, const trk_timing *t, const rec_event *e, size_t i,
                       int swap)
{
  uint32_t *p = cmd_target(r, t->addr);
  uint32_t  keep;
  int       see_new;

  if (!p) {
    write_reg(r, e->addr, e->data, -1);
    return;
  }
  keep    = *p;
  see_new = (t->at < i) != (swap && (long)i == t->near_at);
  if (see_new)
    write_reg(r, t->addr, t->data, -1);
  else
    *p = t->old;
  write_reg(r, e->addr, e->data, -1);
  *p = keep;
}

static trk_model *replay(const trk_timing *t, long k, int block, int swap)
{
  trk_model *r = (trk_model *)malloc(sizeof(*r));
  size_t     i;

  if (!r) {
    fprintf(stderr, "ga_trk_model: out of memory\n");
    exit(2);
  }
  *r = t->base;
  fifo_init(&r->reports, sizeof(uint64_t));
  fifo_init(&r->words, sizeof(words_rec));
  fifo_init(&r->sets, sizeof(set_rec));
  fifo_init(&r->ints, sizeof(int_rec));
  fifo_init(&r->held, sizeof(held_rec));
  r->trig_kind       = t->marked ? t->kind : TIMED_NONE;
  r->trig_int        = k;
  r->trig_block      = block;
  r->trig_last_block = t->last_block;
  r->trig_done       = 0;
  r->trig_bad        = 0;
  r->trig_addr       = t->addr;
  r->trig_data       = t->data;

  for (i = 0; i < t->n; i++) {
    const rec_event *e = &t->ev[i];
    if (!e->write) {
      trk_mdl_sample(r, e->fe_i, e->fe_q, e->count);
    } else if (t->marked && e->addr == TRK_R_CMD && i != t->at) {
      replay_cmd(r, t, e, i, swap);
    } else if (!t->marked || i != t->at) {
      write_reg(r, e->addr, e->data, -1);
    } else if (!r->trig_done) {
      if (t->kind == TIMED_UPDATE && r->int_count < k)
        continue;
      if (t->kind == TIMED_UPDATE && r->int_count > k)
        r->trig_bad = 1;
      timed_fire(r);
    }
  }
  if (t->marked && !r->trig_done)
    r->trig_bad = 1;
  r->trig_kind = TIMED_NONE;
  return r;
}

static void replay_free(trk_model *r)
{
  fifo_free(&r->reports);
  fifo_free(&r->words);
  fifo_free(&r->sets);
  fifo_free(&r->ints);
  fifo_free(&r->held);
  free(r);
}

/* Compares a replay with the DUT; the first difference goes into why. */
static int replay_check(const trk_timing *t, trk_model *r, char *why, size_t len)
{
  words_rec w;
  uint64_t  rep;
  size_t    n = 0;
  int       c, k;

  {
    size_t     pos[TRK_CHANNELS];
    words_rec *made  = NULL;
    size_t     cap   = 0;
    size_t     count = 0;
    memset(pos, 0, sizeof(pos));
    while (fifo_pop(&r->words, &w)) {
      made          = (words_rec *)grow(made, &cap, count, sizeof(words_rec));
      made[count++] = w;
    }
    for (c = 0; c < TRK_CHANNELS; c++) {
      size_t a = 0, b = 0;
      for (;;) {
        while (a < count && made[a].chan != c)
          a++;
        while (b < t->n_words && t->words[b].chan != c)
          b++;
        if (a == count && b == t->n_words)
          break;
        if (a == count || b == t->n_words || made[a].carr != t->words[b].carr ||
            made[a].code != t->words[b].code) {
          snprintf(why, len, "channel %d NCO word pair %zu: model %s 0x%08x 0x%08x, DUT %s 0x%08x 0x%08x",
                   c, pos[c], a == count ? "none" : "", a == count ? 0 : made[a].carr,
                   a == count ? 0 : made[a].code, b == t->n_words ? "none" : "",
                   b == t->n_words ? 0 : t->words[b].carr, b == t->n_words ? 0 : t->words[b].code);
          free(made);
          return 0;
        }
        pos[c]++;
        a++;
        b++;
      }
    }
    free(made);
  }

  while (fifo_pop(&r->reports, &rep)) {
    if (n >= t->n_reports || rep != t->reports[n]) {
      snprintf(why, len, "report %zu: model 0x%016llx, DUT 0x%016llx", n, (unsigned long long)rep,
               n < t->n_reports ? (unsigned long long)t->reports[n] : 0ull);
      return 0;
    }
    n++;
  }
  if (n != t->n_reports) {
    snprintf(why, len, "DUT made %zu reports, model %zu", t->n_reports, n);
    return 0;
  }

  for (c = 0; c < TRK_CHANNELS; c++)
    if (trk_mdl_status(r, c) != t->status[c]) {
      snprintf(why, len, "CHAN_STATUS %d: model 0x%03x, DUT 0x%03x", c, trk_mdl_status(r, c),
               t->status[c]);
      return 0;
    }
  if (r->cmd_err != t->cmd_err) {
    snprintf(why, len, "CMD_ERR: model 0x%x, DUT 0x%x", r->cmd_err, t->cmd_err);
    return 0;
  }

  while (fifo_pop(&r->sets, &r->last_set))
    ;
  if (r->seq != t->seq) {
    snprintf(why, len, "SEQ: model %u, DUT %u", r->seq, t->seq);
    return 0;
  }
  if (t->seq != t->base.seq) {
    if (r->last_set.written != t->written) {
      snprintf(why, len, "written vector: model 0x%012llx, DUT 0x%012llx",
               (unsigned long long)r->last_set.written, (unsigned long long)t->written);
      return 0;
    }
    for (c = 0; c < TRK_CHANNELS; c++)
      for (k = 0; k < 8; k++) {
        uint32_t want = r->last_set.word[c][k];
        if (!((t->written >> c) & 1u))
          want = k == 1 ? (uint32_t)(r->ch[c].state & 7) << 16 : 0u;
        if (want != t->set_word[c][k]) {
          snprintf(why, len, "set %u channel %d word %d: model 0x%08x, DUT 0x%08x", t->seq, c, k,
                   want, t->set_word[c][k]);
          return 0;
        }
      }
  }
  return 1;
}

static void install(trk_model *m, trk_model *r)
{
  fifo         q[5];
  int          chan = m->trace_chan;
  trk_trace_fn fn   = m->trace_fn;
  void        *ctx  = m->trace_ctx;
  int          i;

  q[0] = m->reports;
  q[1] = m->words;
  q[2] = m->sets;
  q[3] = m->ints;
  q[4] = m->held;
  for (i = 0; i < 5; i++)
    q[i].head = q[i].count = 0;
  fifo_free(&r->reports);
  fifo_free(&r->words);
  fifo_free(&r->sets);
  fifo_free(&r->ints);
  fifo_free(&r->held);

  *m            = *r;
  m->reports    = q[0];
  m->words      = q[1];
  m->sets       = q[2];
  m->ints       = q[3];
  m->held       = q[4];
  m->trace_chan = chan;
  m->trace_fn   = fn;
  m->trace_ctx  = ctx;
  m->timing     = NULL;
  m->mark       = 0;
  free(r);
}

/* Every allowed placement of the marked write is replayed. The installed
   state is the first match, or the placement the model used if none
   matches, so that the test can go on. Returns the number of matches. */
int trk_mdl_resolve(trk_model *m, int *tried, int *matched)
{
  trk_timing *t = m->timing;
  trk_model  *keep = NULL, *natural = NULL;
  char        why[256] = "", natural_why[256] = "";
  long        k, k_first, k_last;
  int         b, b_first, b_last, v, v_last, chosen = -1, index = 0;

  *tried   = 0;
  *matched = 0;
  if (!t) {
    snprintf(timing_note, sizeof(timing_note), "no saved state");
    return 0;
  }
  m->timing = NULL;

  k_first = k_last = 0;
  b_first = b_last = -1;
  if (t->marked && t->kind == TIMED_UPDATE) {
    k_first = t->k_lo;
    k_last  = t->k_hi + (t->last_block == t->next_block ? 64 : 0);
  } else if (t->marked) {
    b_first = t->block_free ? t->next_block - 1 : t->next_block;
    b_last  = t->next_block;
  }

  v_last = t->marked && t->near_at >= 0 ? 1 : 0;

  for (k = k_first; k <= k_last; k++)
    for (b = b_first; b <= b_last; b++)
      for (v = 0; v <= v_last; v++) {
        trk_model *r = replay(t, k, b, v);
        int        is_natural, ok;
        if (r->trig_bad) {
          replay_free(r);
          continue;
        }
        is_natural = v == 0 && (t->kind == TIMED_BLOCK ? b == t->next_block : k == t->k_hi);
        ok         = replay_check(t, r, why, sizeof(why));
        (*tried)++;
        if (ok) {
          (*matched)++;
          if (!keep) {
            keep   = r;
            chosen = index;
            r      = NULL;
          }
        }
        if (r && is_natural && !natural) {
          natural = r;
          memcpy(natural_why, why, sizeof(why));
          r = NULL;
        }
        if (r)
          replay_free(r);
        index++;
      }

  if (keep) {
    snprintf(timing_note, sizeof(timing_note),
             "write 0x%03x: %d placements, %d match, placement %d taken", t->addr, *tried,
             *matched, chosen);
    if (natural)
      replay_free(natural);
    install(m, keep);
  } else if (natural) {
    snprintf(timing_note, sizeof(timing_note),
             "write 0x%03x: none of %d placements matches, as placed by the model %s", t->addr,
             *tried, natural_why);
    install(m, natural);
  } else {
    snprintf(timing_note, sizeof(timing_note), "write 0x%03x: no placement could be replayed",
             t->addr);
  }
  timing_release(t);
  return *matched;
}

const char *trk_mdl_timing_note(trk_model *m)
{
  (void)m;
  return timing_note;
}
