/* =============================================================================
 * test_code_clip.c : code spectrum clip over every G2 state
 * ============================================================================= */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ga_model.h"

static ga_point passes_gold[GA_PASS_IDS][GA_N];
static ga_point passes_bits[GA_PASS_IDS][GA_N];

static void gold_bits(int g2_init, uint8_t bits[GA_N])
{
  uint8_t chips[GA_CODE_LEN];
  int     n;

  ga_code_chips(g2_init, chips);
  for (n = 0; n < GA_N; n++)
    bits[n] = chips[(n * GA_CODE_LEN) / GA_N];
}

static int component_max(const ga_point cs[GA_N])
{
  int m = 0, p;

  for (p = 0; p < GA_N; p++) {
    if (abs(cs[p].re) > m) m = abs(cs[p].re);
    if (abs(cs[p].im) > m) m = abs(cs[p].im);
  }
  return m;
}

int main(void)
{
  static ga_point cs_gold[GA_N], cs_bits[GA_N];
  uint8_t bits[GA_N];
  int     shifts_gold[GA_PASS_IDS], shifts_bits[GA_PASS_IDS];
  int     errors = 0, worst = 0, worst_g2 = -1;
  int     g2, n, pass, clips, e_gold, e_bits, period;

  /* -------------------------------------------------------------------------
   * Every G2 state
   * ------------------------------------------------------------------------- */
  for (g2 = 0; g2 < 1024; g2++) {
    gold_bits(g2, bits);
    e_gold = ga_code_program(g2, cs_gold, passes_gold, shifts_gold);
    e_bits = ga_code_program_bits(bits, cs_bits, passes_bits, shifts_bits, &clips);

    if (e_gold != e_bits || memcmp(cs_gold, cs_bits, sizeof(cs_gold)) != 0) {
      printf("ERROR  G2 0x%03x: chip program differs from the code program\n", g2);
      errors++;
    }
    for (pass = GA_PASS_CODE_LOAD; pass <= GA_PASS_CODE_LAST; pass++) {
      if (shifts_gold[pass] != shifts_bits[pass] ||
          memcmp(passes_gold[pass], passes_bits[pass], sizeof(passes_gold[pass])) != 0) {
        printf("ERROR  G2 0x%03x: pass %d differs from the code program\n", g2, pass);
        errors++;
      }
    }
    if (clips != 0) {
      printf("G2 0x%03x clips %d components\n", g2, clips);
      errors++;
    }
    if (component_max(cs_bits) > worst) {
      worst    = component_max(cs_bits);
      worst_g2 = g2;
    }
  }
  printf("1024 G2 states: no clip, largest stored component %d (G2 0x%03x), limit 2047\n",
         worst, worst_g2);

  /* -------------------------------------------------------------------------
   * Chip patterns of the engine test
   * ------------------------------------------------------------------------- */
  /* constant 0, constant 1, alternating from 0 and from 1 */
  for (period = 0; period < 4; period++) {
    for (n = 0; n < GA_N; n++)
      bits[n] = period < 2 ? period : (uint8_t)((n + period) & 1);
    ga_code_program_bits(bits, cs_bits, NULL, NULL, &clips);
    printf("chip pattern %d clips %d components\n", period, clips);
    if (clips == 0) {
      printf("ERROR  chip pattern %d does not clip\n", period);
      errors++;
    }
  }

  if (errors) {
    printf("FAIL model_code_clip (%d errors)\n", errors);
    return 1;
  }
  printf("PASS model_code_clip\n");
  return 0;
}
