#ifndef LOOP_MODEL_H
#define LOOP_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LOOP_MODEL_CHANNELS 72

// gains in loop_coef_t order
enum {
  LOOP_GAIN_PLL_PROP,
  LOOP_GAIN_PLL_VEL,
  LOOP_GAIN_PLL_ACC,
  LOOP_GAIN_FLL_VEL,
  LOOP_GAIN_FLL_ACC,
  LOOP_GAIN_DLL_PROP,
  LOOP_GAIN_DLL_VEL,
  LOOP_GAIN_CODE_AID,
  LOOP_GAINS
};

enum { LOOP_MODE_SCALAR = 0, LOOP_MODE_VECTOR = 1, LOOP_MODE_HYBRID = 2 };

enum { LOOP_OUT_NONE = 0, LOOP_OUT_UPDATE = 1, LOOP_OUT_STALE = 2 };

typedef struct {
  int fll_four_quadrant;
  int mant[LOOP_GAINS];
  int shift[LOOP_GAINS];
} loop_coef;

typedef struct {
  int generation;
  int mode;
  int prompt_valid;
  int prompt_i;
  int prompt_q;
  int64_t carr_freq;
  int64_t carr_rate;
  int64_t code_freq;
} loop_state;

typedef struct {
  int ep;
  int ef;
  int ec;
} loop_errors;

void loop_model_reset(void);
void loop_model_set_coef(int channel, const loop_coef *coef);
void loop_model_commit(int channel, int generation);

// acc holds early I, early Q, prompt I, prompt Q, late I, late Q
int loop_model_process(int channel, int generation, int mode, int valid, const int32_t acc[6],
                       int32_t *carr_correction, int64_t *code_correction);

const loop_state *loop_model_state(int channel);
const loop_errors *loop_model_last_errors(void);

// CORDIC x or y values that left 24 bits, which the arithmetic rules out
int loop_model_range_errors(void);

// building blocks, exposed for directed checks
void loop_model_normalize(int count, int width, const int64_t *in, int *out);
int loop_model_cordic(int op, int32_t x, int32_t y, int32_t *x16);
int64_t loop_model_term(int error, int mant, int shift);

enum { LOOP_CORDIC_TWO_QUADRANT, LOOP_CORDIC_FOUR_QUADRANT, LOOP_CORDIC_LINEAR };

#ifdef __cplusplus
}
#endif

#endif
