#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "nen_model_acq.h"

static const double two_pi = 6.283185307179586476925286766559;

/* ========================================================================== */
/* ROTATION                                                                    */
/* ========================================================================== */

int nen_acq_rot_cos(int index) { return (int)lround(256.0 * cos(two_pi * (index & 255) / 256.0)); }
int nen_acq_rot_sin(int index) { return (int)lround(256.0 * sin(two_pi * (index & 255) / 256.0)); }

static int rot_cos_table[256], rot_sin_table[256];
static int32_t tw_cos_table[NEN_ACQ_TWIDDLES], tw_sin_table[NEN_ACQ_TWIDDLES];
static int tables_ready;

static void tables(void) {
  if (tables_ready) return;
  for (int i = 0; i < 256; i++) {
    rot_cos_table[i] = nen_acq_rot_cos(i);
    rot_sin_table[i] = nen_acq_rot_sin(i);
  }
  for (int t = 0; t < NEN_ACQ_TWIDDLES; t++) {
    tw_cos_table[t] = nen_acq_twiddle_cos(t);
    tw_sin_table[t] = nen_acq_twiddle_sin(t);
  }
  tables_ready = 1;
}

void nen_acq_rotate(int xi, int xq, uint32_t phase, int *wi, int *wq) {
  tables();
  int i = (int)(phase >> 24);
  int64_t c = rot_cos_table[i], s = rot_sin_table[i];
  *wi = (int)((xi * c + xq * s + 32) >> 6);
  *wq = (int)((xq * c - xi * s + 32) >> 6);
}

/* ========================================================================== */
/* TRANSFORMS                                                                  */
/* ========================================================================== */

int32_t nen_acq_twiddle_cos(int t) { return (int32_t)lround(16384.0 * cos(two_pi * (t & 8191) / 8192.0)); }
int32_t nen_acq_twiddle_sin(int t) { return (int32_t)lround(16384.0 * sin(two_pi * (t & 8191) / 8192.0)); }

unsigned nen_acq_bitrev(unsigned p, int log2_points) {
  unsigned r = 0;
  for (int b = 0; b < log2_points; b++) r |= ((p >> b) & 1u) << (log2_points - 1 - b);
  return r;
}

typedef struct {
  int64_t re, im;
} cpx64_t;

typedef struct {
  int inverse;
  int wraps;
} fft_ctx_t;

/* every stored rail value is held to the 24-bit rail, as the pipeline registers hold it */
static int64_t rail(fft_ctx_t *ctx, int64_t v) {
  const int64_t half = 1ll << (NEN_ACQ_FFT_WIDTH - 1);
  if (v >= -half && v < half) return v;
  ctx->wraps++;
  int64_t m = v & ((half << 1) - 1);
  return m >= half ? m - (half << 1) : m;
}

static cpx64_t cadd(fft_ctx_t *ctx, cpx64_t a, cpx64_t b) {
  cpx64_t r = {rail(ctx, a.re + b.re), rail(ctx, a.im + b.im)};
  return r;
}

static cpx64_t csub(fft_ctx_t *ctx, cpx64_t a, cpx64_t b) {
  cpx64_t r = {rail(ctx, a.re - b.re), rail(ctx, a.im - b.im)};
  return r;
}

/* times -j */
static cpx64_t cmj(cpx64_t a) {
  cpx64_t r = {a.im, -a.re};
  return r;
}

/* times +j */
static cpx64_t cpj(cpx64_t a) {
  cpx64_t r = {-a.im, a.re};
  return r;
}

/* R(z * W_N^e) forward, R(z * W_N^-e) inverse */
static cpx64_t twiddle(fft_ctx_t *ctx, cpx64_t z, long e, int log2n) {
  long t = (e << (NEN_ACQ_MAX_LOG2 - log2n)) & (NEN_ACQ_TWIDDLES - 1);
  int64_t wr = tw_cos_table[t];
  int64_t wi = ctx->inverse ? tw_sin_table[t] : -tw_sin_table[t];
  cpx64_t r = {rail(ctx, (z.re * wr - z.im * wi + 8192) >> 14), rail(ctx, (z.re * wi + z.im * wr + 8192) >> 14)};
  return r;
}

/* DIF_N of x[0..N-1] into out[offset + k * stride]; scratch holds 2N values */
static void dif(fft_ctx_t *ctx, int log2n, const cpx64_t *x, cpx64_t *out, long stride, cpx64_t *scratch) {
  long n_points = 1l << log2n;
  if (log2n == 0) {
    out[0] = x[0];
    return;
  }
  cpx64_t *g = scratch;
  if (log2n & 1) {
    long half = n_points / 2;
    for (long n = 0; n < half; n++) {
      g[n] = cadd(ctx, x[n], x[n + half]);
      g[half + n] = twiddle(ctx, csub(ctx, x[n], x[n + half]), n, log2n);
    }
    dif(ctx, log2n - 1, g, out, 2 * stride, scratch + n_points);
    dif(ctx, log2n - 1, g + half, out + stride, 2 * stride, scratch + n_points);
    return;
  }
  long quarter = n_points / 4;
  for (long n3 = 0; n3 < quarter; n3++) {
    cpx64_t a = x[n3], b = x[n3 + quarter], c = x[n3 + 2 * quarter], d = x[n3 + 3 * quarter];
    cpx64_t ac_sum = cadd(ctx, a, c), ac_diff = csub(ctx, a, c);
    cpx64_t bd_sum = cadd(ctx, b, d), bd_diff = csub(ctx, b, d);
    cpx64_t h[4];  /* index k1 + 2 k2 */
    h[0] = cadd(ctx, ac_sum, bd_sum);
    h[2] = csub(ctx, ac_sum, bd_sum);
    h[1] = cadd(ctx, ac_diff, cmj(bd_diff));
    h[3] = cadd(ctx, ac_diff, cpj(bd_diff));
    for (int r = 0; r < 4; r++) g[r * quarter + n3] = twiddle(ctx, h[r], n3 * r, log2n);
  }
  for (int r = 0; r < 4; r++)
    dif(ctx, log2n - 2, g + r * quarter, out + r * stride, 4 * stride, scratch + n_points);
}

/* IDIT_N of Z[offset + k * stride], k = 0..N-1, into y[0..N-1]; scratch holds 2N values */
static void idit(fft_ctx_t *ctx, int log2n, const cpx64_t *z, long stride, cpx64_t *y, cpx64_t *scratch) {
  long n_points = 1l << log2n;
  if (log2n == 0) {
    y[0] = z[0];
    return;
  }
  cpx64_t *a = scratch;
  if (log2n & 1) {
    long half = n_points / 2;
    idit(ctx, log2n - 1, z, 2 * stride, a, scratch + n_points);
    idit(ctx, log2n - 1, z + stride, 2 * stride, a + half, scratch + n_points);
    for (long n = 0; n < half; n++) {
      cpx64_t b1 = twiddle(ctx, a[half + n], n, log2n);
      y[n] = cadd(ctx, a[n], b1);
      y[n + half] = csub(ctx, a[n], b1);
    }
    return;
  }
  long quarter = n_points / 4;
  for (int r = 0; r < 4; r++)
    idit(ctx, log2n - 2, z + r * stride, 4 * stride, a + r * quarter, scratch + n_points);
  for (long n3 = 0; n3 < quarter; n3++) {
    cpx64_t b[4];
    for (int r = 0; r < 4; r++) b[r] = twiddle(ctx, a[r * quarter + n3], n3 * r, log2n);
    /* y[n3 + m N/4] = sum of b[r] * j^(r m mod 4), as (b0 + b2 j^2m) + (b1 j^m + b3 j^3m) */
    cpx64_t even_sum = cadd(ctx, b[0], b[2]), even_diff = csub(ctx, b[0], b[2]);
    cpx64_t odd_sum = cadd(ctx, b[1], b[3]), odd_diff = csub(ctx, b[1], b[3]);
    y[n3] = cadd(ctx, even_sum, odd_sum);
    y[n3 + quarter] = cadd(ctx, even_diff, cpj(odd_diff));
    y[n3 + 2 * quarter] = csub(ctx, even_sum, odd_sum);
    y[n3 + 3 * quarter] = cadd(ctx, even_diff, cmj(odd_diff));
  }
}

static int transform(int inverse, int log2_points, const nen_acq_cpx_t *in, nen_acq_cpx_t *out) {
  if (log2_points < 0 || log2_points > NEN_ACQ_MAX_LOG2) return -1;
  tables();
  long n_points = 1l << log2_points;
  cpx64_t *x = (cpx64_t *)malloc(sizeof(cpx64_t) * (size_t)n_points * 4);
  cpx64_t *y = x + n_points, *scratch = x + 2 * n_points;
  fft_ctx_t ctx = {inverse, 0};
  for (long n = 0; n < n_points; n++) {
    x[n].re = rail(&ctx, in[n].re);
    x[n].im = rail(&ctx, in[n].im);
  }
  if (inverse) idit(&ctx, log2_points, x, 1, y, scratch);
  else dif(&ctx, log2_points, x, y, 1, scratch);
  for (long n = 0; n < n_points; n++) {
    out[n].re = (int32_t)y[n].re;
    out[n].im = (int32_t)y[n].im;
  }
  free(x);
  return ctx.wraps;
}

int nen_acq_dif(int log2_points, const nen_acq_cpx_t *x, nen_acq_cpx_t *X) { return transform(0, log2_points, x, X); }

int nen_acq_idit(int log2_points, const nen_acq_cpx_t *Z, nen_acq_cpx_t *y) { return transform(1, log2_points, Z, y); }

int nen_acq_fft_stream(int inverse, int log2_points, const nen_acq_cpx_t *in, nen_acq_cpx_t *out) {
  if (log2_points < 0 || log2_points > NEN_ACQ_MAX_LOG2) return -1;
  long n_points = 1l << log2_points;
  nen_acq_cpx_t *tmp = (nen_acq_cpx_t *)malloc(sizeof(nen_acq_cpx_t) * (size_t)n_points);
  int wraps;
  if (inverse) {
    for (long p = 0; p < n_points; p++) tmp[nen_acq_bitrev((unsigned)p, log2_points)] = in[p];
    wraps = nen_acq_idit(log2_points, tmp, out);
  } else {
    wraps = nen_acq_dif(log2_points, in, tmp);
    for (long p = 0; p < n_points; p++) out[p] = tmp[nen_acq_bitrev((unsigned)p, log2_points)];
  }
  free(tmp);
  return wraps;
}
