#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "../../gen/nen_gen.h"
#include "../../model/nen_model.h"
#include "../../model/nen_model_fe.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define FS 48.0e6
#define MASK48 0xffffffffffffull
#define CPU_LIMIT_S 120.0

typedef __int128 i128;

static int checks, failures;
static const char *current_case;
static clock_t started;

static void check(int ok, const char *fmt, ...) {
  checks++;
  if (ok) return;
  failures++;
  va_list ap;
  va_start(ap, fmt);
  fprintf(stderr, "FAIL [%s] ", current_case);
  vfprintf(stderr, fmt, ap);
  fputc('\n', stderr);
  va_end(ap);
}

/* ========================================================================== */
/* CASE FILE                                                                   */
/* ========================================================================== */

typedef struct {
  char kind[32];
  int count;
  char key[24][32];
  char value[24][64];
} case_t;

static double get(const case_t *c, const char *key, double fallback) {
  for (int i = 0; i < c->count; i++)
    if (!strcmp(c->key[i], key)) return strtod(c->value[i], NULL);
  return fallback;
}

static long long get_int(const case_t *c, const char *key, long long fallback) {
  for (int i = 0; i < c->count; i++)
    if (!strcmp(c->key[i], key)) return strtoll(c->value[i], NULL, 0);
  return fallback;
}

static int parse_line(char *line, case_t *c) {
  memset(c, 0, sizeof(*c));
  char *tok = strtok(line, " \t\r\n");
  if (!tok || tok[0] == '#') return 0;
  snprintf(c->kind, sizeof c->kind, "%s", tok);
  while ((tok = strtok(NULL, " \t\r\n")) && c->count < 24) {
    char *eq = strchr(tok, '=');
    if (!eq) continue;
    *eq = 0;
    snprintf(c->key[c->count], 32, "%s", tok);
    snprintf(c->value[c->count], 64, "%s", eq + 1);
    c->count++;
  }
  return 1;
}

/* ========================================================================== */
/* HELPERS                                                                     */
/* ========================================================================== */

static uint8_t pack(int i, int q) { return (uint8_t)(((q & 0xf) << 4) | (i & 0xf)); }

static int clip4(double v) {
  long r = lround(v);
  if (r > 7) r = 7;
  if (r < -8) r = -8;
  return (int)r;
}

static void base_cfg(nen_chan_cfg_t *cfg, int length, uint64_t start) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->start_block = start / NEN_BLOCK_SAMPLES;
  cfg->code.source = NEN_CODE_MEMORY;
  cfg->code.length = (uint16_t)length;
  cfg->mode = NEN_MODE_VECTOR;
  cfg->int_periods = 1;
  cfg->first_dump_epoch = 0x7fffffff;
  cfg->tap_offset[NEN_TAP_VERY_EARLY] = 64;
  cfg->tap_offset[NEN_TAP_EARLY] = 32;
  cfg->tap_offset[NEN_TAP_PROMPT] = 0;
  cfg->tap_offset[NEN_TAP_LATE] = -32;
  cfg->tap_offset[NEN_TAP_VERY_LATE] = -64;
  cfg->tap_offset[NEN_TAP_NOISE] = 256;
}

/* ring samples from start to end, then a memory code, drawn from rng in this order */
static nen_ring_t *random_ring(nen_rng_t *rng, uint64_t start, uint64_t end) {
  nen_ring_t *ring = nen_ring_new();
  for (uint64_t n = start; n < end; n++) nen_ring_write(ring, n, (uint8_t)nen_rng_next(rng));
  return ring;
}

static uint8_t *random_code(nen_rng_t *rng, uint32_t length) {
  uint8_t *code = (uint8_t *)malloc(length);
  for (uint32_t j = 0; j < length; j++) code[j] = (uint8_t)(nen_rng_next(rng) & 1);
  return code;
}

/* exact carrier and code state after n steps from the start, by closed form */
typedef struct {
  uint32_t P;
  int32_t W;
  uint64_t F;
  uint32_t K;
  uint32_t E;
} closed_t;

static closed_t closed_form(uint32_t P0, int32_t Sc, uint64_t F0, uint32_t K0, uint64_t Sk, uint32_t L, uint64_t n) {
  closed_t c;
  i128 carr = (i128)P0 + (i128)Sc * (i128)n;
  i128 whole = carr >= 0 ? carr >> 32 : -((-carr + ((i128)1 << 32) - 1) >> 32);
  c.P = (uint32_t)(carr - whole * ((i128)1 << 32));
  c.W = (int32_t)(uint32_t)(uint64_t)whole;
  i128 code = (i128)F0 + (i128)Sk * (i128)n;
  uint64_t chips = (uint64_t)(code >> 48);
  c.F = (uint64_t)(code & (i128)MASK48);
  c.K = (uint32_t)((K0 + chips) % L);
  c.E = (uint32_t)((K0 + chips) / L);
  return c;
}

static void check_state(const nen_chan_t *ch, closed_t e, const char *where) {
  const nen_chan_state_t *s = nen_chan_state(ch);
  check(s->P == e.P && s->W == e.W, "%s n=%llu: carrier P=%u W=%d, expected P=%u W=%d", where,
        (unsigned long long)s->n, s->P, s->W, e.P, e.W);
  check(s->F == e.F && s->K == e.K && s->E == e.E, "%s n=%llu: code F=%llx K=%u E=%u, expected F=%llx K=%u E=%u",
        where, (unsigned long long)s->n, (unsigned long long)s->F, s->K, s->E, (unsigned long long)e.F, e.K, e.E);
}

typedef struct {
  nen_dump_t dump[4096];
  int count;
} dumps_t;

static void on_dump(void *user, const nen_dump_t *d) {
  dumps_t *x = (dumps_t *)user;
  if (x->count < 4096) x->dump[x->count++] = *d;
}

/* ========================================================================== */
/* CARRIER TABLE                                                               */
/* ========================================================================== */

/* rows of the specification's table, k = 0 to 15 */
static const int spec_cos_0[16] = {7, 7, 7, 7, 6, 6, 6, 5, 5, 4, 4, 3, 2, 2, 1, 0};
static const int spec_sin_0[16] = {0, 1, 2, 2, 3, 4, 4, 5, 5, 6, 6, 6, 7, 7, 7, 7};

static void test_table(void) {
  for (int k = 0; k < 64; k++) {
    int quadrant = k / 16, j = k % 16;
    /* each quarter turn rotates the first row: (c, s) -> (-s, c) */
    int c = spec_cos_0[j], s = spec_sin_0[j];
    for (int r = 0; r < quadrant; r++) {
      int t = c;
      c = -s;
      s = t;
    }
    check(nen_carrier_cos(k) == c && nen_carrier_sin(k) == s, "k=%d table (%d,%d), specification (%d,%d)", k,
          nen_carrier_cos(k), nen_carrier_sin(k), c, s);
  }
  int worst = 0;
  for (int k = 0; k < 64; k++)
    for (int i = -8; i < 8; i++)
      for (int q = -8; q < 8; q++) {
        int wi = i * nen_carrier_cos(k) + q * nen_carrier_sin(k);
        int wq = q * nen_carrier_cos(k) - i * nen_carrier_sin(k);
        if (abs(wi) > worst) worst = abs(wi);
        if (abs(wq) > worst) worst = abs(wq);
      }
  check(worst == 80, "largest wiped magnitude %d, specification says 80", worst);
}

/* ========================================================================== */
/* CW TONE                                                                     */
/* ========================================================================== */

static void test_cw(const case_t *c) {
  double freq = get(c, "freq", 1000.0), phase = get(c, "phase", 0.0), amp = get(c, "amp", 6.0);
  int samples = (int)get_int(c, "samples", 48000);
  uint64_t start = (uint64_t)get_int(c, "block", 3) * NEN_BLOCK_SAMPLES;
  nen_ring_t *ring = nen_ring_new();
  uint8_t *x = (uint8_t *)malloc((size_t)samples);
  for (int n = 0; n < samples; n++) {
    double th = 2.0 * M_PI * (freq * n / FS + phase);
    x[n] = pack(clip4(amp * cos(th)), clip4(amp * sin(th)));
    nen_ring_write(ring, start + (uint64_t)n, x[n]);
  }

  nen_chan_cfg_t cfg;
  base_cfg(&cfg, 1023, start);
  cfg.carr_step = (int32_t)llround(freq / FS * 4294967296.0);
  cfg.carr_phase = (uint32_t)(int64_t)llround(fmod(phase + 10.0, 1.0) * 4294967296.0);
  uint8_t zeros[1023] = {0};
  nen_chan_t *ch = nen_chan_new(0);
  check(nen_chan_start_table(ch, &cfg, zeros, NULL) == 0, "start");
  check(nen_chan_run(ch, ring, start + (uint64_t)samples, NULL, NULL, NULL) == NEN_RUN_DONE, "run");
  const nen_chan_state_t *s = nen_chan_state(ch);

  /* exact sum from the closed-form phase and the specification's table */
  int64_t ei = 0, eq = 0;
  double fi = 0.0, fq = 0.0;
  for (int n = 0; n < samples; n++) {
    closed_t st = closed_form(cfg.carr_phase, cfg.carr_step, 0, 0, 0, 1023, (uint64_t)n);
    int k = (int)(st.P >> 26);
    int i = nen_gen_sample_i(x[n]), q = nen_gen_sample_q(x[n]);
    ei += i * nen_carrier_cos(k) + q * nen_carrier_sin(k);
    eq += q * nen_carrier_cos(k) - i * nen_carrier_sin(k);
    double th = 2.0 * M_PI * st.P / 4294967296.0;
    fi += 7.0 * (i * cos(th) + q * sin(th));
    fq += 7.0 * (q * cos(th) - i * sin(th));
  }
  for (int t = 0; t < NEN_TAPS; t++)
    check(s->acc[t][0] == ei && s->acc[t][1] == eq, "tap %d: acc (%d,%d), exact (%lld,%lld)", t, s->acc[t][0],
          s->acc[t][1], (long long)ei, (long long)eq);

  /* floating point: the tone lands on the prompt at full amplitude and zero phase */
  double mag = hypot((double)s->acc[NEN_TAP_PROMPT][0], (double)s->acc[NEN_TAP_PROMPT][1]);
  double fmag = hypot(fi, fq);
  check(fabs(mag - fmag) < 0.03 * fmag, "magnitude %.0f against floating point %.0f", mag, fmag);
  double ang = atan2((double)s->acc[NEN_TAP_PROMPT][1], (double)s->acc[NEN_TAP_PROMPT][0]);
  check(fabs(ang) < 0.06, "residual phase %.4f rad", ang);
  check(mag > 0.9 * 7.0 * amp * samples, "magnitude %.0f below 0.9 of %.0f", mag, 7.0 * amp * samples);

  closed_t e = closed_form(cfg.carr_phase, cfg.carr_step, 0, 0, 0, 1023, (uint64_t)samples);
  check_state(ch, e, "cw end");
  nen_chan_free(ch);
  nen_ring_free(ring);
  free(x);
}

/* ========================================================================== */
/* C/A AUTOCORRELATION                                                         */
/* ========================================================================== */

static void test_ca(const case_t *c) {
  int prn = (int)get_int(c, "prn", 1);
  double chip0 = get(c, "chip", 100.0);
  double amp = get(c, "amp", 5.0);
  int samples = (int)get_int(c, "samples", 48000);
  uint64_t start = 7 * NEN_BLOCK_SAMPLES;
  const double rate = 1.023e6 / FS;
  uint8_t code[NEN_GEN_CA_LENGTH];
  nen_gen_ca_code(prn, code);

  nen_ring_t *ring = nen_ring_new();
  for (int n = 0; n < samples; n++) {
    double pos = chip0 + n * rate;
    int chip = (int)fmod(floor(pos), 1023.0);
    nen_ring_write(ring, start + (uint64_t)n, pack(code[chip] ? -(int)amp : (int)amp, 0));
  }

  /* Within a chip the correlation falls by twice the transition density per chip of lag. */
  int transitions = 0;
  for (int j = 0; j < NEN_GEN_CA_LENGTH; j++) transitions += code[j] != code[(j + 1) % NEN_GEN_CA_LENGTH];
  double density = transitions / (double)NEN_GEN_CA_LENGTH;

  /* replica offsets from -1.5 to +1.5 chips */
  double peak = 7.0 * (int)amp * samples;
  for (int step = -6; step <= 6; step++) {
    double offset = step * 0.25;
    double rep = chip0 + offset;
    nen_chan_cfg_t cfg;
    base_cfg(&cfg, 1023, start);
    cfg.code_step = (uint64_t)llround(rate * 281474976710656.0);
    double whole = floor(rep);
    cfg.code_chip = (uint16_t)fmod(whole + 1023.0, 1023.0);
    cfg.code_frac = (uint64_t)llround((rep - whole) * 281474976710656.0) & MASK48;
    nen_chan_t *ch = nen_chan_new(1);
    check(nen_chan_start_table(ch, &cfg, code, NULL) == 0, "start");
    check(nen_chan_run(ch, ring, start + (uint64_t)samples, NULL, NULL, NULL) == NEN_RUN_DONE, "run");
    const nen_chan_state_t *s = nen_chan_state(ch);

    /* floating-point replica at the exact tap position; the design truncates it to 1/64 chip */
    double rate_q = (double)cfg.code_step / 281474976710656.0;
    double start_pos = cfg.code_chip + (double)cfg.code_frac / 281474976710656.0;
    for (int t = 0; t < NEN_TAPS; t++) {
      double lag = offset + cfg.tap_offset[t] / 64.0;
      double triangle = fabs(lag) < 1.0 ? peak * (1.0 - 2.0 * density * fabs(lag)) : 0.0;
      double direct = 0.0;
      for (int n = 0; n < samples; n++) {
        double pos = start_pos + n * rate_q + cfg.tap_offset[t] / 64.0;
        int chip = (int)fmod(floor(pos) + 10230.0, 1023.0);
        double sig = code[(int)fmod(floor(chip0 + n * rate), 1023.0)] ? -(int)amp : (int)amp;
        direct += sig * 7.0 * (code[chip] ? -1.0 : 1.0);
      }
      double tol = peak / 64.0 + 0.005 * peak;
      check(fabs(s->acc[t][0] - direct) < tol, "PRN %d replica %+.2f tap %d: I %d, floating point %.0f +- %.0f",
            prn, offset, t, s->acc[t][0], direct, tol);
      check(fabs(direct - triangle) < 0.015 * peak + (fabs(lag) >= 1.0 ? 0.05 * peak : 0.0),
            "PRN %d replica %+.2f tap %d: correlation %.0f off the triangle %.0f", prn, offset, t, direct, triangle);
      check(s->acc[t][1] == 0, "PRN %d tap %d: Q %d with no carrier", prn, t, s->acc[t][1]);
    }
    if (step == 0) {
      check(s->acc[NEN_TAP_PROMPT][0] > s->acc[NEN_TAP_EARLY][0] && s->acc[NEN_TAP_PROMPT][0] > s->acc[NEN_TAP_LATE][0],
            "prompt is not the peak");
      check(abs(s->acc[NEN_TAP_EARLY][0] - s->acc[NEN_TAP_LATE][0]) < 0.02 * peak, "early %d and late %d unequal",
            s->acc[NEN_TAP_EARLY][0], s->acc[NEN_TAP_LATE][0]);
    }
    nen_chan_free(ch);
  }
  nen_ring_free(ring);
}

/* ========================================================================== */
/* NCO CONTINUITY ACROSS PASSES                                                */
/* ========================================================================== */

static void test_continuity(const case_t *c) {
  int32_t sc = (int32_t)get_int(c, "carr_step", 123456789);
  uint32_t p0 = (uint32_t)get_int(c, "carr_phase", 0x9abcdef0);
  uint64_t sk = (uint64_t)get_int(c, "code_step", 5997506900000ll);
  uint64_t f0 = (uint64_t)get_int(c, "code_frac", 0x123456789abcll);
  uint32_t k0 = (uint32_t)get_int(c, "chip", 17);
  uint32_t length = (uint32_t)get_int(c, "length", 1023);
  int blocks = (int)get_int(c, "blocks", 40);
  nen_rng_t rng;
  nen_rng_seed(&rng, (uint64_t)get_int(c, "seed", 1));

  uint64_t start = 1000 * NEN_BLOCK_SAMPLES, end = start + (uint64_t)blocks * NEN_BLOCK_SAMPLES;
  nen_ring_t *ring = random_ring(&rng, start, end);
  uint8_t *code = random_code(&rng, length);

  nen_chan_cfg_t cfg;
  base_cfg(&cfg, (int)length, start);
  cfg.carr_step = sc;
  cfg.carr_phase = p0;
  cfg.code_step = sk;
  cfg.code_frac = f0;
  cfg.code_chip = (uint16_t)k0;
  nen_chan_t *whole = nen_chan_new(2), *split = nen_chan_new(2);
  check(nen_chan_start_table(whole, &cfg, code, NULL) == 0, "start");
  check(nen_chan_start_table(split, &cfg, code, NULL) == 0, "start");
  check(nen_chan_run(whole, ring, end, NULL, NULL, NULL) == NEN_RUN_DONE, "run");

  /* passes of random length, with the state checked at every swap */
  uint64_t n = start;
  int swaps = 0;
  while (n < end) {
    uint64_t len = 1 + nen_rng_next(&rng) % 700;
    if (n + len > end) len = end - n;
    n += len;
    check(nen_chan_run(split, ring, n, NULL, NULL, NULL) == NEN_RUN_DONE, "run");
    check_state(split, closed_form(p0, sc, f0, k0, sk, length, n - start), "swap");
    swaps++;
  }
  const nen_chan_state_t *a = nen_chan_state(whole), *b = nen_chan_state(split);
  check(memcmp(a->acc, b->acc, sizeof(a->acc)) == 0, "accumulators differ between one run and %d passes", swaps);
  check_state(whole, closed_form(p0, sc, f0, k0, sk, length, end - start), "whole");
  nen_chan_free(whole);
  nen_chan_free(split);
  nen_ring_free(ring);
  free(code);
}

/* ========================================================================== */
/* DUMPS, COMMANDS AND UPDATES                                                 */
/* ========================================================================== */

/* samples after sample 0 at which chip count c (from the start) is reached, by closed form */
static uint64_t first_sample_reaching(uint64_t f0, uint64_t sk, uint64_t chips) {
  i128 need = ((i128)chips << 48) - (i128)f0;
  if (need <= 0) return 0;
  return (uint64_t)((need + (i128)sk - 1) / (i128)sk);
}

static void test_dumps(const case_t *c) {
  uint32_t length = (uint32_t)get_int(c, "length", 1023);
  unsigned periods = (unsigned)get_int(c, "periods", 1);
  uint32_t first = (uint32_t)get_int(c, "first", 1);
  uint64_t sk = (uint64_t)get_int(c, "code_step", 5997506900000ll);
  uint32_t k0 = (uint32_t)get_int(c, "chip", 1000);
  uint64_t f0 = (uint64_t)get_int(c, "code_frac", 0);
  int blocks = (int)get_int(c, "blocks", 200);
  unsigned mode = (unsigned)get_int(c, "mode", NEN_MODE_VECTOR);
  nen_rng_t rng;
  nen_rng_seed(&rng, (uint64_t)get_int(c, "seed", 5));

  uint64_t start = 64 * NEN_BLOCK_SAMPLES, end = start + (uint64_t)blocks * NEN_BLOCK_SAMPLES;
  nen_ring_t *ring = random_ring(&rng, start, end);
  uint8_t *code = random_code(&rng, length);
  nen_block_flags_t bad = {1, 0, 0, 0, 3};
  uint64_t bad_block = start / NEN_BLOCK_SAMPLES + 37;
  nen_ring_set_flags(ring, bad_block, &bad);

  nen_chan_cfg_t cfg;
  base_cfg(&cfg, (int)length, start);
  cfg.code_step = sk;
  cfg.code_frac = f0;
  cfg.code_chip = (uint16_t)k0;
  cfg.int_periods = periods;
  cfg.first_dump_epoch = first;
  cfg.mode = mode;
  nen_chan_t *ch = nen_chan_new(9), *ref = nen_chan_new(9);
  check(nen_chan_start_table(ch, &cfg, code, NULL) == 0, "start");
  nen_chan_cfg_t cfg_ref = cfg;
  cfg_ref.mode = NEN_MODE_VECTOR;
  cfg_ref.first_dump_epoch = 0x7fffffff;
  check(nen_chan_start_table(ref, &cfg_ref, code, NULL) == 0, "start");

  static dumps_t got;
  got.count = 0;
  int updates = 0;
  for (;;) {
    int r = nen_chan_run(ch, ring, end, on_dump, NULL, &got);
    if (r == NEN_RUN_DONE) break;
    check(r == NEN_RUN_WAIT, "run returned %d", r);
    if (r != NEN_RUN_WAIT) break;
    /* stale generation is refused, the current one is taken */
    check(nen_chan_update(ch, nen_chan_generation(ch) + 1, 5, 0) == 0, "stale update taken");
    check(nen_chan_update(ch, nen_chan_generation(ch), 0, 0) == 1, "update refused");
    updates++;
  }
  check(nen_chan_run(ref, ring, end, NULL, NULL, NULL) == NEN_RUN_DONE, "reference run");

  /* dump k closes at the first sample whose epoch count reaches first + k * periods */
  int64_t sum[NEN_TAPS][2] = {{0}};
  int expected_dumps = 0;
  for (int k = 0;; k++) {
    uint64_t epoch = first + (uint64_t)k * periods;
    uint64_t chips = epoch * length - k0;
    uint64_t at = first_sample_reaching(f0, sk, chips);
    if (start + at >= end) break;
    expected_dumps++;
    if (k >= got.count) continue;
    const nen_dump_t *d = &got.dump[k];
    check(d->index == start + at, "dump %d at %llu, expected %llu", k, (unsigned long long)d->index,
          (unsigned long long)(start + at));
    check(d->code_epoch == epoch && d->dump_count == (uint32_t)k + 1, "dump %d epoch %u count %u", k,
          d->code_epoch, d->dump_count);
    check(d->mode == mode && d->channel == 9, "dump %d mode %u channel %u", k, d->mode, d->channel);
    uint64_t from = k ? got.dump[k - 1].index : start;
    int touches = from <= (bad_block + 1) * NEN_BLOCK_SAMPLES - 1 && d->index > bad_block * NEN_BLOCK_SAMPLES;
    check(d->flags.gap == (unsigned)touches && d->flags.valid == (unsigned)!touches, "dump %d flags gap %u valid %u",
          k, d->flags.gap, d->flags.valid);
    uint64_t last = d->index - 1;
    unsigned gen = (last / NEN_BLOCK_SAMPLES == bad_block) ? 3u : 0u;
    check(d->flags.band_gen == gen, "dump %d band generation %u, expected %u", k, d->flags.band_gen, gen);
    for (int t = 0; t < NEN_TAPS; t++)
      for (int r = 0; r < 2; r++) sum[t][r] += d->acc[t][r];
  }
  check(got.count == expected_dumps, "%d dumps, expected %d", got.count, expected_dumps);
  check(mode == NEN_MODE_VECTOR ? updates == 0 : updates == got.count, "%d waits for %d dumps", updates, got.count);

  /* the dumps and the open integration add up to one long integration */
  const nen_chan_state_t *s = nen_chan_state(ch), *rs = nen_chan_state(ref);
  for (int t = 0; t < NEN_TAPS; t++)
    for (int r = 0; r < 2; r++)
      check(sum[t][r] + s->acc[t][r] == rs->acc[t][r], "tap %d rail %d: dumps %lld + open %d != %d", t, r,
            (long long)sum[t][r], s->acc[t][r], rs->acc[t][r]);
  nen_chan_free(ch);
  nen_chan_free(ref);
  nen_ring_free(ring);
  free(code);
}

/* A command at sample m: new steps from the advance m to m+1, adjustments at m, dump check after them. */
static void test_command(const case_t *c) {
  int32_t sc0 = (int32_t)get_int(c, "carr_step", 50000000), sc1 = (int32_t)get_int(c, "new_carr_step", -7000000);
  uint64_t sk0 = (uint64_t)get_int(c, "code_step", 5997506900000ll);
  uint64_t sk1 = (uint64_t)get_int(c, "new_code_step", 6000000000000ll);
  int32_t carr_adjust = (int32_t)get_int(c, "carr_adjust", 0);
  int64_t code_adjust = (int64_t)get_int(c, "code_adjust", 0);
  uint32_t length = (uint32_t)get_int(c, "length", 1023);
  uint32_t k0 = (uint32_t)get_int(c, "chip", 0);
  uint64_t offset = (uint64_t)get_int(c, "at", 777);
  int samples = (int)get_int(c, "samples", 4096);
  uint32_t first = (uint32_t)get_int(c, "first", 1);

  uint64_t start = 10 * NEN_BLOCK_SAMPLES, m = start + offset, end = start + (uint64_t)samples;
  nen_ring_t *ring = nen_ring_new();
  for (uint64_t n = start; n < end; n++) nen_ring_write(ring, n, 0x11);
  uint8_t *table = (uint8_t *)calloc(length, 1);

  nen_chan_cfg_t cfg;
  base_cfg(&cfg, (int)length, start);
  cfg.carr_step = sc0;
  cfg.code_step = sk0;
  cfg.code_chip = (uint16_t)k0;
  cfg.first_dump_epoch = first;
  nen_chan_t *ch = nen_chan_new(3);
  check(nen_chan_start_table(ch, &cfg, table, NULL) == 0, "start");
  nen_cmd_t cmd;
  memset(&cmd, 0, sizeof(cmd));
  cmd.index = m;
  cmd.set_carr_step = 1;
  cmd.carr_step = sc1;
  cmd.set_code_step = 1;
  cmd.code_step = sk1;
  cmd.carr_adjust = carr_adjust;
  cmd.code_adjust = code_adjust;
  check(nen_cmd_check(ch, &cmd) == NEN_CMD_APPLIED, "check");
  check(nen_chan_command(ch, &cmd) == 0, "queue");
  nen_cmd_t again = cmd;
  check(nen_cmd_not_after_previous(ch, &again), "same index accepted twice");
  again.index = m + 1;
  again.code_adjust = (1ll << 49) + 1;
  check(nen_cmd_check(ch, &again) == NEN_CMD_ADJUST_RANGE, "adjustment over two chips accepted");

  static dumps_t got;
  got.count = 0;
  check(nen_chan_run(ch, ring, m, on_dump, NULL, &got) == NEN_RUN_DONE, "run to m");
  closed_t before = closed_form(0, sc0, 0, k0, sk0, length, m - start);
  check_state(ch, before, "before the command");
  check(nen_chan_run(ch, ring, end, on_dump, NULL, &got) == NEN_RUN_DONE, "run to end");

  /* after m: adjustments at m, then the new steps */
  i128 carr = (i128)before.P + carr_adjust;
  i128 code = (i128)before.F + code_adjust + ((i128)(before.E * length + before.K) << 48);
  uint64_t rest = end - m;
  carr += (i128)sc1 * (i128)rest;
  code += (i128)sk1 * (i128)rest;
  i128 whole = carr >= 0 ? carr >> 32 : -((-carr + ((i128)1 << 32) - 1) >> 32);
  uint32_t P = (uint32_t)(carr - whole * ((i128)1 << 32));
  int32_t W = (int32_t)(uint32_t)((uint64_t)whole + (uint64_t)before.W);
  uint64_t chips = (uint64_t)(code >> 48);
  const nen_chan_state_t *s = nen_chan_state(ch);
  check(s->P == P && s->W == W, "after: P=%u W=%d, expected P=%u W=%d", s->P, s->W, P, W);
  check(s->F == (uint64_t)(code & (i128)MASK48) && s->K == chips % length && s->E == chips / length,
        "after: F=%llx K=%u E=%u, expected F=%llx K=%u E=%u", (unsigned long long)s->F, s->K, s->E,
        (unsigned long long)(uint64_t)(code & (i128)MASK48), (unsigned)(chips % length), (unsigned)(chips / length));

  /* every period is closed exactly once, even when the adjustment crosses an epoch */
  uint32_t last_epoch = 0;
  for (int k = 0; k < got.count; k++) {
    check(got.dump[k].code_epoch >= first + (uint32_t)k, "dump %d epoch %u early", k, got.dump[k].code_epoch);
    check(k == 0 || got.dump[k].code_epoch > last_epoch, "dump %d epoch %u repeats", k, got.dump[k].code_epoch);
    last_epoch = got.dump[k].code_epoch;
  }
  /* each epoch value from the first dump epoch to the last one reached closes once */
  uint32_t expect_dumps = s->E >= first ? s->E - first + 1 : 0;
  check((uint32_t)got.count == expect_dumps, "%d dumps, expected %u", got.count, expect_dumps);
  nen_chan_free(ch);
  nen_ring_free(ring);
  free(table);
}

/* The chip window keeps four chips behind the prompt chip: with the code stopped, the third -1 chip move is refused
   and changes nothing. After a block end the window holds at most six chips behind again. */
static void test_window(const case_t *c) {
  int moves = (int)get_int(c, "moves", 4);
  uint64_t start = 20 * NEN_BLOCK_SAMPLES;
  nen_ring_t *ring = nen_ring_new();
  for (uint64_t n = start; n < start + 4 * NEN_BLOCK_SAMPLES; n++) nen_ring_write(ring, n, 0x23);
  uint8_t table[1023] = {0};
  nen_chan_cfg_t cfg;
  base_cfg(&cfg, 1023, start);
  cfg.code_chip = 500;
  cfg.code_step = 0;
  nen_chan_t *ch = nen_chan_new(5);
  check(nen_chan_start_table(ch, &cfg, table, NULL) == 0, "start");
  for (int k = 0; k < moves; k++) {
    nen_cmd_t cmd;
    memset(&cmd, 0, sizeof(cmd));
    cmd.index = start + 10 + 3 * (uint64_t)k;
    cmd.tag = (unsigned)k;
    cmd.code_adjust = -(1ll << 48);
    cmd.set_carr_step = 1;
    cmd.carr_step = 1000 + k;
    check(nen_chan_command(ch, &cmd) == 0, "queue");
  }
  check(nen_chan_run(ch, ring, start + NEN_BLOCK_SAMPLES - 1, NULL, NULL, NULL) == NEN_RUN_DONE, "run");
  const nen_chan_state_t *s = nen_chan_state(ch);
  check(s->K == 498 && s->Bc == 1001, "after refused moves K=%u Bc=%d, expected 498 and 1001", s->K, s->Bc);
  for (int k = 0; k < moves; k++) {
    nen_outcome_t o;
    check(nen_chan_outcome(ch, &o), "outcome %d missing", k);
    unsigned want = k < 2 ? NEN_CMD_APPLIED : NEN_CMD_ADJUST_RANGE;
    check(o.tag == (unsigned)k && o.status == want && o.index == start + 10 + 3 * (uint64_t)k,
          "command %d: status %u at %llu, expected %u", k, o.status, (unsigned long long)o.index, want);
  }

  /* the code runs again: the window grows past six, then the block end trims it back */
  nen_cmd_t go;
  memset(&go, 0, sizeof(go));
  go.index = start + NEN_BLOCK_SAMPLES - 1;
  go.set_code_step = 1;
  go.code_step = 1ull << 46;
  check(nen_chan_command(ch, &go) == 0, "queue");
  check(nen_chan_run(ch, ring, start + NEN_BLOCK_SAMPLES + 100, NULL, NULL, NULL) == NEN_RUN_DONE, "run");
  check(nen_chan_window(ch) == 4 + 25, "window %d after 25 chips", nen_chan_window(ch));
  check(nen_chan_run(ch, ring, start + 2 * NEN_BLOCK_SAMPLES, NULL, NULL, NULL) == NEN_RUN_DONE, "run");
  check(nen_chan_window(ch) == 6, "window %d after the block end", nen_chan_window(ch));
  nen_chan_free(ch);
  nen_ring_free(ring);
}

/* ========================================================================== */
/* CODES OF 3 TO 5 CHIPS                                                       */
/* ========================================================================== */

/* Accumulators against the chip sequence counted from chip 0 of the start period, with no wrap rule of the model.
   On a 3-chip code the taps four chips from the prompt lie two periods away. */
static void test_short(const case_t *c) {
  int length = (int)get_int(c, "length", 3);
  int secondary_length = (int)get_int(c, "secondary", 0);
  int chip = (int)get_int(c, "chip", 0);
  int secondary_index = (int)get_int(c, "secondary_index", 0);
  unsigned subcarrier = (unsigned)get_int(c, "subcarrier", 0);
  uint64_t code_step = (uint64_t)get_int(c, "code_step", 1ll << 45);
  uint64_t code_frac = (uint64_t)get_int(c, "code_frac", 0) & MASK48;
  static const int16_t taps[NEN_TAPS] = {256, 100, 0, -100, -256, -193};
  int samples = 2 * NEN_BLOCK_SAMPLES;
  uint64_t start = 40 * NEN_BLOCK_SAMPLES;

  nen_rng_t rng;
  nen_rng_seed(&rng, (uint64_t)get_int(c, "seed", 11));
  nen_ring_t *ring = random_ring(&rng, start, start + (uint64_t)samples);
  uint8_t *primary = random_code(&rng, (uint32_t)length);
  uint8_t *secondary = random_code(&rng, secondary_length ? (uint32_t)secondary_length : 1u);

  nen_chan_cfg_t cfg;
  base_cfg(&cfg, length, start);
  for (int t = 0; t < NEN_TAPS; t++) cfg.tap_offset[t] = taps[t];
  cfg.code.secondary_length = (uint16_t)secondary_length;
  cfg.code.subcarrier = (uint16_t)subcarrier;
  cfg.code_chip = (uint16_t)chip;
  cfg.secondary_index = (uint16_t)secondary_index;
  cfg.code_step = code_step;
  cfg.code_frac = code_frac;
  nen_chan_t *ch = nen_chan_new(6);
  check(nen_chan_start_table(ch, &cfg, primary, secondary) == 0, "start");
  check(nen_chan_run(ch, ring, start + (uint64_t)samples, NULL, NULL, NULL) == NEN_RUN_DONE, "run");
  const nen_chan_state_t *s = nen_chan_state(ch);

  /* carrier phase and step zero, so the wipe-off is 7 I and 7 Q */
  int64_t expect[NEN_TAPS][2] = {{0}};
  for (int n = 0; n < samples; n++) {
    uint8_t sample;
    nen_block_flags_t flags;
    check(nen_ring_read(ring, start + (uint64_t)n, &sample, &flags) == 0, "ring read");
    int i = (int)(int8_t)(uint8_t)(sample << 4) >> 4;
    int q = (int)(int8_t)sample >> 4;
    uint64_t position = ((uint64_t)chip << 48) + code_frac + (uint64_t)n * code_step;
    for (int t = 0; t < NEN_TAPS; t++) {
      int p = (int)((position >> 42) & 63) + taps[t];
      int64_t at = (int64_t)(position >> 48) + (int64_t)floor(p / 64.0);
      int64_t period = (int64_t)floor((double)at / length);
      int b = primary[at - period * length];
      int64_t x = (secondary_index + period) % (secondary_length ? secondary_length : 1);
      if (secondary_length) b ^= secondary[x < 0 ? x + secondary_length : x];
      b ^= (int)((subcarrier >> ((p & 63) >> 2)) & 1);
      expect[t][0] += (b ? -7 : 7) * i;
      expect[t][1] += (b ? -7 : 7) * q;
    }
  }
  for (int t = 0; t < NEN_TAPS; t++)
    check(s->acc[t][0] == expect[t][0] && s->acc[t][1] == expect[t][1],
          "%d-chip code from chip %d, tap %d: (%d, %d), chip sequence (%lld, %lld)", length, chip, t, s->acc[t][0],
          s->acc[t][1], (long long)expect[t][0], (long long)expect[t][1]);
  nen_chan_free(ch);
  nen_ring_free(ring);
  free(primary);
  free(secondary);
}

/* Full-scale input for 20 ms at the fast clock stays below 2^31. */
static void test_fullscale(const case_t *c) {
  double ms = get(c, "ms", 20.0);
  uint64_t samples = (uint64_t)llround(ms * 1e-3 * FS * (1.0 + 100e-6));
  uint64_t start = 0;
  nen_ring_t *ring = nen_ring_new();
  uint8_t *code = (uint8_t *)calloc(1023, 1);
  nen_chan_cfg_t cfg;
  base_cfg(&cfg, 1023, start);
  cfg.carr_phase = 8u << 26;  /* COS = SIN = 5, so (-8, -8) wipes to -80 */
  nen_chan_t *ch = nen_chan_new(4);
  check(nen_chan_start_table(ch, &cfg, code, NULL) == 0, "start");
  for (uint64_t n = 0; n < samples; n += NEN_BLOCK_SAMPLES) {
    uint64_t stop = n + NEN_BLOCK_SAMPLES < samples ? n + NEN_BLOCK_SAMPLES : samples;
    for (uint64_t k = n; k < stop; k++) nen_ring_write(ring, start + k, pack(-8, -8));
    check(nen_chan_run(ch, ring, stop, NULL, NULL, NULL) == NEN_RUN_DONE, "run");
  }
  const nen_chan_state_t *s = nen_chan_state(ch);
  int64_t expect = -80 * (int64_t)samples;
  check(s->acc[NEN_TAP_PROMPT][0] == expect && expect > -(1ll << 31), "full scale I %d, expected %lld",
        s->acc[NEN_TAP_PROMPT][0], (long long)expect);
  check(s->acc[NEN_TAP_PROMPT][1] == 0, "full scale Q %d", s->acc[NEN_TAP_PROMPT][1]);
  nen_chan_free(ch);
  nen_ring_free(ring);
  free(code);
}

/* ========================================================================== */
/* FRONT END                                                                   */
/* ========================================================================== */

typedef struct {
  nen_fe_out_t out[70000];
  int count;
} fe_outs_t;

static void on_fe(void *user, const nen_fe_out_t *o) {
  fe_outs_t *x = (fe_outs_t *)user;
  if (x->count < 70000) x->out[x->count++] = *o;
}

static void test_fe(const case_t *c) {
  static fe_outs_t got;
  nen_fe_t fe;
  nen_fe_cfg_t cfg;
  nen_rng_t rng;
  nen_rng_seed(&rng, (uint64_t)get_int(c, "seed", 9));

  /* every stage off and unit gain: the output is the input, histograms count it */
  memset(&cfg, 0, sizeof(cfg));
  cfg.gain = 32;
  cfg.agc_window = 1000;
  nen_fe_init(&fe);
  nen_fe_commit(&fe, &cfg);
  got.count = 0;
  uint32_t hist[2][8] = {{0}};
  int ok = 1;
  for (int n = 0; n < 1000; n++) {
    int i = (int)(nen_rng_next(&rng) % 16) - 8, q = (int)(nen_rng_next(&rng) % 16) - 8;
    hist[0][i >= 0 ? i : -i - 1]++;
    hist[1][q >= 0 ? q : -q - 1]++;
    nen_fe_entry(&fe, 5000 + (uint64_t)n, 1, i, q, on_fe, &got);
    const nen_fe_out_t *o = &got.out[got.count - 1];
    if (o->sample != pack(i, q) || o->index != 5000 + (uint64_t)n) ok = 0;
  }
  check(ok, "pass-through differs from the input");
  check(got.out[0].flush && got.out[0].index == 4608 && got.out[0].overflow, "restart does not fill from the block");
  check(got.count == 1000 + 392, "%d samples after a restart at 5000", got.count);
  check(fe.status.agc_windows == 1 && memcmp(fe.status.agc_bins, hist, sizeof(hist)) == 0, "histogram");

  /* index jumps: a short one is filled, a long one restarts */
  got.count = 0;
  nen_fe_entry(&fe, 6010, 0, 3, 3, on_fe, &got);
  check(got.count == 11 && got.out[9].overflow && got.out[10].gap && got.out[10].sample == 0, "fill of 10");
  got.count = 0;
  nen_fe_entry(&fe, 6010 + 8194, 1, 1, 1, on_fe, &got);
  check(got.out[0].flush && fe.status.restarts == 1, "jump of 8193 is not a restart");

  /* DC removal settles a constant input to zero */
  memset(&cfg, 0, sizeof(cfg));
  cfg.dc_enable = 1;
  cfg.dc_shift = 6;
  cfg.gain = 32;
  nen_fe_init(&fe);
  nen_fe_commit(&fe, &cfg);
  got.count = 0;
  for (int n = 0; n < 4000; n++) nen_fe_entry(&fe, (uint64_t)n, 1, 3, -2, on_fe, &got);
  check(got.out[0].sample == pack(3, -2), "first DC output %02x", got.out[0].sample);
  int li = nen_gen_sample_i(got.out[got.count - 1].sample), lq = nen_gen_sample_q(got.out[got.count - 1].sample);
  check(abs(li) <= 1 && abs(lq) <= 1, "DC not removed: (%d, %d)", li, lq);
  double expect_m = 3.0 * 16777216.0 * (1.0 - pow(1.0 - 1.0 / 64.0, 100.0));
  nen_fe_init(&fe);
  nen_fe_commit(&fe, &cfg);
  for (int n = 0; n < 100; n++) nen_fe_entry(&fe, (uint64_t)n, 1, 3, -2, NULL, NULL);
  check(fabs((double)fe.dc[0] - expect_m) < 64.0 * 100, "DC mean %lld, leaky average %.0f", (long long)fe.dc[0],
        expect_m);

  /* blanking: a pulse of 20 samples and a hold of 7 blank 27 */
  memset(&cfg, 0, sizeof(cfg));
  cfg.blank_enable = 1;
  cfg.blank_threshold = 150;
  cfg.blank_hold = 7;
  cfg.gain = 32;
  nen_fe_init(&fe);
  nen_fe_commit(&fe, &cfg);
  got.count = 0;
  for (int n = 0; n < 200; n++) {
    int big = n >= 100 && n < 120;
    nen_fe_entry(&fe, (uint64_t)n, 1, big ? 7 : 1, big ? -8 : 2, on_fe, &got);
  }
  int blanked = 0, first_blank = -1;
  for (int k = 0; k < got.count; k++)
    if (got.out[k].blanked) {
      blanked++;
      if (first_blank < 0) first_blank = (int)got.out[k].index;
    }
  check(blanked == 27 && first_blank == 100, "blanked %d from %d", blanked, first_blank);

  /* notch on a CW tone finds its frequency and takes most of its power */
  double tone = get(c, "tone", 3.1e6);
  memset(&cfg, 0, sizeof(cfg));
  cfg.notch[0].enable = 1;
  cfg.notch[0].pole_shift = 3;
  cfg.notch[0].step_shift = (unsigned)get_int(c, "step_shift", 6);
  cfg.gain = 32;
  nen_fe_init(&fe);
  nen_fe_commit(&fe, &cfg);
  got.count = 0;
  double in_power = 0, out_power = 0;
  int total = 60000;
  for (int n = 0; n < total; n++) {
    double th = 2.0 * M_PI * tone * n / FS;
    int i = clip4(5.0 * cos(th) + nen_rng_gauss(&rng)), q = clip4(5.0 * sin(th) + nen_rng_gauss(&rng));
    nen_fe_entry(&fe, (uint64_t)n, 1, i, q, on_fe, &got);
    if (n >= total - 10000) {
      int oi = nen_gen_sample_i(got.out[got.count - 1].sample), oq = nen_gen_sample_q(got.out[got.count - 1].sample);
      in_power += i * i + q * q;
      out_power += oi * oi + oq * oq;
    }
  }
  int zi, zq;
  nen_fe_notch_z(&fe, 0, &zi, &zq);
  double est = atan2((double)zq, (double)zi) / (2.0 * M_PI) * FS;
  check(fabs(est - tone) < 100e3, "notch at %.0f Hz, tone at %.0f Hz (z = %d, %d)", est, tone, zi, zq);
  check(out_power < 0.25 * in_power, "notch output power %.0f against input %.0f", out_power, in_power);
}

/* ========================================================================== */
/* CODES                                                                       */
/* ========================================================================== */

/* The code chapter's LFSR pair written again with one array element per stage, as a check of the mask model. */
static void stage_lfsr(const nen_code_cfg_t *cfg, int count, uint8_t *out) {
  int reg[2][15], cnt[2] = {0, 0};
  unsigned fb[2] = {cfg->g1_feedback, cfg->g2_feedback}, op[2] = {cfg->g1_output, cfg->g2_output};
  unsigned init[2] = {cfg->g1_init, cfg->g2_init}, restart[2] = {cfg->g1_restart, cfg->g2_restart};
  for (int r = 0; r < 2; r++)
    for (int st = 1; st <= 14; st++) reg[r][st] = (init[r] >> (st - 1)) & 1;
  int chip = 0;
  for (int n = 0; n < count; n++) {
    int v = 0;
    for (int r = 0; r < 2; r++)
      for (int st = 1; st <= 14; st++)
        if ((op[r] >> (st - 1)) & 1) v ^= reg[r][st];
    out[n] = (uint8_t)v;
    for (int r = 0; r < 2; r++) {
      int f = 0;
      for (int st = 1; st <= 14; st++)
        if ((fb[r] >> (st - 1)) & 1) f ^= reg[r][st];
      for (int st = 14; st > 1; st--) reg[r][st] = reg[r][st - 1];
      reg[r][1] = f;
      if (restart[r] && ++cnt[r] == (int)restart[r]) {
        for (int st = 1; st <= 14; st++) reg[r][st] = (init[r] >> (st - 1)) & 1;
        cnt[r] = 0;
      }
    }
    if (++chip == cfg->length) {
      chip = 0;
      for (int r = 0; r < 2; r++) {
        for (int st = 1; st <= 14; st++) reg[r][st] = (init[r] >> (st - 1)) & 1;
        cnt[r] = 0;
      }
    }
  }
}

static void test_code(const case_t *c) {
  static nen_code_ram_t ram;
  nen_rng_t rng;
  nen_rng_seed(&rng, (uint64_t)get_int(c, "seed", 4));
  for (int w = 0; w < NEN_CODE_RAM_WORDS; w++) ram.word[w] = nen_rng_next(&rng);

  /* C/A from the register pair against the generator's own C/A */
  for (int prn = 1; prn <= 32; prn++) {
    nen_code_cfg_t cfg;
    uint8_t got[1023], want[1023];
    nen_code_ca_cfg(prn, &cfg);
    check(nen_code_primary(&cfg, &ram, got) == 0, "C/A primary");
    nen_gen_ca_code(prn, want);
    check(memcmp(got, want, sizeof got) == 0, "PRN %d differs from the IF generator's C/A", prn);
  }

  /* the L5 XA register's polynomial runs through 8,190 distinct states before its restart */
  {
    nen_code_cfg_t cfg;
    memset(&cfg, 0, sizeof(cfg));
    cfg.source = NEN_CODE_LFSR;
    cfg.g1_feedback = 0x1b00;
    cfg.g1_init = 0x1fff;
    cfg.g1_restart = 8190;
    cfg.length = 10230;
    static uint8_t seen[1 << 14];
    memset(seen, 0, sizeof(seen));
    nen_code_state_t st;
    nen_code_state_at(&cfg, 0, 0, &st);
    int repeats = 0;
    for (int n = 0; n < 8190; n++) {
      repeats += seen[st.g1_state & 0x1fff];
      seen[st.g1_state & 0x1fff] = 1;
      uint8_t chip;
      nen_code_fill(&cfg, &ram, &st, 1, &chip);
    }
    check(repeats == 0 && st.g1_state == 0x1fff && st.g1_count == 0, "XA: %d repeats, state %x count %u after 8190",
          repeats, st.g1_state, st.g1_count);
  }

  /* random pairs with restarts and truncation against the stage-array version */
  for (int k = 0; k < 20; k++) {
    nen_code_cfg_t cfg;
    memset(&cfg, 0, sizeof(cfg));
    cfg.source = NEN_CODE_LFSR;
    cfg.g1_feedback = (uint16_t)((nen_rng_next(&rng) & 0x3fff) | 0x2000);
    cfg.g2_feedback = (uint16_t)((nen_rng_next(&rng) & 0x3fff) | 0x1000);
    cfg.g1_output = (uint16_t)(nen_rng_next(&rng) & 0x3fff);
    cfg.g2_output = (uint16_t)(nen_rng_next(&rng) & 0x3fff);
    cfg.g1_init = (uint16_t)(nen_rng_next(&rng) & 0x3fff);
    cfg.g2_init = (uint16_t)(nen_rng_next(&rng) & 0x3fff);
    cfg.g1_restart = (uint16_t)(k % 3 == 0 ? 0 : 50 + nen_rng_next(&rng) % 3000);
    cfg.g2_restart = (uint16_t)(k % 4 == 0 ? 0 : 50 + nen_rng_next(&rng) % 3000);
    cfg.length = (uint16_t)(1 + nen_rng_next(&rng) % 5000);
    int total = 3 * cfg.length + 17;
    uint8_t *want = (uint8_t *)malloc((size_t)total), *got = (uint8_t *)malloc((size_t)total);
    stage_lfsr(&cfg, total, want);
    nen_code_state_t st;
    nen_code_state_at(&cfg, 0, 0, &st);
    check(nen_code_fill(&cfg, &ram, &st, total, got) == 0, "fill");
    check(memcmp(got, want, (size_t)total) == 0, "pair %d (length %u) differs from the stage model", k, cfg.length);

    /* a fill from any start state continues the same sequence */
    int from = (int)(nen_rng_next(&rng) % cfg.length);
    nen_code_state_at(&cfg, from, 0, &st);
    check(nen_code_fill(&cfg, &ram, &st, 100, got) == 0, "fill");
    check(memcmp(got, want + from, 100) == 0, "fill from chip %d differs", from);
    free(want);
    free(got);
  }

  /* memory code past word 4,095 and a secondary code across period ends */
  {
    nen_code_cfg_t cfg;
    memset(&cfg, 0, sizeof(cfg));
    cfg.source = NEN_CODE_MEMORY;
    cfg.memory_base = 4090;
    cfg.length = 700;
    cfg.secondary_base = 17;
    cfg.secondary_length = 100;
    uint8_t got[2500];
    nen_code_state_t st;
    nen_code_state_at(&cfg, 650, 98, &st);
    check(nen_code_fill(&cfg, &ram, &st, 2500, got) == 0, "fill");
    int bad = 0;
    for (int n = 0; n < 2500; n++) {
      int pos = 650 + n, chipi = pos % 700, s = (98 + pos / 700) % 100;
      int p = (int)((ram.word[(4090 + chipi / 64) % 4096] >> (chipi % 64)) & 1);
      int x = (int)((ram.word[17 + s / 64] >> (s % 64)) & 1);
      bad += got[n] != (p ^ x);
    }
    check(bad == 0, "%d memory chips differ", bad);
    check(st.chip == (650 + 2500) % 700 && st.secondary_index == (98 + (650 + 2500) / 700) % 100,
          "state after the fill: chip %u secondary %u", st.chip, st.secondary_index);
  }
}

/* ========================================================================== */
/* LOOP ENGINE                                                                 */
/* ========================================================================== */

/* A[i] of the loop chapter's CORDIC table */
static const int spec_cordic[16] = {2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
                                    10430,   5215,    2608,   1304,   652,    326,   163,   81};

static nen_loop_gain_t gain_of(double value, double scale) {
  /* the largest shift that keeps the mantissa within 16 bits */
  nen_loop_gain_t g = {0, 0};
  if (value == 0.0) return g;
  for (int shift = 63; shift >= 0; shift--) {
    double m = value * scale / ldexp(1.0, shift);
    if (fabs(m) >= 16384.0 && fabs(m) < 32767.5) {
      g.mant = (int32_t)lround(m);
      g.shift = (unsigned)shift;
      return g;
    }
  }
  return g;
}

static void set_dump_taps(nen_dump_t *d, double e_mag, double p_phase, double p_mag, double l_mag) {
  memset(d->acc, 0, sizeof(d->acc));
  d->acc[NEN_TAP_EARLY][0] = (int32_t)lround(e_mag * cos(p_phase));
  d->acc[NEN_TAP_EARLY][1] = (int32_t)lround(e_mag * sin(p_phase));
  d->acc[NEN_TAP_PROMPT][0] = (int32_t)lround(p_mag * cos(p_phase));
  d->acc[NEN_TAP_PROMPT][1] = (int32_t)lround(p_mag * sin(p_phase));
  d->acc[NEN_TAP_LATE][0] = (int32_t)lround(l_mag * cos(p_phase));
  d->acc[NEN_TAP_LATE][1] = (int32_t)lround(l_mag * sin(p_phase));
}

static void test_loop(const case_t *c) {
  nen_rng_t rng;
  nen_rng_seed(&rng, (uint64_t)get_int(c, "seed", 3));
  for (int i = 0; i < 16; i++)
    check(nen_loop_cordic_angle(i) == spec_cordic[i], "A[%d] = %d, table %d", i, nen_loop_cordic_angle(i),
          spec_cordic[i]);

  /* CORDIC against floating point: angle within 3 LSB, gain 1.64676 */
  int worst_angle = 0;
  double worst_gain = 0.0;
  for (int k = 0; k < 20000; k++) {
    int64_t x = (int64_t)(nen_rng_next(&rng) % 65536) - 32768, y = (int64_t)(nen_rng_next(&rng) % 65536) - 32768;
    if (x == 0 && y == 0) continue;
    int64_t mag;
    int z;
    nen_loop_cordic(1, x, y, &mag, &z);
    int want = (int)lround(atan2((double)y, (double)x) / (2.0 * M_PI) * 65536.0);
    int diff = abs((int16_t)(uint16_t)(z - want));
    if (diff > worst_angle) worst_angle = diff;
    double g = (double)mag / (32.0 * hypot((double)x, (double)y));
    if (fabs(g - 1.64676) > worst_gain) worst_gain = fabs(g - 1.64676);
    nen_loop_cordic(0, x, y, &mag, &z);
    double folded = atan2((double)(x < 0 ? -y : y), (double)(x < 0 ? -x : x));
    want = (int)lround(folded / (2.0 * M_PI) * 65536.0);
    diff = abs((int16_t)(uint16_t)(z - want));
    if (diff > worst_angle) worst_angle = diff;
  }
  check(worst_angle <= 3, "CORDIC angle off by %d LSB", worst_angle);
  check(worst_gain < 2e-3 + 4.0 / 32.0 / 64.0, "CORDIC gain off by %.5f", worst_gain);

  /* linear mode divides, at the sizes that two magnitudes of the DLL take */
  for (int k = 0; k < 2000; k++) {
    int64_t x = (1 << 20) + (int64_t)(nen_rng_next(&rng) % (7u << 20));
    int64_t y = (int64_t)(nen_rng_next(&rng) % (uint64_t)(2 * x)) - x;
    if (llabs(y) > x) y = y % x;
    int64_t dummy;
    int z;
    nen_loop_cordic(2, x, y, &dummy, &z);
    double want = (double)y / (double)x * 16384.0;
    check(fabs(z - want) <= 2.5, "linear %lld/%lld gave %d, expected %.2f", (long long)y, (long long)x, z, want);
  }

  /* normalization keeps ratios and puts the largest value on 15 bits */
  for (int k = 0; k < 2000; k++) {
    int64_t v[6];
    int shift = (int)(nen_rng_next(&rng) % 31);
    for (int j = 0; j < 6; j++) v[j] = (int64_t)(int32_t)(uint32_t)nen_rng_next(&rng) >> shift;
    int16_t out[6];
    nen_loop_normalize(v, 6, 32, out);
    int64_t big = 0;
    int at = 0;
    for (int j = 0; j < 6; j++)
      if (llabs(v[j]) > big) {
        big = llabs(v[j]);
        at = j;
      }
    if (big < 4) continue;
    check(abs(out[at]) >= 16383 && abs(out[at]) <= 32768, "largest normalized value %d", out[at]);
    for (int j = 0; j < 6; j++) {
      double ratio = (double)v[j] / (double)v[at], got = (double)out[j] / (double)out[at];
      check(fabs(ratio - got) < 2.0 / 16384.0 + 1.0 / (double)big, "ratio %.6f became %.6f", ratio, got);
    }
  }

  /* discriminators on synthetic dumps */
  nen_loop_t loop;
  nen_loop_init(&loop);
  nen_dump_t d;
  memset(&d, 0, sizeof(d));
  d.flags.valid = 1;
  for (int k = 0; k < 200; k++) {
    double phase = (nen_rng_uniform(&rng) - 0.5) * 0.98 * M_PI;
    double p = 1e5 + nen_rng_uniform(&rng) * 5e7, e = p * nen_rng_uniform(&rng), l = p * nen_rng_uniform(&rng);
    set_dump_taps(&d, e, phase, p, l);
    nen_loop_state_t st;
    memset(&st, 0, sizeof(st));
    nen_loop_coef_t coef;
    memset(&coef, 0, sizeof(coef));
    nen_loop_disc_t out;
    nen_loop_discriminators(&st, &coef, &d, &out);
    check(fabs(out.ep - phase / (2.0 * M_PI) * 65536.0) < 4.0, "Costas %d for %.4f rad", out.ep, phase);
    check(out.ef == 0, "FLL %d without a previous prompt", out.ef);
    check(fabs(out.ec - (e - l) / (e + l) * 16384.0) < 16.0,
          "DLL %d for early %.0f late %.0f, expected %.1f", out.ec, e, l, (e - l) / (e + l) * 16384.0);

    /* the FLL sees the phase change from the previous prompt */
    double step = (nen_rng_uniform(&rng) - 0.5) * 0.9 * M_PI;
    st.prompt_valid = 1;
    st.prompt_i = out.prompt_i;
    st.prompt_q = out.prompt_q;
    set_dump_taps(&d, e, phase + step, p, l);
    nen_loop_discriminators(&st, &coef, &d, &out);
    check(fabs(out.ef - step / (2.0 * M_PI) * 65536.0) < 12.0, "FLL %d for a step of %.4f rad", out.ef, step);
    d.flags.valid = 0;
    nen_loop_discriminators(&st, &coef, &d, &out);
    check(out.ep == 0 && out.ef == 0 && out.ec == 0, "invalid dump gave errors");
    d.flags.valid = 1;
  }

  /* gains of the jitter set match their per-sample values */
  check(fabs(24961.0 * ldexp(1.0, 29) / ldexp(1.0, 64) - 7.2646e-7) < 1e-10, "pll_prop scale");
  check(fabs(21789.0 * ldexp(1.0, 23) / ldexp(1.0, 48) - 1.0 / 1540.0) < 1e-7, "code aid scale");

  /* second-order PLL on a constant phase error: closed form of the two integrators */
  nen_loop_coef_t coef;
  memset(&coef, 0, sizeof(coef));
  coef.pll_prop = gain_of(1.414 * 40.0 / 48e6, ldexp(1.0, 64));
  coef.pll_vel = gain_of(1600.0 * 0.01 / 48e6, ldexp(1.0, 64));
  coef.dll_prop = gain_of(4.0 * 2.0 * 0.5 / 48e6, ldexp(1.0, 66));
  coef.code_aid = gain_of(1.0 / 1540.0, ldexp(1.0, 48));
  nen_loop_init(&loop);
  nen_loop_commit(&loop, 5, 9);
  nen_loop_set_coef(&loop, 5, &coef);
  d.channel = 5;
  d.generation = 9;
  d.mode = NEN_MODE_SCALAR;
  set_dump_taps(&d, 3e6, 0.3, 6e6, 2e6);
  nen_loop_update_t u;
  int64_t F = 0;
  int ep = 0, ec = 0;
  for (int k = 0; k < 10; k++) {
    nen_loop_disc_t disc;
    nen_loop_discriminators(&loop.state[5], &coef, &d, &disc);
    ep = disc.ep;
    ec = disc.ec;
    check(nen_loop_dump(&loop, &d, &u) == 1, "scalar dump gave no update");
    i128 vel = (i128)ep * coef.pll_vel.mant * ((i128)1 << (coef.pll_vel.shift - 16));
    i128 prop = (i128)ep * coef.pll_prop.mant * ((i128)1 << (coef.pll_prop.shift - 16));
    F += (int64_t)vel;
    int32_t cc = (int32_t)((F + (int64_t)prop) >> 32);
    i128 dll = (i128)ec * coef.dll_prop.mant * ((i128)1 << (coef.dll_prop.shift - 16));
    i128 aid = (i128)cc * coef.code_aid.mant;
    aid = coef.code_aid.shift >= 16 ? aid * ((i128)1 << (coef.code_aid.shift - 16)) : aid >> (16 - coef.code_aid.shift);
    int64_t kc = ((int64_t)dll + (int64_t)aid) >> 16;
    check(u.carr_correction == cc && u.code_correction == kc && u.generation == 9 && u.channel == 5,
          "dump %d: update (%d, %lld), closed form (%d, %lld)", k, u.carr_correction, (long long)u.code_correction,
          cc, (long long)kc);
  }
  check(fabs(u.carr_correction / 4294967296.0 * 48e6 - 10.0 * 1600.0 * 0.01 * ep / 65536.0 -
             1.414 * 40.0 * ep / 65536.0) < 0.01, "carrier correction %.4f Hz off the loop's gains",
        u.carr_correction / 4294967296.0 * 48e6);

  /* hybrid gives no code correction, vector no update, a mode change clears the integrators */
  d.mode = NEN_MODE_HYBRID;
  check(nen_loop_dump(&loop, &d, &u) == 1 && u.code_correction == 0, "hybrid code correction %lld",
        (long long)u.code_correction);
  check(loop.state[5].code_freq == 0, "hybrid keeps a code integrator");
  nen_loop_disc_t disc;
  nen_loop_discriminators(&loop.state[5], &coef, &d, &disc);
  int64_t vel = (int64_t)((i128)disc.ep * coef.pll_vel.mant * ((i128)1 << (coef.pll_vel.shift - 16)));
  check(loop.state[5].carr_freq == vel, "mode change did not restart the carrier integrator");
  d.mode = NEN_MODE_VECTOR;
  check(nen_loop_dump(&loop, &d, &u) == 0, "vector dump produced an update");
  check(loop.state[5].carr_freq == 0 && loop.state[5].mode == NEN_MODE_VECTOR, "vector state");
  d.generation = 8;
  check(nen_loop_dump(&loop, &d, &u) == -1, "stale dump processed");
  nen_loop_commit(&loop, 5, 10);
  check(loop.state[5].generation == 10 && loop.state[5].mode == NEN_MODE_SCALAR && !loop.state[5].prompt_valid,
        "commit state");
}

/* ========================================================================== */
/* IF GENERATOR                                                                */
/* ========================================================================== */

/* first ten chips of each PRN in octal, from the GPS interface specification's code phase table */
static const int ca_octal[32] = {1440, 1620, 1710, 1744, 1133, 1455, 1131, 1454, 1626, 1504, 1642,
                                 1750, 1764, 1772, 1775, 1776, 1156, 1467, 1633, 1715, 1746, 1763,
                                 1063, 1706, 1743, 1761, 1770, 1774, 1127, 1453, 1625, 1712};

static int correlate_codes(const uint8_t *a, const uint8_t *b, int shift) {
  int sum = 0;
  for (int j = 0; j < NEN_GEN_CA_LENGTH; j++) sum += (a[j] ^ b[(j + shift) % NEN_GEN_CA_LENGTH]) ? -1 : 1;
  return sum;
}

static void test_gen_codes(void) {
  for (int prn = 1; prn <= 32; prn++)
    check(nen_gen_ca_octal_head(prn) == ca_octal[prn - 1], "PRN %d starts %o, table %d", prn,
          nen_gen_ca_octal_head(prn), ca_octal[prn - 1]);

  /* Gold code correlations take only the values -65, -1 and 63 */
  static const int pairs[][2] = {{1, 1}, {1, 2}, {7, 19}, {13, 32}, {24, 24}};
  for (unsigned p = 0; p < sizeof pairs / sizeof pairs[0]; p++) {
    uint8_t a[NEN_GEN_CA_LENGTH], b[NEN_GEN_CA_LENGTH];
    nen_gen_ca_code(pairs[p][0], a);
    nen_gen_ca_code(pairs[p][1], b);
    int bad = 0;
    for (int shift = 0; shift < NEN_GEN_CA_LENGTH; shift++) {
      int r = correlate_codes(a, b, shift);
      if (pairs[p][0] == pairs[p][1] && shift == 0) bad += r != NEN_GEN_CA_LENGTH;
      else bad += r != -65 && r != -1 && r != 63;
    }
    check(bad == 0, "PRN %d against %d: %d correlation values outside the Gold set", pairs[p][0], pairs[p][1], bad);
  }
}

/* Signal power from a 1 ms coherent correlation against the truth, noise from a PRN that is absent. */
static void test_gen_signal(const case_t *c) {
  double cn0 = get(c, "cn0", 45.0), dopp = get(c, "dopp", 1500.0), ppm = get(c, "ppm", 0.0);
  int ms = (int)get_int(c, "ms", 100);
  char args[512], err[256];
  snprintf(args, sizeof args, "--seed 21 --ppm %.3f --ca prn=11,cn0=%.2f,dopp=%.1f,code=123.25,phase=0.2", ppm, cn0,
           dopp);
  nen_gen_cfg_t cfg;
  nen_gen_cfg_default(&cfg);
  check(nen_gen_parse_string(&cfg, args, err, sizeof err) == 0, "arguments: %s", err);
  nen_gen_t *g = nen_gen_new(&cfg), *twin = nen_gen_new(&cfg);
  double fs = FS * (1.0 + ppm * 1e-6);
  int per_ms = (int)llround(fs / 1000.0);
  uint8_t *buf = (uint8_t *)malloc((size_t)per_ms), *buf2 = (uint8_t *)malloc((size_t)per_ms);
  uint8_t code[NEN_GEN_CA_LENGTH], other[NEN_GEN_CA_LENGTH];
  nen_gen_ca_code(11, code);
  nen_gen_ca_code(30, other);
  double sum_p = 0.0, sum_n2 = 0.0, power = 0.0;
  int same = 1;
  for (int m = 0; m < ms; m++) {
    uint64_t k0 = nen_gen_position(g);
    nen_gen_run(g, buf, (size_t)per_ms, NULL);
    nen_gen_run(twin, buf2, (size_t)per_ms, NULL);
    if (memcmp(buf, buf2, (size_t)per_ms)) same = 0;
    double pr = 0, pi = 0, nr = 0, ni = 0;
    for (int n = 0; n < per_ms; n++) {
      uint64_t k = k0 + (uint64_t)n;
      double chip = nen_gen_code_phase(g, 0, k), ph = nen_gen_carrier_phase(g, 0, k);
      int j = (int)fmod(floor(chip), 1023.0);
      double r = code[j] ? -1.0 : 1.0, o = other[(j + 300) % 1023] ? -1.0 : 1.0;
      double i = nen_gen_sample_i(buf[n]), q = nen_gen_sample_q(buf[n]);
      double cr = cos(2.0 * M_PI * ph), ci = sin(2.0 * M_PI * ph);
      pr += r * (i * cr + q * ci);
      pi += r * (q * cr - i * ci);
      nr += o * (i * cr + q * ci);
      ni += o * (q * cr - i * ci);
      power += i * i + q * q;
    }
    sum_p += pr;  /* phase is exact, so the power sits in I */
    sum_n2 += nr * nr + ni * ni;
    (void)pi;
  }
  check(same, "same seed gave different samples");
  /* C/N0 = (mean I)^2 / (noise variance per complex correlation * T) with T = 1 ms */
  double mean = sum_p / ms, noise = sum_n2 / ms / 2.0;
  double est = 10.0 * log10(mean * mean / (2.0 * noise) / 1e-3);
  check(fabs(est - cn0) < 1.0, "C/N0 %.2f dB-Hz measured, %.2f set", est, cn0);
  double rms = sqrt(power / (2.0 * (double)ms * per_ms));
  check(fabs(rms - cfg.agc_target_rms) < 0.25, "rail rms %.3f, AGC target %.3f", rms, cfg.agc_target_rms);
  double rate = (nen_gen_code_phase(g, 0, 48000000) - nen_gen_code_phase(g, 0, 0)) / 48e6;
  double want = 1.023e6 * (1.0 + dopp / 1575.42e6) / fs;
  check(fabs(rate - want) < 1e-12, "code rate %.12f chips per sample, expected %.12f", rate, want);
  nen_gen_free(g);
  nen_gen_free(twin);
  nen_gen_cfg_free(&cfg);

  /* another seed gives other noise */
  nen_gen_cfg_default(&cfg);
  snprintf(args, sizeof args, "--seed 22 --ca prn=11,cn0=%.2f", cn0);
  nen_gen_parse_string(&cfg, args, err, sizeof err);
  g = nen_gen_new(&cfg);
  nen_gen_run(g, buf2, (size_t)per_ms, NULL);
  check(memcmp(buf, buf2, (size_t)per_ms) != 0, "seed 22 repeats seed 21");
  nen_gen_free(g);
  nen_gen_cfg_free(&cfg);
  free(buf);
  free(buf2);
}

/* Solve the n x n system m x = b in place by elimination with partial pivoting. */
static void solve(int n, double m[4][4], double b[4]) {
  for (int c = 0; c < n; c++) {
    int p = c;
    for (int r = c + 1; r < n; r++)
      if (fabs(m[r][c]) > fabs(m[p][c])) p = r;
    for (int k = 0; k < n; k++) {
      double t = m[c][k];
      m[c][k] = m[p][k];
      m[p][k] = t;
    }
    double t = b[c];
    b[c] = b[p];
    b[p] = t;
    for (int r = c + 1; r < n; r++) {
      double f = m[r][c] / m[c][c];
      for (int k = c; k < n; k++) m[r][k] -= f * m[c][k];
      b[r] -= f * b[c];
    }
  }
  for (int c = n - 1; c >= 0; c--) {
    for (int k = c + 1; k < n; k++) b[c] -= m[c][k] * b[k];
    b[c] /= m[c][c];
  }
}

/* Carrier phase of a generated signal with Doppler, rate and jerk against the closed form
 * phase0 + f t + r t^2 / 2 + j t^3 / 6 on the sample clock with its ppm offset. Each 1 ms is correlated with the C/A
 * replica at the closed-form code phase, including the code Doppler. Wiped with the full closed form the angle must
 * stay at zero, and wiped with the Doppler alone the unwrapped angle, fitted with a cubic, must give back the rate
 * and the jerk. */
static void test_gen_dynamics(const case_t *c) {
  double dopp = get(c, "dopp", 2500.0), drate = get(c, "drate", -40.0), jerk = get(c, "jerk", 100.0);
  double ppm = get(c, "ppm", 0.0), cn0 = get(c, "cn0", 55.0), phase0 = 0.35, code0 = 200.5;
  int ms = (int)get_int(c, "ms", 300);
  char args[512], err[256];
  snprintf(args, sizeof args, "--seed 31 --ppm %.3f --ca prn=5,cn0=%.2f,dopp=%.3f,drate=%.4f,jerk=%.4f,code=%.2f,"
           "phase=%.2f", ppm, cn0, dopp, drate, jerk, code0, phase0);
  nen_gen_cfg_t cfg;
  nen_gen_cfg_default(&cfg);
  check(nen_gen_parse_string(&cfg, args, err, sizeof err) == 0, "arguments: %s", err);
  nen_gen_t *g = nen_gen_new(&cfg);
  double fs = FS * (1.0 + ppm * 1e-6), code_scale = 1.023e6 / 1575.42e6;
  int per_ms = (int)llround(fs / 1000.0);
  uint8_t *buf = (uint8_t *)malloc((size_t)per_ms);
  uint8_t code[NEN_GEN_CA_LENGTH];
  nen_gen_ca_code(5, code);
  double *tm = (double *)calloc((size_t)ms * 4, sizeof(double));
  double *y = (double *)calloc((size_t)ms, sizeof(double));
  double *amp = (double *)calloc((size_t)ms, sizeof(double));
  double worst = 0.0, previous = 0.0, turns = 0.0;

  for (int m = 0; m < ms; m++) {
    uint64_t k0 = nen_gen_position(g);
    nen_gen_run(g, buf, (size_t)per_ms, NULL);
    double fr = 0, fi = 0, dr = 0, di = 0;
    for (int n = 0; n < per_ms; n++) {
      double t = (double)(k0 + (uint64_t)n) / fs;
      double cycles = dopp * t + 0.5 * drate * t * t + jerk * t * t * t / 6.0;
      double chip = code0 + 1.023e6 * t + code_scale * cycles;
      double full = phase0 + cycles, doppler_only = phase0 + dopp * t;
      int j = (int)fmod(floor(chip), 1023.0);
      double r = code[j] ? -1.0 : 1.0;
      double i = nen_gen_sample_i(buf[n]), q = nen_gen_sample_q(buf[n]);
      double a = 2.0 * M_PI * (full - floor(full)), b = 2.0 * M_PI * (doppler_only - floor(doppler_only));
      fr += r * (i * cos(a) + q * sin(a));
      fi += r * (q * cos(a) - i * sin(a));
      dr += r * (i * cos(b) + q * sin(b));
      di += r * (q * cos(b) - i * sin(b));
      tm[4 * m + 0] += 1.0 / per_ms;
      tm[4 * m + 1] += t / per_ms;
      tm[4 * m + 2] += t * t / per_ms;
      tm[4 * m + 3] += t * t * t / per_ms;
    }
    double residual = atan2(fi, fr) / (2.0 * M_PI);
    if (fabs(residual) > worst) worst = fabs(residual);
    double angle = atan2(di, dr) / (2.0 * M_PI);
    if (m > 0) turns += round(previous - angle);
    previous = angle;
    y[m] = angle + turns;
    amp[m] = hypot(fr, fi);
  }

  /* phase noise of one 1 ms correlation, 1 dB allowed for the 4-bit quantizer */
  double snr = pow(10.0, (cn0 - 1.0) / 10.0) * 1e-3;
  double sigma = 1.0 / (2.0 * M_PI * sqrt(2.0 * snr));
  check(worst < 6.0 * sigma, "carrier phase off the closed form by %.4f cycles, limit %.4f", worst, 6.0 * sigma);

  /* cubic fit in u = t / span, so the normal equations stay well conditioned */
  double span = ms * 1e-3, normal[4][4] = {{0}}, rhs[4] = {0};
  for (int m = 0; m < ms; m++) {
    double basis[4];
    for (int p = 0; p < 4; p++) basis[p] = tm[4 * m + p] / pow(span, p);
    for (int p = 0; p < 4; p++) {
      rhs[p] += basis[p] * y[m];
      for (int q = 0; q < 4; q++) normal[p][q] += basis[p] * basis[q];
    }
  }
  double fit[4], error[4];
  double saved[4][4];
  memcpy(saved, normal, sizeof saved);
  memcpy(fit, rhs, sizeof fit);
  solve(4, normal, fit);
  for (int p = 0; p < 4; p++) {
    double unit[4] = {0};
    double work[4][4];
    unit[p] = 1.0;
    memcpy(work, saved, sizeof work);
    solve(4, work, unit);
    error[p] = sigma * sqrt(unit[p]) / pow(span, p);
    fit[p] /= pow(span, p);
  }
  double want[4] = {0.0, 0.0, drate / 2.0, jerk / 6.0};
  const char *name[4] = {"phase", "frequency", "rate / 2", "jerk / 6"};
  fit[0] -= floor(fit[0] - want[0] + 0.5);
  for (int p = 0; p < 4; p++)
    check(fabs(fit[p] - want[p]) < 5.0 * error[p], "fitted %s %.6g, commanded %.6g, limit %.3g", name[p], fit[p],
          want[p], 5.0 * error[p]);
  check(fabs(jerk) / 6.0 * span * span * span > 4.0 * 6.0 * sigma || jerk == 0.0,
        "jerk too small for the run to see it");

  /* the correlation holds its level, so the code phase follows the Doppler too */
  double first = 0.0, last = 0.0;
  for (int m = 0; m < 20; m++) {
    first += amp[m];
    last += amp[ms - 1 - m];
  }
  check(fabs(20.0 * log10(last / first)) < 0.5, "correlation level moved by %.2f dB over the run",
        20.0 * log10(last / first));

  free(buf);
  free(tm);
  free(y);
  free(amp);
  nen_gen_free(g);
  nen_gen_cfg_free(&cfg);
}

/* CW and pulsed interference at their set power, AGC off and a fixed gain */
static void test_gen_interference(const case_t *c) {
  double jn = get(c, "jn", 6.0);
  char args[256], err[256];
  snprintf(args, sizeof args, "--seed 5 --gain 1.0 --cw freq=2.5e6,jn=%.2f --pulse freq=-1e6,jn=20,period=1e-4,"
           "width=1e-5,start=2e-5", jn);
  nen_gen_cfg_t cfg;
  nen_gen_cfg_default(&cfg);
  check(nen_gen_parse_string(&cfg, args, err, sizeof err) == 0, "arguments: %s", err);
  nen_gen_t *g = nen_gen_new(&cfg);
  int n = 48000;
  uint8_t *buf = (uint8_t *)malloc((size_t)n);
  float *analog = (float *)malloc(sizeof(float) * 2 * (size_t)n);
  nen_gen_run(g, buf, (size_t)n, analog);
  /* the tone's power from its own frequency bin, the pulse from the samples inside it */
  double re = 0, im = 0, in_pulse = 0, out_pulse = 0;
  int count_in = 0, count_out = 0;
  for (int k = 0; k < n; k++) {
    double th = 2.0 * M_PI * 2.5e6 * k / FS;
    re += analog[2 * k] * cos(th) + analog[2 * k + 1] * sin(th);
    im += analog[2 * k + 1] * cos(th) - analog[2 * k] * sin(th);
    double t = k / FS - 2e-5;
    double p = analog[2 * k] * analog[2 * k] + analog[2 * k + 1] * analog[2 * k + 1];
    if (t >= 0 && fmod(t, 1e-4) < 1e-5) {
      in_pulse += p;
      count_in++;
    } else {
      out_pulse += p;
      count_out++;
    }
  }
  double tone = (re * re + im * im) / ((double)n * n);
  check(fabs(10.0 * log10(tone / 2.0) - jn) < 0.2, "CW at %.2f dB to noise, set %.2f", 10.0 * log10(tone / 2.0), jn);
  check(abs(count_in - 4800) <= 10, "%d samples in pulses, ten pulses of 480 expected", count_in);
  double ratio = (in_pulse / count_in - out_pulse / count_out) / 2.0;
  check(fabs(10.0 * log10(ratio) - 20.0) < 0.3, "pulse at %.2f dB to noise, set 20", 10.0 * log10(ratio));
  int clipped = 0;
  for (int k = 0; k < n; k++) clipped += nen_gen_sample_i(buf[k]) == -8 || nen_gen_sample_i(buf[k]) == 7;
  check(clipped > 0, "pulses never reach the quantizer limits");
  free(buf);
  free(analog);
  nen_gen_free(g);
  nen_gen_cfg_free(&cfg);
}

/* ========================================================================== */
/* ENTRY                                                                       */
/* ========================================================================== */

#ifdef __cplusplus
extern "C" {
#endif

int nen_model_selftest(const char *path, int *checks_out) {
  FILE *f = fopen(path, "r");
  checks = failures = 0;
  started = clock();
  if (!f) {
    fprintf(stderr, "cannot open %s\n", path);
    *checks_out = 0;
    return 1;
  }
  char line[1024];
  case_t c;
  while (fgets(line, sizeof line, f)) {
    char copy[1024];
    snprintf(copy, sizeof copy, "%s", line);
    if (!parse_line(line, &c)) continue;
    current_case = c.kind;
    int before = failures;
    if (!strcmp(c.kind, "table")) test_table();
    else if (!strcmp(c.kind, "cw")) test_cw(&c);
    else if (!strcmp(c.kind, "ca")) test_ca(&c);
    else if (!strcmp(c.kind, "continuity")) test_continuity(&c);
    else if (!strcmp(c.kind, "dumps")) test_dumps(&c);
    else if (!strcmp(c.kind, "command")) test_command(&c);
    else if (!strcmp(c.kind, "fullscale")) test_fullscale(&c);
    else if (!strcmp(c.kind, "window")) test_window(&c);
    else if (!strcmp(c.kind, "short")) test_short(&c);
    else if (!strcmp(c.kind, "gen_codes")) test_gen_codes();
    else if (!strcmp(c.kind, "loop")) test_loop(&c);
    else if (!strcmp(c.kind, "code")) test_code(&c);
    else if (!strcmp(c.kind, "gen_signal")) test_gen_signal(&c);
    else if (!strcmp(c.kind, "gen_interference")) test_gen_interference(&c);
    else if (!strcmp(c.kind, "gen_dynamics")) test_gen_dynamics(&c);
    else if (!strcmp(c.kind, "fe")) test_fe(&c);
    else check(0, "unknown case kind %s", c.kind);
    printf("%s %s", failures == before ? "ok  " : "FAIL", copy);
    if ((double)(clock() - started) / CLOCKS_PER_SEC > CPU_LIMIT_S) {
      check(0, "CPU time limit of %.0f s reached", CPU_LIMIT_S);
      break;
    }
  }
  fclose(f);
  *checks_out = checks;
  return failures;
}

#ifdef __cplusplus
}
#endif
