/* Second reference for the acquisition FFT testbench, written from the recursions of the
   acquisition specification (FFT section) separately from the C model. Every rail value is held
   to 24 bits, and since additions wrap modulo 2^24 their order does not matter. */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>

#define REF_TABLE 8192
#define REF_TABLE_LOG2 13
#define REF_MAX_POINTS 8192

typedef struct {
  int64_t re, im;
} ref_cpx;

static int64_t ref_cos[REF_TABLE], ref_sin[REF_TABLE];
static int ref_ready;

static void ref_tables(void) {
  if (ref_ready) return;
  for (int t = 0; t < REF_TABLE; t++) {
    double angle = 2.0 * M_PI * (double)t / (double)REF_TABLE;
    ref_cos[t] = lround(16384.0 * cos(angle));
    ref_sin[t] = lround(16384.0 * sin(angle));
  }
  ref_ready = 1;
}

static int64_t ref_rail(int64_t v) {
  int64_t m = v & 0xFFFFFF;
  return m >= 0x800000 ? m - 0x1000000 : m;
}

static ref_cpx ref_make(int64_t re, int64_t im) {
  ref_cpx r = {ref_rail(re), ref_rail(im)};
  return r;
}

/* z times j^k */
static ref_cpx ref_turn(ref_cpx z, int k) {
  switch (k & 3) {
    case 0: return z;
    case 1: return ref_make(-z.im, z.re);
    case 2: return ref_make(-z.re, -z.im);
    default: return ref_make(z.im, -z.re);
  }
}

/* R(z * W_N^e) forward, R(z * W_N^-e) inverse */
static ref_cpx ref_rotate(ref_cpx z, long e, int log2n, int inverse) {
  long t = (e * (REF_TABLE >> log2n)) % REF_TABLE;
  int64_t wr = ref_cos[t];
  int64_t wi = inverse ? ref_sin[t] : -ref_sin[t];
  return ref_make((z.re * wr - z.im * wi + 8192) >> 14, (z.re * wi + z.im * wr + 8192) >> 14);
}

/* DIF_N, natural order in and out */
static void ref_dif(int log2n, const ref_cpx *x, ref_cpx *X) {
  long n = 1L << log2n;
  if (log2n == 0) {
    X[0] = x[0];
    return;
  }
  ref_cpx *g = (ref_cpx *)malloc(sizeof(ref_cpx) * (size_t)n * 2);
  ref_cpx *G = g + n;
  if (log2n & 1) {
    long h = n / 2;
    for (long i = 0; i < h; i++) {
      g[i] = ref_make(x[i].re + x[i + h].re, x[i].im + x[i + h].im);
      g[h + i] = ref_rotate(ref_make(x[i].re - x[i + h].re, x[i].im - x[i + h].im), i, log2n, 0);
    }
    ref_dif(log2n - 1, g, G);
    ref_dif(log2n - 1, g + h, G + h);
    for (long k = 0; k < h; k++) {
      X[2 * k] = G[k];
      X[2 * k + 1] = G[h + k];
    }
  } else {
    long q = n / 4;
    for (long n3 = 0; n3 < q; n3++) {
      for (int k1 = 0; k1 < 2; k1++) {
        for (int k2 = 0; k2 < 2; k2++) {
          /* h(k1, k2) = sum over m of x[n3 + m N/4] (-j)^(m (k1 + 2 k2)) */
          int r = k1 + 2 * k2;
          int64_t re = 0, im = 0;
          for (int m = 0; m < 4; m++) {
            ref_cpx v = ref_turn(x[n3 + m * q], 4 - (m * r) % 4);
            re += v.re;
            im += v.im;
          }
          g[r * q + n3] = ref_rotate(ref_make(re, im), n3 * r, log2n, 0);
        }
      }
    }
    for (int r = 0; r < 4; r++) ref_dif(log2n - 2, g + r * q, G + r * q);
    for (long k3 = 0; k3 < q; k3++)
      for (int r = 0; r < 4; r++) X[r + 4 * k3] = G[r * q + k3];
  }
  free(g);
}

/* IDIT_N, natural order in and out */
static void ref_idit(int log2n, const ref_cpx *Z, ref_cpx *y) {
  long n = 1L << log2n;
  if (log2n == 0) {
    y[0] = Z[0];
    return;
  }
  ref_cpx *z = (ref_cpx *)malloc(sizeof(ref_cpx) * (size_t)n * 2);
  ref_cpx *A = z + n;
  if (log2n & 1) {
    long h = n / 2;
    for (long k = 0; k < h; k++) {
      z[k] = Z[2 * k];
      z[h + k] = Z[2 * k + 1];
    }
    ref_idit(log2n - 1, z, A);
    ref_idit(log2n - 1, z + h, A + h);
    for (long i = 0; i < h; i++) {
      ref_cpx b = ref_rotate(A[h + i], i, log2n, 1);
      y[i] = ref_make(A[i].re + b.re, A[i].im + b.im);
      y[i + h] = ref_make(A[i].re - b.re, A[i].im - b.im);
    }
  } else {
    long q = n / 4;
    for (int r = 0; r < 4; r++)
      for (long k3 = 0; k3 < q; k3++) z[r * q + k3] = Z[r + 4 * k3];
    for (int r = 0; r < 4; r++) ref_idit(log2n - 2, z + r * q, A + r * q);
    for (long n3 = 0; n3 < q; n3++) {
      ref_cpx b[4];
      for (int r = 0; r < 4; r++) b[r] = ref_rotate(A[r * q + n3], n3 * r, log2n, 1);
      for (int m = 0; m < 4; m++) {
        int64_t re = 0, im = 0;
        for (int r = 0; r < 4; r++) {
          ref_cpx v = ref_turn(b[r], (r * m) % 4);
          re += v.re;
          im += v.im;
        }
        y[n3 + m * q] = ref_make(re, im);
      }
    }
  }
  free(z);
}

static long ref_bitrev(long p, int log2n) {
  long r = 0;
  for (int b = 0; b < log2n; b++) r |= ((p >> b) & 1) << (log2n - 1 - b);
  return r;
}

#ifdef __cplusplus
extern "C" {
#endif

/* One block in stream order, put and read back point by point: forward takes x[p] and gives
   X[bitrev(p)], inverse takes Z[bitrev(p)] and gives y[p]. */
static int ref_in_re[REF_MAX_POINTS], ref_in_im[REF_MAX_POINTS];
static int ref_out_re[REF_MAX_POINTS], ref_out_im[REF_MAX_POINTS];

void acq_fft_ref_put(int position, int re, int im) {
  ref_in_re[position & (REF_MAX_POINTS - 1)] = re;
  ref_in_im[position & (REF_MAX_POINTS - 1)] = im;
}

void acq_fft_ref_get(int position, int *re, int *im) {
  *re = ref_out_re[position & (REF_MAX_POINTS - 1)];
  *im = ref_out_im[position & (REF_MAX_POINTS - 1)];
}

/* Returns -1 for a size out of range. */
int acq_fft_ref_run(int inverse, int log2n) {
  if (log2n < 0 || log2n > REF_TABLE_LOG2) return -1;
  ref_tables();
  long n = 1L << log2n;
  ref_cpx *a = (ref_cpx *)malloc(sizeof(ref_cpx) * (size_t)n * 2);
  ref_cpx *b = a + n;
  for (long p = 0; p < n; p++) {
    long i = inverse ? ref_bitrev(p, log2n) : p;
    a[i] = ref_make(ref_in_re[p], ref_in_im[p]);
  }
  if (inverse) ref_idit(log2n, a, b);
  else ref_dif(log2n, a, b);
  for (long p = 0; p < n; p++) {
    long i = inverse ? p : ref_bitrev(p, log2n);
    ref_out_re[p] = (int)b[i].re;
    ref_out_im[p] = (int)b[i].im;
  }
  free(a);
  return 0;
}

#ifdef __cplusplus
}
#endif
