/* =============================================================================
 * ga_model_dpi.c : DPI-C layer of the model and generator
 * ============================================================================= */
#include <stdio.h>

#include "svdpi.h"
#include "ga_model.h"

/* Verilator compiles this file as C++, so the imports keep C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

static ga_model  model;
static ga_siggen gen;
static int       model_ready;

static ga_model *mdl(void)
{
  if (!model_ready) {
    ga_model_init(&model);
    model_ready = 1;
  }
  return &model;
}

static int pack16(ga_point p)
{
  return (int)(((uint32_t)(p.im & 0xffff) << 16) | (uint32_t)(p.re & 0xffff));
}

static int pass_known(int pass)
{
  return (pass >= 0 && pass <= GA_PASS_P20) ||
         (pass >= GA_PASS_CODE_LOAD && pass <= GA_PASS_CODE_LAST);
}

/* =============================================================================
 * Signal generator
 * ============================================================================= */
void ga_sig_init(int seed, double if_hz, double noise_sigma)
{
  ga_siggen_init(&gen, seed, if_hz, noise_sigma);
}

void ga_sig_add(int g2_init, double doppler_hz, double code_phase_samples,
                double cn0_dbhz, int nav_flip_ms)
{
  if (ga_siggen_add(&gen, g2_init, doppler_hz, code_phase_samples, cn0_dbhz,
                    nav_flip_ms) != 0)
    fprintf(stderr, "ga_sig_add: more than %d satellites, ignored\n", GA_SIG_SATS);
}

int ga_sig_next(void)
{
  return ga_siggen_next(&gen);
}

/* =============================================================================
 * Chain
 * ============================================================================= */
void ga_mdl_reset(void)
{
  ga_model_reset(mdl());
}

void ga_mdl_fe_config(int if_step, int osc_offset, int dec_step, int quant_thresh)
{
  ga_model_fe_config(mdl(), (uint32_t)if_step, (uint32_t)osc_offset,
                     (uint32_t)dec_step, (uint32_t)quant_thresh);
}

void ga_mdl_set_fe_mode(int mode)
{
  mdl()->fe_mode = mode ? GA_MODE_DOUBLE : GA_MODE_EXACT;
}

void ga_mdl_capture_begin(int len_ms)
{
  ga_model_capture_begin(mdl(), len_ms);
}

void ga_mdl_port_sample(int fe_iq)
{
  ga_model_port_sample(mdl(), fe_iq);
}

int ga_mdl_capture_done(void)
{
  ga_model *m = mdl();
  return !m->cap_running && m->cap_len > 0;
}

int ga_mdl_cap_sample(int s)
{
  return ga_model_cap_sample(mdl(), s);
}

int ga_mdl_cap_count(void)
{
  return mdl()->cap_count;
}

int ga_mdl_cap_len(void)
{
  return mdl()->cap_len;
}

void ga_mdl_cap_write(int s, int nibble)
{
  ga_model_cap_write(mdl(), s, nibble);
}

void ga_mdl_cap_set_len(int len_ms)
{
  ga_model_cap_set_len(mdl(), len_ms);
}

int ga_mdl_replay_point(int freq, int ms, int n)
{
  static ga_point x[GA_N];

  if (ms < 0 || ms >= GA_CAP_MS_MAX || n < 0 || n >= GA_N)
    return 0;
  ga_replay_exact(mdl(), (uint32_t)freq, ms, x);
  return pack16(x[n]);
}

int ga_mdl_job(int mode, int g2_init, int dopp, int bins, int len_ms, int thresh)
{
  return ga_model_job(mdl(), mode ? GA_MODE_DOUBLE : GA_MODE_EXACT, g2_init,
                      (uint32_t)dopp, bins, len_ms, thresh);
}

void ga_mdl_result(int *detect, int *bin, int *phase, int *peak1, int *peak2,
                   int *exp)
{
  const ga_result *r = &mdl()->result;
  *detect = r->detect;
  *bin    = r->bin;
  *phase  = r->phase;
  *peak1  = r->peak1;
  *peak2  = r->peak2;
  *exp    = r->exp;
}

void ga_mdl_result_real(double *peak1, double *peak2, double *noise_mean)
{
  const ga_result *r = &mdl()->result;
  *peak1      = r->peak1_real;
  *peak2      = r->peak2_real;
  *noise_mean = r->noise_real;
}

void ga_mdl_bin_result(int bin, int *phase, int *peak1, int *peak2, int *exp)
{
  const ga_bin_result *r;

  if (bin < 0 || bin >= GA_BIN_MAX) {
    *phase = *peak1 = *peak2 = *exp = -1;
    return;
  }
  r      = &mdl()->bins[bin];
  *phase = r->phase;
  *peak1 = r->peak1;
  *peak2 = r->peak2;
  *exp   = r->exp;
}

int ga_mdl_cell_exp(int bin, int ms)
{
  if (bin < 0 || bin >= GA_BIN_MAX || ms < 0 || ms >= GA_CAP_MS_MAX)
    return -1;
  return mdl()->cell_exp[bin][ms];
}

void ga_mdl_keep_acc(int on)
{
  if (ga_model_keep_acc(mdl(), on) != 0)
    fprintf(stderr, "ga_mdl_keep_acc: out of memory\n");
}

int ga_mdl_acc_word(int bin, int ms, int idx)
{
  ga_model *m = mdl();

  if (!m->acc_keep_valid || bin < 0 || bin >= GA_BIN_MAX || ms < 0 ||
      ms >= GA_CAP_MS_MAX || idx < 0 || idx >= GA_N)
    return -1;
  return (int)m->acc_keep[((size_t)bin * GA_CAP_MS_MAX + ms) * GA_N + idx];
}

int ga_mdl_acc_exp(int bin, int ms)
{
  ga_model *m = mdl();

  if (!m->acc_keep_valid || bin < 0 || bin >= GA_BIN_MAX || ms < 0 ||
      ms >= GA_CAP_MS_MAX)
    return -1;
  return m->acc_keep_exp[bin][ms];
}

void ga_mdl_corr_real(int freq, int ms, int g2_init)
{
  if (ms >= 0 && ms < GA_CAP_MS_MAX)
    ga_model_corr_cell_double(mdl(), (uint32_t)freq, ms, g2_init & 0x3ff);
}

void ga_mdl_corr_real_point(int n, double *re, double *im)
{
  ga_model *m = mdl();

  if (n < 0 || n >= GA_N) {
    *re = *im = 0.0;
    return;
  }
  *re = m->corr_re[n];
  *im = m->corr_im[n];
}

/* =============================================================================
 * Gold code
 * ============================================================================= */
int ga_mdl_g2_for_prn(int prn)
{
  return ga_g2_for_prn(prn);
}

int ga_mdl_code_chip(int g2_init, int chip)
{
  return ga_code_chip(g2_init & 0x3ff, chip);
}

/* =============================================================================
 * Transform, bit-exact
 * ============================================================================= */
void ga_mdl_fft_set_input(int n, int re, int im)
{
  ga_model *m = mdl();

  if (n < 0 || n >= GA_N)
    return;
  m->fft_in[n].re = re;
  m->fft_in[n].im = im;
}

void ga_mdl_fft_set_cs(int p, int re, int im)
{
  ga_model *m = mdl();

  if (p < 0 || p >= GA_N)
    return;
  m->cs[p].re = re;
  m->cs[p].im = im;
  m->cs_exp   = 0;
}

void ga_mdl_fft_corr(void)
{
  ga_model *m = mdl();
  ga_point  out[GA_N];
  int       pass;

  m->corr_exp = m->cs_exp + ga_corr_program(m->fft_in, m->cs, out, m->pass_out,
                                            m->pass_shift);
  for (pass = 0; pass <= GA_PASS_P20; pass++)
    m->pass_valid[pass] = 1;
}

void ga_mdl_code_program(int g2_init)
{
  ga_model *m = mdl();
  int       pass;

  m->cs_exp = ga_code_program(g2_init & 0x3ff, m->cs, m->pass_out, m->pass_shift);
  for (pass = GA_PASS_CODE_LOAD; pass <= GA_PASS_CODE_LAST; pass++)
    m->pass_valid[pass] = 1;
}

int ga_mdl_fft_shift(int pass)
{
  ga_model *m = mdl();

  if (!pass_known(pass) || !m->pass_valid[pass])
    return -1;
  return m->pass_shift[pass];
}

int ga_mdl_fft_point(int pass, int p)
{
  ga_model *m = mdl();

  if (!pass_known(pass) || p < 0 || p >= GA_N)
    return 0;
  return pack16(m->pass_out[pass][p]);
}

int ga_mdl_fft_exp(void)
{
  return mdl()->corr_exp;
}

int ga_mdl_code_cs(int p)
{
  ga_model *m = mdl();

  if (p < 0 || p >= GA_N)
    return 0;
  return (int)(((uint32_t)(m->cs[p].im & 0xfff) << 12) | (uint32_t)(m->cs[p].re & 0xfff));
}

int ga_mdl_code_exp(void)
{
  return mdl()->cs_exp;
}

/* =============================================================================
 * Code program on chips set one by one
 * ============================================================================= */
static uint8_t chip_bits[GA_N];

void ga_mdl_code_chip_set(int n, int bit)
{
  if (n >= 0 && n < GA_N)
    chip_bits[n] = bit ? 1 : 0;
}

int ga_mdl_code_program_chips(void)
{
  ga_model *m = mdl();
  int       clips, pass;

  m->cs_exp = ga_code_program_bits(chip_bits, m->cs, m->pass_out, m->pass_shift, &clips);
  for (pass = GA_PASS_CODE_LOAD; pass <= GA_PASS_CODE_LAST; pass++)
    m->pass_valid[pass] = 1;
  return clips;
}

/* =============================================================================
 * Peak search on accumulator words set one by one
 * ============================================================================= */
static uint32_t peak_acc[GA_BIN_MAX][GA_N];
static int      peak_exp[GA_BIN_MAX];

void ga_mdl_peak_word(int bin, int n, int word)
{
  if (bin >= 0 && bin < GA_BIN_MAX && n >= 0 && n < GA_N)
    peak_acc[bin][n] = (uint32_t)word & 0x3ffffu;
}

void ga_mdl_peak_exp(int bin, int exp)
{
  if (bin >= 0 && bin < GA_BIN_MAX)
    peak_exp[bin] = exp;
}

/* Best bin and detection as a bit-exact job takes them from its bins */
void ga_mdl_peak_search(int bins, int thresh, int *detect, int *bin, int *phase,
                        int *peak1, int *peak2, int *exp)
{
  ga_bin_result r[GA_BIN_MAX];
  int           k, best = 0;

  if (bins < 1 || bins > GA_BIN_MAX) {
    *detect = *bin = *phase = *peak1 = *peak2 = *exp = -1;
    return;
  }
  for (k = 0; k < bins; k++) {
    ga_scan_exact(peak_acc[k], &r[k]);
    r[k].exp = peak_exp[k];
    if (k > 0 && ga_peak_greater((uint32_t)r[k].peak1, r[k].exp,
                                 (uint32_t)r[best].peak1, r[best].exp))
      best = k;
  }
  thresh &= 0xff;
  *detect = r[best].peak1 != 0 &&
            16u * (uint32_t)r[best].peak1 >= (uint32_t)thresh * (uint32_t)r[best].peak2;
  *bin    = best;
  *phase  = r[best].phase;
  *peak1  = r[best].peak1;
  *peak2  = r[best].peak2;
  *exp    = r[best].exp;
}

/* =============================================================================
 * Model checks
 * ============================================================================= */
int ga_mdl_overflows(void)
{
  return (int)ga_overflow_count();
}

#ifdef __cplusplus
}
#endif
