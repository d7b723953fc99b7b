/* =============================================================================
 * ga_trk_model_dpi.c : DPI-C layer of the tracking model and generator
 * ============================================================================= */
#include <stdint.h>

#include "ga_trk_model.h"
#include "ga_trk_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Bank model
 * ============================================================================= */
void *trk_model_new(int exact)
{
  return trk_mdl_new(exact);
}

void trk_model_free(void *m)
{
  trk_mdl_free((trk_model *)m);
}

int trk_model_write(void *m, int addr, unsigned int data, long long last_count)
{
  return trk_mdl_write((trk_model *)m, (uint32_t)addr, data, last_count);
}

void trk_model_sample(void *m, int fe_i, int fe_q, unsigned long long count)
{
  trk_mdl_sample((trk_model *)m, fe_i, fe_q, count);
}

void trk_model_overrun(void *m)
{
  trk_mdl_overrun((trk_model *)m);
}

void trk_model_overrun_hold(void *m)
{
  trk_mdl_overrun_hold((trk_model *)m);
}

int trk_model_overrun_cut(void *m, int done)
{
  return trk_mdl_overrun_cut((trk_model *)m, done);
}

int trk_model_hold_cut(void *m, int done)
{
  return trk_mdl_hold_cut((trk_model *)m, done);
}

int trk_model_overrun_prefix(void *m, int ints, unsigned long long snaps, int *next_type)
{
  int t = -1, n = trk_mdl_overrun_prefix((trk_model *)m, ints, snaps, &t);

  *next_type = t;
  return n;
}

int trk_model_held_entry(void *m, int i, int *type, int *chan)
{
  int t = -1, c = -1, ok = trk_mdl_held_entry((trk_model *)m, i, &t, &c);

  *type = t;
  *chan = c;
  return ok;
}

int trk_model_report_pop(void *m, unsigned long long *report)
{
  uint64_t r = 0;
  int      ok = trk_mdl_report_pop((trk_model *)m, &r);

  *report = r;
  return ok;
}

int trk_model_words_pop(void *m, int *chan, unsigned int *carr, unsigned int *code)
{
  uint32_t carr_word = 0, code_word = 0;
  int      c = 0, ok = trk_mdl_words_pop((trk_model *)m, &c, &carr_word, &code_word);

  *chan = c;
  *carr = carr_word;
  *code = code_word;
  return ok;
}

int trk_model_set_pop(void *m, unsigned int *seq, unsigned long long *written)
{
  uint32_t s = 0;
  uint64_t w = 0;
  int      ok = trk_mdl_set_pop((trk_model *)m, &s, &w);

  *seq     = s;
  *written = w;
  return ok;
}

unsigned int trk_model_set_word(void *m, int chan, int word)
{
  return trk_mdl_set_word((trk_model *)m, chan, word);
}

unsigned int trk_model_status(void *m, int chan)
{
  return trk_mdl_status((trk_model *)m, chan);
}

unsigned int trk_model_cmd_err(void *m)
{
  return trk_mdl_cmd_err((trk_model *)m);
}

int trk_model_blocks(void *m)
{
  return trk_mdl_blocks((trk_model *)m);
}

unsigned int trk_model_irq_status(void *m)
{
  return trk_mdl_irq_status((trk_model *)m);
}

unsigned int trk_model_seq(void *m)
{
  return trk_mdl_seq((trk_model *)m);
}

unsigned long long trk_model_written(void *m)
{
  return trk_mdl_written((trk_model *)m);
}

unsigned int trk_model_window(void *m, int chan, int word)
{
  return trk_mdl_window((trk_model *)m, chan, word);
}

/* ID from the software header, not from the RTL's own constants */
unsigned int trk_sw_id(void)
{
  return GA_TRK_ID_VALUE;
}

int trk_model_int_pop(void *m, int *chan, int *epoch, double *ie, double *qe, double *ip,
                      double *qp, double *il, double *ql)
{
  double sums[6] = {0, 0, 0, 0, 0, 0};
  int    c = 0, e = 0, ok = trk_mdl_int_pop((trk_model *)m, &c, &e, sums);

  *chan  = c;
  *epoch = e;
  *ie    = sums[0];
  *qe    = sums[1];
  *ip    = sums[2];
  *qp    = sums[3];
  *il    = sums[4];
  *ql    = sums[5];
  return ok;
}

/* =============================================================================
 * Register writes while channels run
 * ============================================================================= */
void trk_model_save(void *m)
{
  trk_mdl_save((trk_model *)m);
}

void trk_model_mark(void *m)
{
  trk_mdl_mark((trk_model *)m);
}

void trk_model_mark_cmd(void *m)
{
  trk_mdl_mark_cmd((trk_model *)m);
}

void trk_model_near(void *m)
{
  trk_mdl_near((trk_model *)m);
}

void trk_model_seen_words(void *m, int chan, unsigned int carr, unsigned int code)
{
  trk_mdl_seen_words((trk_model *)m, chan, carr, code);
}

void trk_model_seen_report(void *m, unsigned long long report_word)
{
  trk_mdl_seen_report((trk_model *)m, report_word);
}

void trk_model_seen_status(void *m, int chan, unsigned int value)
{
  trk_mdl_seen_status((trk_model *)m, chan, value);
}

void trk_model_seen_set(void *m, unsigned int seq, unsigned long long written)
{
  trk_mdl_seen_set((trk_model *)m, seq, written);
}

void trk_model_seen_set_word(void *m, int chan, int word, unsigned int value)
{
  trk_mdl_seen_set_word((trk_model *)m, chan, word, value);
}

int trk_model_resolve(void *m, int *tried, int *matched)
{
  return trk_mdl_resolve((trk_model *)m, tried, matched);
}

const char *trk_model_timing_note(void *m)
{
  return trk_mdl_timing_note((trk_model *)m);
}

/* =============================================================================
 * Signal generator
 * ============================================================================= */
void *trk_sig_new(unsigned long long seed, double if_hz)
{
  return trk_gen_new(seed, if_hz);
}

void trk_sig_free(void *g)
{
  trk_gen_free((trk_siggen *)g);
}

int trk_sig_add(void *g, int prn, double cn0_dbhz, double doppler_hz, double doppler_rate_hz_s,
                double code_chips, double carr_cycles, int nav, int bit_offset_ms)
{
  return trk_gen_add((trk_siggen *)g, prn, cn0_dbhz, doppler_hz, doppler_rate_hz_s, code_chips,
                     carr_cycles, nav, bit_offset_ms);
}

void trk_sig_noise(void *g, int on)
{
  trk_gen_noise((trk_siggen *)g, on);
}

void trk_sig_next(void *g, int *fe_i, int *fe_q)
{
  trk_gen_next((trk_siggen *)g, fe_i, fe_q);
}

void trk_sig_off(void *g, int k)
{
  trk_gen_off((trk_siggen *)g, k);
}

void trk_sig_start(void *g, int k, unsigned long long n_min, double dopp_err_hz,
                   double code_err_chips, unsigned long long *n_start, unsigned int *frac,
                   unsigned int *carr_word, unsigned int *code_word, int *g2)
{
  uint64_t n = 0;
  uint32_t f = 0, carr = 0, code = 0;
  int      g2_init = 0;

  trk_gen_start((trk_siggen *)g, k, n_min, dopp_err_hz, code_err_chips, &n, &f, &carr, &code,
                &g2_init);
  *n_start   = n;
  *frac      = f;
  *carr_word = carr;
  *code_word = code;
  *g2        = g2_init;
}

void trk_sig_truth(void *g, int k, unsigned long long n, double *code_chips,
                   double *carr_cycles, double *doppler_hz)
{
  trk_gen_truth((trk_siggen *)g, k, n, code_chips, carr_cycles, doppler_hz);
}

#ifdef __cplusplus
}
#endif
