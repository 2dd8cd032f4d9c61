#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "nen_model_acq.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ========================================================================== */
/* TRANSFORMS                                                                  */
/* ========================================================================== */

static nen_acq_cpx_t fft_in[NEN_ACQ_MAX_POINTS], fft_out[NEN_ACQ_MAX_POINTS];

void nen_acq_dpi_fft_put(int position, int re, int im) {
  fft_in[position & (NEN_ACQ_MAX_POINTS - 1)].re = re;
  fft_in[position & (NEN_ACQ_MAX_POINTS - 1)].im = im;
}

int nen_acq_dpi_fft_run(int inverse, int log2_points) {
  return nen_acq_fft_stream(inverse, log2_points, fft_in, fft_out);
}

void nen_acq_dpi_fft_get(int position, int *re, int *im) {
  *re = fft_out[position & (NEN_ACQ_MAX_POINTS - 1)].re;
  *im = fft_out[position & (NEN_ACQ_MAX_POINTS - 1)].im;
}

int nen_acq_dpi_bitrev(int position, int log2_points) {
  return (int)nen_acq_bitrev((unsigned)position, log2_points);
}

int nen_acq_dpi_twiddle_cos(int t) { return nen_acq_twiddle_cos(t); }
int nen_acq_dpi_twiddle_sin(int t) { return nen_acq_twiddle_sin(t); }

/* ========================================================================== */
/* ROTATION                                                                    */
/* ========================================================================== */

void nen_acq_dpi_rotate(int i, int q, int phase, int *wi, int *wq) { nen_acq_rotate(i, q, (uint32_t)phase, wi, wq); }

#ifdef __cplusplus
}
#endif
