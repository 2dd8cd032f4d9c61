#ifndef NEN_MODEL_ACQ_H
#define NEN_MODEL_ACQ_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NEN_ACQ_MIN_LOG2 10
#define NEN_ACQ_MAX_LOG2 13
#define NEN_ACQ_MAX_POINTS 8192
#define NEN_ACQ_TWIDDLES 8192
#define NEN_ACQ_FFT_WIDTH 24  /* signed rail inside both transforms */

typedef struct {
  int32_t re, im;
} nen_acq_cpx_t;

/* ========================================================================== */
/* ROTATION                                                                    */
/* ========================================================================== */

/* table entry index = phase[31:24], 256 * cos and 256 * sin rounded */
int nen_acq_rot_cos(int index);
int nen_acq_rot_sin(int index);

/* 4-bit sample (xi, xq) times e^{-j 2 pi phase / 2^32}, result in quarter units */
void nen_acq_rotate(int xi, int xq, uint32_t phase, int *wi, int *wq);

/* ========================================================================== */
/* TRANSFORMS                                                                  */
/* ========================================================================== */

/* twiddle t = 0..8191: 16384 * cos and 16384 * sin of 2 pi t / 8192, rounded */
int32_t nen_acq_twiddle_cos(int t);
int32_t nen_acq_twiddle_sin(int t);

/* p with its low log2_points bits reversed */
unsigned nen_acq_bitrev(unsigned p, int log2_points);

/* Forward DIF_N: x[n] in natural order, X[k] written in natural order (index k, not stream position).
   log2_points 0..13. Returns the number of rail values that left the signed 24-bit range (each is wrapped to 24
   bits), or -1 for a bad size. x and X may not overlap. */
int nen_acq_dif(int log2_points, const nen_acq_cpx_t *x, nen_acq_cpx_t *X);

/* Inverse IDIT_N: Z[k] in natural order (index k), y[n] written in natural order. Same return as nen_acq_dif. */
int nen_acq_idit(int log2_points, const nen_acq_cpx_t *Z, nen_acq_cpx_t *y);

/* The same transforms in stream order, as a pipeline sees them. Forward: in[p] = x[p], out[p] = X[bitrev(p)].
   Inverse: in[p] = Z[bitrev(p)], out[p] = y[p]. */
int nen_acq_fft_stream(int inverse, int log2_points, const nen_acq_cpx_t *in, nen_acq_cpx_t *out);

#ifdef __cplusplus
}
#endif

#endif
