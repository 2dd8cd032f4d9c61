#include <math.h>
#include <string.h>

#include "nen_model.h"

typedef __int128 i128;

static const double two_pi = 6.283185307179586476925286766559;

/* ========================================================================== */
/* FIXED POINT                                                                 */
/* ========================================================================== */

static int64_t wrap(int64_t v, int bits) {
  uint64_t m = 1ull << (bits - 1);
  uint64_t u = (uint64_t)v & ((1ull << bits) - 1);
  return (int64_t)((u ^ m) - m);
}

static int bit_length(uint64_t m) {
  int b = 0;
  while (m) {
    b++;
    m >>= 1;
  }
  return b;
}

/* scale a set so that its largest magnitude has 15 bits, keeping the ratios */
void nen_loop_normalize(const int64_t *v, int n, int width, int16_t *out) {
  uint64_t M = 0;
  for (int j = 0; j < n; j++) {
    int64_t s = v[j] >> (width - 1);
    M |= (uint64_t)(v[j] ^ s);
  }
  int b = bit_length(M);
  for (int j = 0; j < n; j++) {
    int64_t r = b > 15 ? v[j] >> (b - 15) : v[j] * (1ll << (15 - b));
    out[j] = (int16_t)wrap(r, 16);
  }
}

int nen_loop_cordic_angle(int i) { return (int)lround(16777216.0 * atan(ldexp(1.0, -i)) / two_pi); }

/* op 0 two-quadrant, 1 four-quadrant, 2 linear; returns x after the last stage and the rounded angle */
void nen_loop_cordic(int op, int64_t x_in, int64_t y_in, int64_t *x16, int *z16) {
  int64_t x, y, z = 0;
  if (op == 0) {
    x = x_in < 0 ? -32 * x_in : 32 * x_in;
    y = x_in < 0 ? -32 * y_in : 32 * y_in;
  } else if (op == 1) {
    if (x_in < 0 && y_in >= 0) {
      x = 32 * y_in;
      y = -32 * x_in;
      z = 1 << 22;
    } else if (x_in < 0) {
      x = -32 * y_in;
      y = 32 * x_in;
      z = -(1 << 22);
    } else {
      x = 32 * x_in;
      y = 32 * y_in;
    }
  } else {
    x = x_in;
    y = y_in;
  }
  for (int i = 0; i < 16; i++) {
    int64_t s = y >= 0 ? 1 : -1;
    if (op == 2) {
      y = y - s * (x >> i);
      z = wrap(z + s * (1ll << (22 - i)), 24);
    } else {
      int64_t xn = x + s * (y >> i);
      y = y - s * (x >> i);
      x = xn;
      z = wrap(z + s * nen_loop_cordic_angle(i), 24);
    }
  }
  *x16 = x;
  *z16 = (int)wrap((z + 128) >> 8, 16);
}

/* T(e, g) = wrap64(floor(e * mant * 2^(shift - 16))) */
static int64_t term(int64_t e, const nen_loop_gain_t *g) {
  i128 p = (i128)e * g->mant;
  if (g->shift >= 16) p = p * ((i128)1 << (g->shift - 16));
  else p = p >> (16 - g->shift);
  return (int64_t)(uint64_t)p;
}

/* ========================================================================== */
/* ENGINE                                                                      */
/* ========================================================================== */

void nen_loop_init(nen_loop_t *loop) { memset(loop, 0, sizeof(*loop)); }

void nen_loop_commit(nen_loop_t *loop, unsigned channel, unsigned generation) {
  nen_loop_state_t *s = &loop->state[channel % NEN_LOOP_CHANNELS];
  memset(s, 0, sizeof(*s));
  s->generation = generation & 0xff;
  s->mode = NEN_MODE_SCALAR;
}

void nen_loop_set_coef(nen_loop_t *loop, unsigned channel, const nen_loop_coef_t *coef) {
  loop->coef[channel % NEN_LOOP_CHANNELS] = *coef;
}

void nen_loop_discriminators(const nen_loop_state_t *s, const nen_loop_coef_t *k, const nen_dump_t *d,
                             nen_loop_disc_t *out) {
  int64_t v[6] = {d->acc[NEN_TAP_EARLY][0],  d->acc[NEN_TAP_EARLY][1], d->acc[NEN_TAP_PROMPT][0],
                  d->acc[NEN_TAP_PROMPT][1], d->acc[NEN_TAP_LATE][0],  d->acc[NEN_TAP_LATE][1]};
  int16_t n[6];
  nen_loop_normalize(v, 6, 32, n);
  memset(out, 0, sizeof(*out));
  out->prompt_i = n[2];
  out->prompt_q = n[3];

  int64_t x;
  int z;
  nen_loop_cordic(0, n[2], n[3], &x, &z);
  out->ep = z;

  int same_mode = s->mode == d->mode;
  if (s->prompt_valid && same_mode) {
    int64_t pair[2] = {(int64_t)s->prompt_i * n[3] - (int64_t)s->prompt_q * n[2],
                       (int64_t)s->prompt_i * n[2] + (int64_t)s->prompt_q * n[3]};
    int16_t cd[2];
    nen_loop_normalize(pair, 2, 33, cd);
    nen_loop_cordic(k->fll_four_quadrant ? 1 : 0, cd[1], cd[0], &x, &z);
    out->ef = z;
  }

  int64_t xe, xl;
  nen_loop_cordic(0, n[0], n[1], &xe, &z);
  nen_loop_cordic(0, n[4], n[5], &xl, &z);
  if (xe + xl != 0) {
    nen_loop_cordic(2, xe + xl, xe - xl, &x, &z);
    out->ec = z;
  }

  if (!d->flags.valid) out->ep = out->ef = out->ec = 0;
}

/* Returns 1 with an update, 0 for a vector dump, -1 for a stale one (nothing written). */
int nen_loop_dump(nen_loop_t *loop, const nen_dump_t *d, nen_loop_update_t *update) {
  nen_loop_state_t *s = &loop->state[d->channel % NEN_LOOP_CHANNELS];
  const nen_loop_coef_t *k = &loop->coef[d->channel % NEN_LOOP_CHANNELS];
  if ((d->generation & 0xff) != s->generation) return -1;

  nen_loop_disc_t e;
  nen_loop_discriminators(s, k, d, &e);
  int64_t F = s->carr_freq, R = s->carr_rate, G = s->code_freq;
  if (s->mode != d->mode) F = R = G = 0;

  int64_t R1 = (int64_t)((uint64_t)R + (uint64_t)term(e.ep, &k->pll_acc) + (uint64_t)term(e.ef, &k->fll_acc));
  int64_t F1 = (int64_t)((uint64_t)F + (uint64_t)R1 + (uint64_t)term(e.ep, &k->pll_vel) +
                         (uint64_t)term(e.ef, &k->fll_vel));
  int64_t C = (int64_t)((uint64_t)F1 + (uint64_t)term(e.ep, &k->pll_prop));
  int32_t c = (int32_t)(C >> 32);
  int64_t G1 = (int64_t)((uint64_t)G + (uint64_t)term(e.ec, &k->dll_vel));
  int64_t aid = term(c, &k->code_aid);
  int64_t K = (int64_t)((uint64_t)G1 + (uint64_t)term(e.ec, &k->dll_prop) + (uint64_t)aid);
  int64_t kc = K >> 16;

  int result = 0;
  memset(update, 0, sizeof(*update));
  update->channel = d->channel;
  update->generation = d->generation;
  if (d->mode == NEN_MODE_SCALAR) {
    s->carr_freq = F1;
    s->carr_rate = R1;
    s->code_freq = G1;
    update->carr_correction = c;
    update->code_correction = kc;
    result = 1;
  } else if (d->mode == NEN_MODE_HYBRID) {
    s->carr_freq = F1;
    s->carr_rate = R1;
    s->code_freq = 0;
    update->carr_correction = c;
    result = 1;
  } else {
    s->carr_freq = s->carr_rate = s->code_freq = 0;
  }
  s->mode = d->mode;
  s->prompt_i = e.prompt_i;
  s->prompt_q = e.prompt_q;
  s->prompt_valid = d->flags.valid;
  return result;
}
