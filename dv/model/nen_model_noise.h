#ifndef NEN_MODEL_NOISE_H
#define NEN_MODEL_NOISE_H

#include <math.h>
#include <stdint.h>

/* The functions are static, so a testbench C file can include this header without a file list entry. */

/* xorshift64* step, the state must not be zero */
static inline uint64_t nen_noise_next(uint64_t *state) {
  uint64_t x = *state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  *state = x;
  return x * 0x2545F4914F6CDD1Dull;
}

/* uniform in (0, 1), never 0, so the log below stays finite */
static inline double nen_noise_uniform(uint64_t *state) {
  return ((nen_noise_next(state) >> 11) + 0.5) / 9007199254740992.0;
}

/* Box-Muller */
static inline double nen_noise_gaussian(uint64_t *state) {
  double u = nen_noise_uniform(state), v = nen_noise_uniform(state);
  return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

/* saturated to the accumulator range */
static inline int32_t nen_noise_to_acc(double value) {
  if (value > 2147483647.0) return INT32_MAX;
  if (value < -2147483648.0) return INT32_MIN;
  return (int32_t)lrint(value);
}

#endif
