#ifndef NEN_MODEL_FE_H
#define NEN_MODEL_FE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NEN_FE_NOTCHES 2
#define NEN_AGC_BINS 8
#define NEN_FE_STEP_SHIFT_MIN 3u   /* smaller settings act as this one */
#define NEN_FE_STEP_SHIFT_MAX 10u  /* larger settings act as this one */
#define NEN_FE_NORM_MIN 4          /* smallest normalization exponent */
#define NEN_FE_NORM_SCALE 26       /* increment scale before the normalizing shift */
#define NEN_FE_LEAK_SHIFT 4         /* weight leak while the zero lies outside the unit circle */
#define NEN_FE_NOTCH_WINDOW 4096u  /* processed samples per suppression window */

typedef struct {
  unsigned enable;
  unsigned pole_shift;
  unsigned step_shift;
} nen_fe_notch_cfg_t;

typedef struct {
  unsigned dc_enable;
  unsigned dc_shift;
  unsigned blank_enable;
  unsigned blank_threshold;
  unsigned blank_hold;
  nen_fe_notch_cfg_t notch[NEN_FE_NOTCHES];
  unsigned gain;        /* 1/32 */
  uint32_t agc_window;  /* 0 is off */
} nen_fe_cfg_t;

typedef struct {
  int64_t W[2];
  int64_t F1[2];
  int64_t GY[2];
  int64_t GX[2];
  int64_t P[2];
  uint64_t in_sum;     /* abs(I) + abs(Q) of the inputs of this window */
  uint64_t out_sum;    /* and of the outputs */
  uint32_t window_count;
  int converged;
} nen_fe_notch_t;

typedef struct {
  unsigned band_gen;
  uint64_t cfg_index;
  uint32_t gaps;
  uint32_t overflows;
  uint32_t blanked;
  uint16_t restarts;
  uint16_t agc_windows;
  uint32_t agc_bins[2][NEN_AGC_BINS];
} nen_fe_status_t;

typedef struct {
  nen_fe_cfg_t cfg;
  nen_fe_cfg_t staged;
  int have_staged;
  int first;
  uint64_t previous;
  int64_t dc[2];
  unsigned hold;
  nen_fe_notch_t notch[NEN_FE_NOTCHES];
  uint32_t hist[2][NEN_AGC_BINS];
  uint32_t hist_count;
  nen_fe_status_t status;
} nen_fe_t;

/* one ring sample; flush is set on the first sample after a restart */
typedef struct {
  uint64_t index;
  uint8_t sample;
  int gap, overflow, blanked;
  int flush;
} nen_fe_out_t;

typedef void (*nen_fe_emit_fn)(void *user, const nen_fe_out_t *out);

void nen_fe_init(nen_fe_t *fe);
void nen_fe_reset(nen_fe_t *fe, int band_reset);
void nen_fe_commit(nen_fe_t *fe, const nen_fe_cfg_t *cfg);
void nen_fe_entry(nen_fe_t *fe, uint64_t index, int valid, int i, int q, nen_fe_emit_fn fn, void *user);
void nen_fe_notch_step(nen_fe_notch_t *n, const nen_fe_notch_cfg_t *c, int64_t x[2]);
void nen_fe_notch_z(const nen_fe_t *fe, int j, int *zi, int *zq);

#ifdef __cplusplus
}
#endif

#endif
