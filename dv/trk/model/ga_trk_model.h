/* =============================================================================
 * ga_trk_model.h : tracking bank model and signal generator C API
 * ============================================================================= */
#ifndef GA_TRK_MODEL_H
#define GA_TRK_MODEL_H

#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Sizes and codes
 * ----------------------------------------------------------------------------- */
#define TRK_CHANNELS     48
#define TRK_BLOCK        2048
#define TRK_WORDS        128
#define TRK_LANES        16
#define TRK_CODE_LEN     1023
#define TRK_FS_HZ        16.368e6
#define TRK_CHIP_HZ      1.023e6
#define TRK_L1_HZ        1575.42e6
#define TRK_CODE_NOM     0x10000000u
#define TRK_CODE_MIN     0x0F000000u
#define TRK_CODE_MAX     0x11000000u
#define TRK_LFSR_SEED    0xACE12468u
#define TRK_LFSR_MASK    0x80200003u

enum { TRK_ST_IDLE = 0, TRK_ST_WAIT, TRK_ST_PULL_IN, TRK_ST_TRACK, TRK_ST_LOST };
enum { TRK_RS_NONE = 0, TRK_RS_WEAK, TRK_RS_LATE, TRK_RS_OVERRUN };
enum { TRK_OP_NONE = 0, TRK_OP_START, TRK_OP_STOP, TRK_OP_CONFIG };

/* register offsets */
#define TRK_R_ID          0x000
#define TRK_R_CTRL        0x004
#define TRK_R_STATUS      0x008
#define TRK_R_IF_WORD     0x00C
#define TRK_R_TIC_LO      0x010
#define TRK_R_TIC_HI      0x014
#define TRK_R_TIC_PERIOD  0x018
#define TRK_R_SEQ         0x01C
#define TRK_R_IRQ_STATUS  0x020
#define TRK_R_IRQ_ENABLE  0x024
#define TRK_R_CMD_ERR     0x028
#define TRK_R_DROP_COUNT  0x02C
#define TRK_R_RPT_LO      0x030
#define TRK_R_RPT_HI      0x034
#define TRK_R_RPT_EN_LO   0x038
#define TRK_R_RPT_EN_HI   0x03C
#define TRK_R_WRITTEN_LO  0x040
#define TRK_R_WRITTEN_HI  0x044
#define TRK_R_LOAD        0x048
#define TRK_R_CMD_SMP_LO  0x080
#define TRK_R_CMD_SMP_HI  0x084
#define TRK_R_CMD_CARR    0x088
#define TRK_R_CMD_CODE    0x08C
#define TRK_R_CMD_FRAC    0x090
#define TRK_R_CMD_PARAM   0x094
#define TRK_R_CMD         0x098
#define TRK_R_COEF        0x100
#define TRK_R_CHAN_STS    0x200
#define TRK_R_MEAS        0x1000

/* -----------------------------------------------------------------------------
 * Bank model
 * ----------------------------------------------------------------------------- */
/* The calls mirror the DPI imports of ga_trk_model_dpi.svh. Counts are
   fe_count values. trk_mdl_blocks counts the blocks processed since the bank
   was last enabled. Report IP and QP are floor(sum / 256) saturated to 16 bits
   in both modes. */
typedef struct trk_model trk_model;

trk_model *trk_mdl_new(int exact);
void       trk_mdl_free(trk_model *m);
int        trk_mdl_write(trk_model *m, uint32_t addr, uint32_t data, int64_t last_count);
void       trk_mdl_sample(trk_model *m, int fe_i, int fe_q, uint64_t count);
void       trk_mdl_overrun(trk_model *m);
void       trk_mdl_overrun_hold(trk_model *m);
int        trk_mdl_overrun_cut(trk_model *m, int done);
int        trk_mdl_hold_cut(trk_model *m, int done);
/* Held entries taken one part at a time, so that a command can be placed
   between two of them: the first n are processed and the rest stay held.
   A call of trk_mdl_overrun_hold while entries are held holds the next
   block's entries behind them. */
int        trk_mdl_hold_take(trk_model *m, int n);
int        trk_mdl_overrun_prefix(trk_model *m, int ints, uint64_t snaps, int *next_type);
int        trk_mdl_held_entry(trk_model *m, int i, int *type, int *chan);
int        trk_mdl_report_pop(trk_model *m, uint64_t *report);
int        trk_mdl_words_pop(trk_model *m, int *chan, uint32_t *carr, uint32_t *code);
int        trk_mdl_set_pop(trk_model *m, uint32_t *seq, uint64_t *written);
uint32_t   trk_mdl_set_word(trk_model *m, int chan, int word);
uint32_t   trk_mdl_status(trk_model *m, int chan);
uint32_t   trk_mdl_cmd_err(trk_model *m);
uint32_t   trk_mdl_irq_status(trk_model *m);
int        trk_mdl_blocks(trk_model *m);
int        trk_mdl_int_pop(trk_model *m, int *chan, int *epoch, double sums[6]);

/* Measurement state now, set complete or not: SEQ, the written vector and a
   window word as a read returns it */
uint32_t   trk_mdl_seq(trk_model *m);
uint64_t   trk_mdl_written(trk_model *m);
uint32_t   trk_mdl_window(trk_model *m, int chan, int word);

/* Register writes while channels run: save at a quiet point, mark the write
   under test, hand over what the DUT did by the next quiet point, resolve.
   trk_mdl_mark_cmd marks the next CMD write instead. */
void        trk_mdl_save(trk_model *m);
void        trk_mdl_mark(trk_model *m);
void        trk_mdl_mark_cmd(trk_model *m);
void        trk_mdl_near(trk_model *m);
void        trk_mdl_seen_words(trk_model *m, int chan, uint32_t carr, uint32_t code);
void        trk_mdl_seen_report(trk_model *m, uint64_t report_word);
void        trk_mdl_seen_status(trk_model *m, int chan, uint32_t value);
void        trk_mdl_seen_set(trk_model *m, uint32_t seq, uint64_t written);
void        trk_mdl_seen_set_word(trk_model *m, int chan, int word, uint32_t value);
int         trk_mdl_resolve(trk_model *m, int *tried, int *matched);
const char *trk_mdl_timing_note(trk_model *m);

/* Slot trace of one channel: the words and dither the correlator used for
   every block in which the channel was processed. */
typedef struct {
  int      block;
  uint64_t start;
  int      chan;
  int      dither;
  int      spacing;
  double   carr_word;
  double   code_word;
} trk_slot_info;

typedef void (*trk_trace_fn)(void *ctx, const trk_slot_info *info);
void trk_mdl_trace(trk_model *m, int chan, trk_trace_fn fn, void *ctx);

/* -----------------------------------------------------------------------------
 * Arithmetic units, bit-exact
 * ----------------------------------------------------------------------------- */
int      trk_g2_for_prn(int prn);
void     trk_gold_chips(int g2_init, uint8_t bits[TRK_CODE_LEN]);
int      trk_cordic(int32_t ip, int32_t qp);
int      trk_fold(int a);
int      trk_mag(int32_t i, int32_t q);
int      trk_dll_disc(int32_t me, int32_t ml);
int64_t  trk_term(uint32_t gain, int shift, int x);
int      trk_carr_index(uint32_t carr_phase, uint32_t carr_word, int lane);
void     trk_lane_pos(uint32_t code_frac, uint32_t code_word, uint32_t pos[TRK_LANES]);
uint32_t trk_lfsr_step(uint32_t state);

/* One correlator cycle of the code NCO: returns the epoch lane or -1, and
   steps {chip, frac} as the design does, lazy wrap included. */
int trk_code_cycle(uint32_t *chip, uint32_t *frac, uint32_t code_word);

/* -----------------------------------------------------------------------------
 * Signal generator
 * ----------------------------------------------------------------------------- */
/* Noise is complex Gaussian with a standard deviation of 1 per component and
   the quantizer magnitude threshold is 1. A signal of C/N0 x has the complex
   amplitude sqrt(10^(x/10) x 2 / 16.368e6), also with the noise off, so a
   noiseless test picks a C/N0 near 75 dB-Hz for an amplitude of 2.

   Truth carrier phase includes the IF, and the replica of trk_gen_start has
   the code phase truth + code_err_chips. Navigation bit edges fall on code
   period starts: the first at the first period that starts at or after
   bit_offset_ms ms (nominal chip rate), then every 20 periods. */
typedef struct trk_siggen trk_siggen;

#define TRK_SIG_MAX TRK_CHANNELS

trk_siggen *trk_gen_new(uint64_t seed, double if_hz);
void        trk_gen_free(trk_siggen *g);
int         trk_gen_add(trk_siggen *g, int prn, double cn0_dbhz, double doppler_hz,
                        double doppler_rate_hz_s, double code_chips, double carr_cycles,
                        int nav, int bit_offset_ms);
void        trk_gen_noise(trk_siggen *g, int on);
void        trk_gen_next(trk_siggen *g, int *fe_i, int *fe_q);
void        trk_gen_off(trk_siggen *g, int k);
void        trk_gen_start(trk_siggen *g, int k, uint64_t n_min, double dopp_err_hz,
                          double code_err_chips, uint64_t *n_start, uint32_t *frac,
                          uint32_t *carr_word, uint32_t *code_word, int *g2);
void        trk_gen_truth(trk_siggen *g, int k, uint64_t n, double *code_chips,
                          double *carr_cycles, double *doppler_hz);
/* value +1 or -1 of the navigation bit in force at code period j */
int         trk_gen_nav(trk_siggen *g, int k, int64_t period);
/* complex baseband value of signal k at sample n before noise and quantizer */
void        trk_gen_clean(trk_siggen *g, int k, uint64_t n, double *re, double *im);

#ifdef __cplusplus
}
#endif

#endif
