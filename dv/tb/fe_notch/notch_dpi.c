/* Notch model and tone generator for the notch sweep, called through DPI. */
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../model/nen_model_fe.h"

static nen_fe_notch_t notch;
static nen_fe_notch_cfg_t cfg;
static uint64_t rng_state;
static double amplitude, sigma, frequency;
static long long sample_count;

static double uniform(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (double)(rng_state >> 11) * (1.0 / 9007199254740992.0);
}

static double gauss(void) {
  double u = uniform() + 1e-300, v = uniform();
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

static int quantize(double v) {
  int a = (int)floor(v + 0.5);
  return a > 7 ? 7 : (a < -8 ? -8 : a);
}

#ifdef __cplusplus
extern "C" {
#endif

void notch_run_start(int pole_shift, int step_shift, double tone_amplitude, double noise_sigma, double tone_frequency,
                     int seed) {
  memset(&notch, 0, sizeof(notch));
  cfg.enable = 1;
  cfg.pole_shift = (unsigned)pole_shift;
  cfg.step_shift = (unsigned)step_shift;
  amplitude = tone_amplitude;
  sigma = noise_sigma;
  frequency = tone_frequency;
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)seed * 0x2545f4914f6cdd1dull);
  sample_count = 0;
}

/* next input sample, Q4 as the front end delivers it with DC removal off */
void notch_next_input(int *xi, int *xq) {
  double phase = 2.0 * M_PI * frequency * (double)sample_count++;
  *xi = 16 * quantize(amplitude * cos(phase) + sigma * gauss());
  *xq = 16 * quantize(amplitude * sin(phase) + sigma * gauss());
}

void notch_model_step(int xi, int xq, int *yi, int *yq) {
  int64_t x[2] = {xi, xq};
  nen_fe_notch_step(&notch, &cfg, x);
  *yi = (int)x[0];
  *yq = (int)x[1];
}

long long notch_model_weight(int rail) { return notch.W[rail]; }
int notch_model_converged(void) { return notch.converged; }

#ifdef __cplusplus
}
#endif
