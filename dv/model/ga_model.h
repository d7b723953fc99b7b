/* =============================================================================
 * ga_model.h : reference model and signal generator C API
 * ============================================================================= */
#ifndef GA_MODEL_H
#define GA_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Sizes and identifiers
 * ----------------------------------------------------------------------------- */
#define GA_N               2048
#define GA_LOG2N           11
#define GA_CODE_LEN        1023
#define GA_CAP_MS_MAX      8
#define GA_BIN_MAX         41
#define GA_EXCL            2
#define GA_BIN_STEP        0x00100000u
#define GA_PASS_IDS        44
#define GA_PASS_P10        10
#define GA_PASS_P20        20
#define GA_PASS_CODE_LOAD  32
#define GA_PASS_CODE_LAST  43
#define GA_SIG_SATS        8

#define GA_FE_IF_RST       0u
#define GA_FE_OFFSET_RST   0u
#define GA_FE_DEC_RST      0x20080201u
#define GA_FE_QUANT_RST    37u

enum { GA_MODE_EXACT = 0, GA_MODE_DOUBLE = 1 };
enum { GA_ST_BAD_JOB = -1, GA_ST_OK = 0, GA_ST_NO_CAPTURE = 1 };

typedef struct { int32_t re, im; } ga_point;

/* -----------------------------------------------------------------------------
 * Chain model state
 * ----------------------------------------------------------------------------- */
typedef struct {
  int    status, detect, bin, phase, peak1, peak2, exp;
  double peak1_real, peak2_real, noise_real;
} ga_result;

typedef struct {
  int    phase, peak1, peak2, exp;
  double peak1_real, peak2_real, noise_real;
} ga_bin_result;

typedef struct {
  /* front end registers */
  uint32_t fe_if, fe_offset, fe_dec, fe_quant;
  int      fe_mode;

  /* front end state, latched at capture start */
  int      cap_running;
  uint32_t fe_step, fe_dec_step, fe_thresh;
  uint32_t fe_phase, fe_nco;
  int32_t  sum_i, sum_q;
  double   sum_i_real, sum_q_real;

  /* capture memory */
  int      cap_target;
  int      cap_count;
  int      cap_len;
  uint8_t  cap[GA_CAP_MS_MAX * GA_N];

  /* transform level access */
  ga_point fft_in[GA_N];
  ga_point cs[GA_N];
  int      cs_exp;
  int      corr_exp;
  ga_point pass_out[GA_PASS_IDS][GA_N];
  int      pass_shift[GA_PASS_IDS];
  int      pass_valid[GA_PASS_IDS];

  /* last job */
  ga_result     result;
  int           result_mode;
  ga_bin_result bins[GA_BIN_MAX];
  int           cell_exp[GA_BIN_MAX][GA_CAP_MS_MAX];
  int           keep_acc;
  uint32_t     *acc_keep;
  int           acc_keep_exp[GA_BIN_MAX][GA_CAP_MS_MAX];
  int           acc_keep_valid;

  /* one double correlation kept for inspection */
  double   corr_re[GA_N], corr_im[GA_N];
} ga_model;

/* -----------------------------------------------------------------------------
 * Tables and gold code
 * ----------------------------------------------------------------------------- */
int  ga_tables_mix_cos(int t);
int  ga_tables_mix_sin(int t);
int  ga_tables_wipe_cos(int u);
int  ga_tables_wipe_sin(int u);
int  ga_tables_tw_re(int k);
int  ga_tables_tw_im(int k);

int  ga_g2_for_prn(int prn);
void ga_code_chips(int g2_init, uint8_t chips[GA_CODE_LEN]);
int  ga_code_chip(int g2_init, int chip);
int  ga_sample_value(int two_bits);

/* -----------------------------------------------------------------------------
 * Chain
 * ----------------------------------------------------------------------------- */
void ga_model_init(ga_model *m);
void ga_model_free(ga_model *m);
void ga_model_reset(ga_model *m);
void ga_model_fe_config(ga_model *m, uint32_t if_step, uint32_t osc_offset,
                        uint32_t dec_step, uint32_t quant_thresh);
void ga_model_capture_begin(ga_model *m, int len_ms);
void ga_model_port_sample(ga_model *m, int fe_iq);
int  ga_model_cap_sample(const ga_model *m, int s);
void ga_model_cap_write(ga_model *m, int s, int nibble);
void ga_model_cap_set_len(ga_model *m, int len_ms);
int  ga_model_keep_acc(ga_model *m, int on);
int  ga_model_job(ga_model *m, int mode, int g2_init, uint32_t centre,
                  int bins, int len_ms, int thresh);

/* -----------------------------------------------------------------------------
 * Bit-exact pieces
 * ----------------------------------------------------------------------------- */
void ga_replay_exact(const ga_model *m, uint32_t freq, int ms, ga_point x[GA_N]);
int  ga_code_program(int g2_init, ga_point cs[GA_N],
                     ga_point (*passes)[GA_N], int *shifts);
int  ga_code_program_bits(const uint8_t bits[GA_N], ga_point cs[GA_N],
                          ga_point (*passes)[GA_N], int *shifts, int *clips);
int  ga_corr_program(const ga_point in[GA_N], const ga_point cs[GA_N],
                     ga_point out[GA_N], ga_point (*passes)[GA_N], int *shifts);
int  ga_mag_exact(ga_point z);
void ga_scan_exact(const uint32_t acc[GA_N], ga_bin_result *r);
int  ga_peak_greater(uint32_t peak_a, int exp_a, uint32_t peak_b, int exp_b);
long ga_overflow_count(void);
void ga_overflow_clear(void);

/* -----------------------------------------------------------------------------
 * Double pieces
 * ----------------------------------------------------------------------------- */
void   ga_replay_double(const ga_model *m, uint32_t freq, int ms,
                        double *re, double *im);
void   ga_code_samples_double(int g2_init, double *re);
void   ga_fft_double(double *re, double *im, int inverse);
void   ga_corr_double(const double *x_re, const double *x_im,
                      const double *c_re, const double *c_im,
                      double *y_re, double *y_im);
double ga_mag_double(double re, double im);
void   ga_model_corr_cell_double(ga_model *m, uint32_t freq, int ms,
                                 int g2_init);

/* -----------------------------------------------------------------------------
 * Signal generator
 * ----------------------------------------------------------------------------- */
typedef struct {
  uint8_t chips[GA_CODE_LEN];
  double  amplitude;
  double  carrier_hz;
  double  phase0;
  double  chip_rate;
  double  start_s;
  int     flip_ms;
} ga_satellite;

typedef struct {
  uint64_t     seed;
  uint64_t     rng;
  double       if_hz;
  double       sigma;
  int64_t      k;
  int          sat_count;
  ga_satellite sat[GA_SIG_SATS];
} ga_siggen;

void ga_siggen_init(ga_siggen *g, int seed, double if_hz, double noise_sigma);
int  ga_siggen_add(ga_siggen *g, int g2_init, double doppler_hz,
                   double code_phase_samples, double cn0_dbhz, int nav_flip_ms);
int  ga_siggen_next(ga_siggen *g);

#ifdef __cplusplus
}
#endif

#endif
