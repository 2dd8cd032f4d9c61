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

/* ========================================================================== */
/* JOBS                                                                        */
/* ========================================================================== */

unsigned nen_acq_job_points(const nen_acq_job_t *job) {
  return job->coherent * job->noncoherent * (1u << job->log2_points);
}

int nen_acq_job_legal(const nen_acq_job_t *job, unsigned max_points, unsigned snapshot_points) {
  if (job->band > 1 || job->capture > NEN_ACQ_REUSE) return 0;
  if (job->resample_step < (1u << 16) || job->requant_shift > 15) return 0;
  if (job->log2_points < NEN_ACQ_MIN_LOG2 || job->log2_points > NEN_ACQ_MAX_LOG2) return 0;
  if ((1u << job->log2_points) > max_points) return 0;
  if (job->half > 1) return 0;
  if (job->coherent < 1 || job->coherent > 32 || job->noncoherent < 1 || job->noncoherent > 32) return 0;
  if (job->code.length == 0 || job->start_chip >= job->code.length) return 0;
  if (job->code_step == 0) return 0;
  if (job->bins < 1 || job->bins > NEN_ACQ_MAX_BINS) return 0;
  if ((uint64_t)job->coherent * job->noncoherent * (1u << job->log2_points) > snapshot_points) return 0;

  /* A replica that runs past one primary period repeats, so the correlation has an alias of the best peak. */
  uint64_t lags = job->half ? (1u << job->log2_points) / 2 : (1u << job->log2_points);
  if ((lags - 1) * job->code_step >= (uint64_t)job->code.length << 32) return 0;
  return 1;
}

/* ========================================================================== */
/* CAPTURE                                                                     */
/* ========================================================================== */

static int sample_i(uint8_t s) { return (int)((int8_t)(uint8_t)(s << 4) >> 4); }
static int sample_q(uint8_t s) { return (int)((int8_t)s >> 4); }
static uint8_t pack(int i, int q) { return (uint8_t)(((q & 0xf) << 4) | (i & 0xf)); }

static int requant(int64_t v, unsigned shift) {
  int64_t r = (v + (shift > 0 ? (1ll << (shift - 1)) : 0)) >> shift;
  return (int)(r > 7 ? 7 : (r < -8 ? -8 : r));
}

long nen_acq_capture(const nen_acq_job_t *job, const uint8_t *samples, long count, uint8_t *points) {
  unsigned total = nen_acq_job_points(job), made = 0;
  uint32_t phase = 0, resample = 0;
  int64_t sum_i = 0, sum_q = 0;
  for (long s = 0; s < count; s++) {
    int mi, mq;
    nen_acq_rotate(sample_i(samples[s]), sample_q(samples[s]), phase, &mi, &mq);
    phase += (uint32_t)job->mix_step;
    sum_i += mi;
    sum_q += mq;
    uint64_t next = (uint64_t)resample + job->resample_step;
    resample = (uint32_t)next;
    if (next >> 32) {
      points[made++] = pack(requant(sum_i, job->requant_shift), requant(sum_q, job->requant_shift));
      sum_i = sum_q = 0;
      if (made == total) return s + 1;
    }
  }
  return -1;
}

/* ========================================================================== */
/* REPLICA                                                                     */
/* ========================================================================== */

static unsigned parity14(unsigned x) {
  unsigned p = 0;
  for (; x; x &= x - 1) p ^= 1u;
  return p;
}

typedef struct {
  const nen_code_cfg_t *cfg;
  const uint64_t *ram;
  unsigned g1, g2, count1, count2, chip;
} replica_gen_t;

static void gen_reload(replica_gen_t *g) {
  g->g1 = g->cfg->g1_init & 0x3fffu;
  g->g2 = g->cfg->g2_init & 0x3fffu;
  g->count1 = g->count2 = 0;
  g->chip = 0;
}

static int gen_chip(const replica_gen_t *g) {
  if (g->cfg->source == NEN_CODE_MEMORY) {
    uint64_t word = g->ram[(g->cfg->memory_base + g->chip / 64) % NEN_CODE_RAM_WORDS];
    return (int)((word >> (g->chip % 64)) & 1u);
  }
  return (int)(parity14(g->g1 & g->cfg->g1_output) ^ parity14(g->g2 & g->cfg->g2_output));
}

static void gen_step(replica_gen_t *g) {
  const nen_code_cfg_t *c = g->cfg;
  if (c->source == NEN_CODE_LFSR) {
    unsigned f1 = parity14(g->g1 & c->g1_feedback), f2 = parity14(g->g2 & c->g2_feedback);
    g->g1 = ((g->g1 << 1) | f1) & 0x3fffu;
    g->g2 = ((g->g2 << 1) | f2) & 0x3fffu;
    g->count1++;
    g->count2++;
    if (c->g1_restart && g->count1 == c->g1_restart) {
      g->g1 = c->g1_init & 0x3fffu;
      g->count1 = 0;
    }
    if (c->g2_restart && g->count2 == c->g2_restart) {
      g->g2 = c->g2_init & 0x3fffu;
      g->count2 = 0;
    }
  }
  if (g->chip + 1u == c->length) gen_reload(g);
  else g->chip++;
}

int nen_acq_replica(const nen_acq_job_t *job, const uint64_t *code_ram, int8_t *replica) {
  static const uint64_t no_ram[NEN_CODE_RAM_WORDS] = {0};
  if (job->code.length == 0 || job->log2_points > NEN_ACQ_MAX_LOG2) return -1;
  replica_gen_t g = {&job->code, code_ram ? code_ram : no_ram, 0, 0, 0, 0, 0};
  gen_reload(&g);
  for (unsigned k = 0; k < job->start_chip; k++) gen_step(&g);
  unsigned n_points = 1u << job->log2_points;
  uint32_t phase = 0;
  for (unsigned p = 0; p < n_points; p++) {
    replica[p] = (job->half && p >= n_points / 2) ? 0 : (gen_chip(&g) ? -1 : 1);
    uint64_t next = (uint64_t)phase + job->code_step;
    phase = (uint32_t)next;
    if (next >> 32) gen_step(&g);
  }
  return 0;
}

static int32_t sat16(int64_t v) { return (int32_t)(v > 32767 ? 32767 : (v < -32768 ? -32768 : v)); }

int nen_acq_code_spectrum(const nen_acq_job_t *job, const uint64_t *code_ram, nen_acq_cpx_t *spectrum) {
  unsigned n_points = 1u << job->log2_points;
  int8_t *replica = (int8_t *)malloc(n_points);
  nen_acq_cpx_t *c = (nen_acq_cpx_t *)malloc(sizeof(nen_acq_cpx_t) * n_points);
  if (nen_acq_replica(job, code_ram, replica)) {
    free(replica);
    free(c);
    return -1;
  }
  /* the replica is scaled to 2^(15 - log2 N) before the transform, and its spectrum is only saturated */
  int32_t amplitude = 1 << (15 - (int)job->log2_points);
  for (unsigned p = 0; p < n_points; p++) {
    c[p].re = replica[p] * amplitude;
    c[p].im = 0;
  }
  int wraps = nen_acq_dif((int)job->log2_points, c, spectrum);
  for (unsigned k = 0; k < n_points; k++) {
    spectrum[k].re = sat16(spectrum[k].re);
    spectrum[k].im = sat16(spectrum[k].im);
  }
  free(replica);
  free(c);
  return wraps;
}

/* ========================================================================== */
/* SEARCH                                                                      */
/* ========================================================================== */

static int64_t wrap_signed(int64_t v, int width, long *wraps) {
  int64_t half = 1ll << (width - 1);
  if (v >= -half && v < half) return v;
  (*wraps)++;
  int64_t m = v & ((half << 1) - 1);
  return m >= half ? m - (half << 1) : m;
}

static unsigned lag_distance(unsigned a, unsigned b, unsigned n_points, unsigned half) {
  unsigned d = a > b ? a - b : b - a;
  if (!half && n_points - d < d) d = n_points - d;
  return d;
}

void nen_acq_decide(const nen_acq_job_t *job, const uint64_t *table, nen_acq_result_t *r) {
  unsigned n_points = 1u << job->log2_points;
  unsigned lags = job->half ? n_points / 2 : n_points;
  unsigned log2_lags = job->half ? job->log2_points - 1 : job->log2_points;
  r->noise = 0;

  /* peak and in-bin second: a lag ranks above another by value, then by the lower lag */
  for (unsigned b = 0; b < job->bins; b++) {
    const uint64_t *a = table + (size_t)b * n_points;
    r->peak[b] = a[0];
    r->phase[b] = 0;
    for (unsigned n = 0; n < lags; n++) {
      r->noise += a[n];
      if (a[n] > r->peak[b]) {
        r->peak[b] = a[n];
        r->phase[b] = n;
      }
    }
    r->bin_second_valid[b] = 0;
    r->bin_second[b] = 0;
    r->bin_second_phase[b] = 0;
    for (unsigned n = 0; n < lags; n++) {
      if (lag_distance(n, r->phase[b], n_points, job->half) <= 2) continue;
      if (!r->bin_second_valid[b] || a[n] > r->bin_second[b]) {
        r->bin_second[b] = a[n];
        r->bin_second_phase[b] = n;
        r->bin_second_valid[b] = 1;
      }
    }
  }

  r->best = r->peak[0];
  r->best_bin = 0;
  for (unsigned b = 1; b < job->bins; b++)
    if (r->peak[b] > r->best) {
      r->best = r->peak[b];
      r->best_bin = b;
    }
  r->best_phase = r->phase[r->best_bin];
  r->second_bin = r->best_bin;
  r->second_valid = r->bin_second_valid[r->best_bin];
  r->second = r->bin_second[r->best_bin];
  r->second_phase = r->bin_second_phase[r->best_bin];
  unsigned __int128 lhs = (unsigned __int128)r->best * job->bins;
  lhs <<= log2_lags + 8;
  unsigned __int128 rhs = (unsigned __int128)job->threshold * r->noise;
  r->detected = lhs > rhs;
}

int nen_acq_search(const nen_acq_job_t *job, const uint8_t *points, const uint64_t *code_ram,
                   nen_acq_result_t *r, uint64_t *table) {
  if (!nen_acq_job_legal(job, NEN_ACQ_MAX_POINTS, NEN_ACQ_SNAPSHOT_POINTS)) return -1;
  unsigned n_points = 1u << job->log2_points;
  int log2n = (int)job->log2_points;
  size_t table_size = (size_t)job->bins * n_points;
  uint64_t *own_table = table ? table : (uint64_t *)malloc(sizeof(uint64_t) * table_size);
  nen_acq_cpx_t *spectrum = (nen_acq_cpx_t *)malloc(sizeof(nen_acq_cpx_t) * n_points * 4);
  nen_acq_cpx_t *w = spectrum + n_points, *big_w = w + n_points, *y = big_w + n_points;
  int64_t *coherent = (int64_t *)malloc(sizeof(int64_t) * n_points * 2);
  memset(r, 0, sizeof(*r));
  r->fft_wraps = nen_acq_code_spectrum(job, code_ram, spectrum);

  for (unsigned b = 0; b < job->bins; b++) {
    uint32_t freq = job->doppler_start + b * job->doppler_step;
    uint64_t *power = own_table + (size_t)b * n_points;
    memset(power, 0, sizeof(uint64_t) * n_points);
    for (unsigned g = 0; g < job->noncoherent; g++) {
      memset(coherent, 0, sizeof(int64_t) * n_points * 2);
      for (unsigned jj = 0; jj < job->coherent; jj++) {
        unsigned block = g * job->coherent + jj;
        for (unsigned n = 0; n < n_points; n++) {
          uint32_t t = block * n_points + n;
          nen_acq_rotate(sample_i(points[t]), sample_q(points[t]), t * freq, &w[n].re, &w[n].im);
        }
        r->fft_wraps += nen_acq_dif(log2n, w, big_w);
        for (unsigned k = 0; k < n_points; k++) {
          int64_t wr = big_w[k].re, wi = big_w[k].im, cr = spectrum[k].re, ci = spectrum[k].im;
          big_w[k].re = (int32_t)((wr * cr + wi * ci + 65536) >> 17);
          big_w[k].im = (int32_t)((wi * cr - wr * ci + 65536) >> 17);
        }
        r->fft_wraps += nen_acq_idit(log2n, big_w, y);
        for (unsigned n = 0; n < n_points; n++) {
          coherent[2 * n] = wrap_signed(coherent[2 * n] + y[n].re, 20, &r->coherent_wraps);
          coherent[2 * n + 1] = wrap_signed(coherent[2 * n + 1] + y[n].im, 20, &r->coherent_wraps);
        }
      }
      for (unsigned n = 0; n < n_points; n++) {
        uint64_t sum = power[n] + (uint64_t)(coherent[2 * n] * coherent[2 * n]) +
                       (uint64_t)(coherent[2 * n + 1] * coherent[2 * n + 1]);
        if (sum >> 38) {
          r->power_wraps++;
          sum &= (1ull << 38) - 1;
        }
        power[n] = sum;
      }
    }
  }

  nen_acq_decide(job, own_table, r);
  if (!table) free(own_table);
  free(spectrum);
  free(coherent);
  return 0;
}

/* ========================================================================== */
/* RECORDS                                                                     */
/* ========================================================================== */

static void put(uint64_t *word, unsigned low, unsigned width, uint64_t value) {
  uint64_t mask = width == 64 ? ~0ull : ((1ull << width) - 1);
  *word |= (value & mask) << low;
}

static void header(const nen_acq_job_t *job, const nen_acq_outcome_t *o, unsigned kind, nen_acq_record_t *rec) {
  memset(rec, 0, sizeof(*rec));
  uint64_t *w = &rec->word[0][0];
  unsigned valid = o->status == NEN_ACQ_DONE && !(o->gap || o->overflow || o->overrun || o->blanked);
  put(w, 0, 8, kind);
  put(w, 8, 8, job->tag);
  put(w, 32, 1, valid);
  put(w, 33, 1, o->gap);
  put(w, 34, 1, o->overflow);
  put(w, 35, 1, o->overrun);
  put(w, 36, 1, o->blanked);
  put(w, 39, 1, o->band);
  put(w, 40, 8, o->band_gen);
  rec->word[0][1] = o->index;
}

int nen_acq_records(const nen_acq_job_t *job, const nen_acq_outcome_t *o, const nen_acq_result_t *r,
                    nen_acq_record_t *records) {
  int count = 0;
  if (o->status == NEN_ACQ_DONE && r) {
    for (unsigned first = 0; first < job->bins; first += NEN_ACQ_BINS_PER_RECORD) {
      nen_acq_record_t *rec = &records[count++];
      header(job, o, 0x06, rec);
      put(&rec->word[0][0], 48, 16, first);
      for (unsigned e = 0; e < NEN_ACQ_BINS_PER_RECORD && first + e < job->bins; e++) {
        unsigned b = first + e;
        uint64_t *entry = &rec->word[1 + e / 2][e % 2];
        put(entry, 0, 38, r->peak[b]);
        put(entry, 38, 13, r->phase[b]);
        put(entry, 51, 7, b);
        put(entry, 63, 1, 1);
      }
    }
  }

  nen_acq_record_t *rec = &records[count++];
  header(job, o, 0x05, rec);
  uint64_t *w0 = &rec->word[0][0];
  put(w0, 48, 3, o->status);
  put(w0, 53, 1, job->half);
  put(w0, 54, 1, o->captured);
  put(w0, 56, 4, job->log2_points);
  if (o->status == NEN_ACQ_DONE && r) {
    put(w0, 51, 1, r->detected);
    put(w0, 52, 1, r->second_valid);
    put(&rec->word[1][0], 0, 38, r->best);
    put(&rec->word[1][0], 38, 13, r->best_phase);
    put(&rec->word[1][0], 51, 7, r->best_bin);
    put(&rec->word[1][1], 0, 38, r->second);
    put(&rec->word[1][1], 38, 13, r->second_phase);
    put(&rec->word[1][1], 51, 7, r->second_bin);
    rec->word[2][0] = r->noise;
  }
  put(&rec->word[2][1], 0, 32, o->search_cycles);
  put(&rec->word[2][1], 32, 32, o->points);
  put(&rec->word[3][0], 0, 32, job->doppler_start);
  put(&rec->word[3][0], 32, 32, job->doppler_step);
  put(&rec->word[3][1], 0, 7, job->bins);
  put(&rec->word[3][1], 8, 8, job->coherent);
  put(&rec->word[3][1], 16, 8, job->noncoherent);
  put(&rec->word[3][1], 24, 16, job->threshold);
  return count;
}
