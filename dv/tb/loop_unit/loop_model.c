// Reference model of the loop engine arithmetic, one dump at a time.
#include "loop_model.h"

#include <string.h>

static loop_state states[LOOP_MODEL_CHANNELS];
static loop_coef coefs[LOOP_MODEL_CHANNELS];
static loop_errors last_errors;
static int range_errors;

static const int32_t atan_table[16] = {2097152, 1238021, 654136, 332050, 166669, 83416,
                                       41718,   20860,   10430,  5215,   2608,   1304,
                                       652,     326,     163,    81};

// floor(v / 2^s) without relying on the compiler's signed shift
static int64_t floor_shift(int64_t v, int s) {
  if (s <= 0) return v;
  if (s >= 63) return v < 0 ? -1 : 0;
  return v >= 0 ? (v >> s) : ~((~v) >> s);
}

static int64_t wrap_bits(int64_t v, int bits) {
  uint64_t mask = (bits >= 64) ? ~0ull : ((1ull << bits) - 1);
  uint64_t u = (uint64_t)v & mask;
  uint64_t sign = 1ull << (bits - 1);
  return (int64_t)((u ^ sign) - sign);
}

void loop_model_reset(void) {
  memset(states, 0, sizeof(states));
  memset(coefs, 0, sizeof(coefs));
  memset(&last_errors, 0, sizeof(last_errors));
}

void loop_model_set_coef(int channel, const loop_coef *coef) { coefs[channel] = *coef; }

void loop_model_commit(int channel, int generation) {
  memset(&states[channel], 0, sizeof(loop_state));
  states[channel].generation = generation & 0xff;
  states[channel].mode = LOOP_MODE_SCALAR;
}

const loop_state *loop_model_state(int channel) { return &states[channel]; }

const loop_errors *loop_model_last_errors(void) { return &last_errors; }

int loop_model_range_errors(void) { return range_errors; }

void loop_model_normalize(int count, int width, const int64_t *in, int *out) {
  uint64_t any = 0;
  for (int j = 0; j < count; j++) {
    int64_t v = wrap_bits(in[j], width);
    uint64_t m = (uint64_t)(v < 0 ? -v - 1 : v);
    any |= m;
  }
  int length = 0;
  while (length < 64 && (any >> length) != 0) length++;
  for (int j = 0; j < count; j++) {
    int64_t v = wrap_bits(in[j], width);
    int64_t scaled = (length <= 15) ? v * ((int64_t)1 << (15 - length)) : floor_shift(v, length - 15);
    out[j] = (int)wrap_bits(scaled, 16);
  }
}

int loop_model_cordic(int op, int32_t x_in, int32_t y_in, int32_t *x16) {
  int64_t x, y, z = 0;
  if (op == LOOP_CORDIC_LINEAR) {
    x = x_in;
    y = y_in;
  } else {
    int64_t xs = (int64_t)x_in * 32, ys = (int64_t)y_in * 32;
    if (x_in >= 0) {
      x = xs;
      y = ys;
    } else if (op == LOOP_CORDIC_TWO_QUADRANT) {
      x = -xs;
      y = -ys;
    } else if (y_in >= 0) {
      x = ys;
      y = -xs;
      z = 1 << 22;
    } else {
      x = -ys;
      y = xs;
      z = -(1 << 22);
    }
  }
  for (int i = 0; i < 16; i++) {
    int s = (y >= 0) ? 1 : -1;
    int64_t xshift = floor_shift(x, i);
    if (op == LOOP_CORDIC_LINEAR) {
      y = y - s * xshift;
      z = wrap_bits(z + s * ((int64_t)1 << (22 - i)), 24);
    } else {
      int64_t yshift = floor_shift(y, i);
      int64_t xn = x + s * yshift;
      y = y - s * xshift;
      x = xn;
      z = wrap_bits(z + s * (int64_t)atan_table[i], 24);
    }
    if (x != wrap_bits(x, 24) || y != wrap_bits(y, 24)) range_errors++;
  }
  if (x16) *x16 = (int32_t)x;
  return (int)wrap_bits(floor_shift(z + 128, 8), 16);
}

// floor(e * mant * 2^(shift - 16)) modulo 2^64
static int64_t gain_term(int64_t e, int mant, int shift) {
  __int128 product = (__int128)e * mant;
  if (shift >= 16) {
    unsigned __int128 shifted = (unsigned __int128)product << (shift - 16);
    return (int64_t)(uint64_t)shifted;
  }
  int s = 16 - shift;
  __int128 q = product >= 0 ? (product >> s) : ~((~product) >> s);
  return (int64_t)(uint64_t)(unsigned __int128)q;
}

int64_t loop_model_term(int error, int mant, int shift) { return gain_term(error, mant, shift); }

static int64_t add64(int64_t a, int64_t b) { return (int64_t)((uint64_t)a + (uint64_t)b); }

int loop_model_process(int channel, int generation, int mode, int valid, const int32_t acc[6],
                       int32_t *carr_correction, int64_t *code_correction) {
  loop_state *st = &states[channel];
  const loop_coef *cf = &coefs[channel];
  generation &= 0xff;
  mode &= 3;
  valid = valid ? 1 : 0;

  if (generation != st->generation) return LOOP_OUT_STALE;

  // mode change clears the filters
  int changed = (mode != st->mode);
  int64_t freq = changed ? 0 : st->carr_freq;
  int64_t rate = changed ? 0 : st->carr_rate;
  int64_t code = changed ? 0 : st->code_freq;
  int previous = st->prompt_valid && !changed && valid;

  // normalization
  int64_t wide[6];
  int n[6];
  for (int j = 0; j < 6; j++) wide[j] = acc[j];
  loop_model_normalize(6, 32, wide, n);
  int ie = n[0], qe = n[1], ip = n[2], qp = n[3], il = n[4], ql = n[5];

  // discriminators
  int ep = loop_model_cordic(LOOP_CORDIC_TWO_QUADRANT, ip, qp, NULL);

  int64_t pi = st->prompt_i, pq = st->prompt_q;
  int64_t pair[2] = {pi * qp - pq * ip, pi * ip + pq * qp};
  int cd[2];
  loop_model_normalize(2, 33, pair, cd);
  int ef = loop_model_cordic(cf->fll_four_quadrant ? LOOP_CORDIC_FOUR_QUADRANT : LOOP_CORDIC_TWO_QUADRANT,
                             cd[1], cd[0], NULL);

  int32_t xe, xl;
  loop_model_cordic(LOOP_CORDIC_TWO_QUADRANT, ie, qe, &xe);
  loop_model_cordic(LOOP_CORDIC_TWO_QUADRANT, il, ql, &xl);
  int32_t sum = xe + xl, diff = xe - xl;
  int ec = (sum == 0) ? 0 : loop_model_cordic(LOOP_CORDIC_LINEAR, sum, diff, NULL);

  if (!valid) ep = ef = ec = 0;
  if (!previous) ef = 0;
  last_errors.ep = ep;
  last_errors.ef = ef;
  last_errors.ec = ec;

  // filters
  rate = add64(rate, add64(gain_term(ep, cf->mant[LOOP_GAIN_PLL_ACC], cf->shift[LOOP_GAIN_PLL_ACC]),
                           gain_term(ef, cf->mant[LOOP_GAIN_FLL_ACC], cf->shift[LOOP_GAIN_FLL_ACC])));
  freq = add64(add64(freq, rate),
               add64(gain_term(ep, cf->mant[LOOP_GAIN_PLL_VEL], cf->shift[LOOP_GAIN_PLL_VEL]),
                     gain_term(ef, cf->mant[LOOP_GAIN_FLL_VEL], cf->shift[LOOP_GAIN_FLL_VEL])));
  int64_t carr = add64(freq, gain_term(ep, cf->mant[LOOP_GAIN_PLL_PROP], cf->shift[LOOP_GAIN_PLL_PROP]));
  int32_t c = (int32_t)floor_shift(carr, 32);

  code = add64(code, gain_term(ec, cf->mant[LOOP_GAIN_DLL_VEL], cf->shift[LOOP_GAIN_DLL_VEL]));
  int64_t aid = gain_term(c, cf->mant[LOOP_GAIN_CODE_AID], cf->shift[LOOP_GAIN_CODE_AID]);
  int64_t k_full =
      add64(add64(code, gain_term(ec, cf->mant[LOOP_GAIN_DLL_PROP], cf->shift[LOOP_GAIN_DLL_PROP])), aid);
  int64_t k = floor_shift(k_full, 16);

  // write-back and update
  st->mode = mode;
  st->prompt_valid = valid;
  st->prompt_i = ip;
  st->prompt_q = qp;
  int result;
  if (mode == LOOP_MODE_SCALAR) {
    st->carr_freq = freq;
    st->carr_rate = rate;
    st->code_freq = code;
    *carr_correction = c;
    *code_correction = k;
    result = LOOP_OUT_UPDATE;
  } else if (mode == LOOP_MODE_HYBRID) {
    st->carr_freq = freq;
    st->carr_rate = rate;
    st->code_freq = 0;
    *carr_correction = c;
    *code_correction = 0;
    result = LOOP_OUT_UPDATE;
  } else {
    st->carr_freq = 0;
    st->carr_rate = 0;
    st->code_freq = 0;
    *carr_correction = 0;
    *code_correction = 0;
    result = LOOP_OUT_NONE;
  }
  return result;
}
