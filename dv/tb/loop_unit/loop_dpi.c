// DPI entry points of the loop reference model.
#include <stdint.h>

#include "loop_model.h"

#ifdef __cplusplus
extern "C" {
#endif

void loop_dpi_reset(void) { loop_model_reset(); }

// coef holds fll_four_quadrant, then mant and shift of each gain in loop_coef_t order
void loop_dpi_coef(int channel, const int *coef) {
  loop_coef c;
  c.fll_four_quadrant = coef[0] & 1;
  for (int g = 0; g < LOOP_GAINS; g++) {
    c.mant[g] = (int16_t)coef[1 + 2 * g];
    c.shift[g] = coef[2 + 2 * g] & 63;
  }
  loop_model_set_coef(channel, &c);
}

void loop_dpi_commit(int channel, int generation) { loop_model_commit(channel, generation); }

int loop_dpi_process(int channel, int generation, int mode, int valid, const int *acc, int *carr,
                     long long *code) {
  int32_t values[6];
  int32_t c = 0;
  int64_t k = 0;
  for (int j = 0; j < 6; j++) values[j] = acc[j];
  int result = loop_model_process(channel, generation, mode, valid, values, &c, &k);
  *carr = c;
  *code = k;
  return result;
}

int loop_dpi_range_errors(void) { return loop_model_range_errors(); }

#ifdef __cplusplus
}
#endif
