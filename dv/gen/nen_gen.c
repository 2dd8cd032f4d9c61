#include "nen_gen.h"

#include <ctype.h>
#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

struct nen_gen {
  nen_gen_cfg_t cfg;
  nen_rng_t rng;
  uint64_t position;
  double gain;
  double sample_rate;  /* actual, with the ppm offset */
  double amplitude[NEN_GEN_MAX_SIGNALS];
  double jam_amplitude[NEN_GEN_MAX_INTERFERERS];
  uint8_t *code[NEN_GEN_MAX_SIGNALS];
  int code_length[NEN_GEN_MAX_SIGNALS];
  double agc_sum;
  int agc_count;
};

/* ========================================================================== */
/* RANDOM NUMBERS                                                              */
/* ========================================================================== */

static uint64_t splitmix64(uint64_t *x) {
  uint64_t z = (*x += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

void nen_rng_seed(nen_rng_t *rng, uint64_t seed) {
  uint64_t x = seed;
  for (int i = 0; i < 4; i++) rng->s[i] = splitmix64(&x);
  rng->have_spare = 0;
  rng->spare = 0.0;
}

static inline uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t nen_rng_next(nen_rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double nen_rng_uniform(nen_rng_t *rng) { return (double)(nen_rng_next(rng) >> 11) * 0x1.0p-53; }

double nen_rng_gauss(nen_rng_t *rng) {
  if (rng->have_spare) {
    rng->have_spare = 0;
    return rng->spare;
  }
  double u1;
  do {
    u1 = nen_rng_uniform(rng);
  } while (u1 <= 0.0);
  double u2 = nen_rng_uniform(rng);
  double r = sqrt(-2.0 * log(u1));
  rng->spare = r * sin(2.0 * M_PI * u2);
  rng->have_spare = 1;
  return r * cos(2.0 * M_PI * u2);
}

/* ========================================================================== */
/* GPS L1 C/A                                                                  */
/* ========================================================================== */

/* G2 phase selector stages, PRN 1 to 32 */
static const int ca_select[32][2] = {
    {2, 6}, {3, 7}, {4, 8}, {5, 9}, {1, 9}, {2, 10}, {1, 8}, {2, 9}, {3, 10}, {2, 3}, {3, 4},
    {5, 6}, {6, 7}, {7, 8}, {8, 9}, {9, 10}, {1, 4}, {2, 5}, {3, 6}, {4, 7}, {5, 8}, {6, 9},
    {1, 3}, {4, 6}, {5, 7}, {6, 8}, {7, 9}, {8, 10}, {1, 6}, {2, 7}, {3, 8}, {4, 9}};

void nen_gen_ca_code(int prn, uint8_t chips[NEN_GEN_CA_LENGTH]) {
  int g1[11], g2[11];
  for (int i = 1; i <= 10; i++) g1[i] = g2[i] = 1;
  int a = ca_select[(prn - 1) & 31][0];
  int b = ca_select[(prn - 1) & 31][1];

  for (int n = 0; n < NEN_GEN_CA_LENGTH; n++) {
    chips[n] = (uint8_t)(g1[10] ^ g2[a] ^ g2[b]);

    /* G1 = 1 + x^3 + x^10, G2 = 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10 */
    int f1 = g1[3] ^ g1[10];
    int f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
    for (int i = 10; i > 1; i--) {
      g1[i] = g1[i - 1];
      g2[i] = g2[i - 1];
    }
    g1[1] = f1;
    g2[1] = f2;
  }
}

int nen_gen_ca_octal_head(int prn) {
  uint8_t chips[NEN_GEN_CA_LENGTH];
  nen_gen_ca_code(prn, chips);
  int v = 0;
  for (int i = 0; i < 10; i++) v = (v << 1) | chips[i];
  int octal = 0, scale = 1;
  while (v) {
    octal += (v & 7) * scale;
    v >>= 3;
    scale *= 10;
  }
  return octal;
}

/* ========================================================================== */
/* CONFIGURATION                                                               */
/* ========================================================================== */

void nen_gen_signal_default(nen_gen_signal_t *sig) {
  memset(sig, 0, sizeof(*sig));
  sig->kind = NEN_GEN_CODE_CA;
  sig->prn = 1;
  sig->length = NEN_GEN_CA_LENGTH;
  sig->chip_rate = 1.023e6;
  sig->carrier_hz = NEN_GEN_L1_HZ;
  sig->cn0_dbhz = 45.0;
  sig->periods_per_bit = 20;
}

void nen_gen_cfg_default(nen_gen_cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->sample_rate = NEN_GEN_SAMPLE_RATE;
  cfg->noise_sigma = 1.0;
  cfg->agc = 1;
  cfg->agc_target_rms = 2.5;
  cfg->agc_block = 4800;
  cfg->agc_alpha = 0.25;
  cfg->gain = 0.0;
  cfg->seed = 1;
}

void nen_gen_cfg_free(nen_gen_cfg_t *cfg) {
  for (int s = 0; s < cfg->signal_count; s++) {
    free(cfg->signal[s].chips);
    free(cfg->signal[s].bits);
    free(cfg->signal[s].secondary);
    cfg->signal[s].chips = cfg->signal[s].bits = cfg->signal[s].secondary = NULL;
  }
  cfg->signal_count = 0;
}

static int fail(char *err, size_t len, const char *fmt, ...) {
  if (err && len) {
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(err, len, fmt, ap);
    va_end(ap);
  }
  return -1;
}

int nen_gen_load_chips(const char *path, uint8_t **chips, int *count) {
  FILE *f = fopen(path, "r");
  if (!f) return -1;
  int cap = 1024, n = 0, c;
  uint8_t *buf = (uint8_t *)malloc(cap);
  while ((c = fgetc(f)) != EOF) {
    if (c == '#') {
      while ((c = fgetc(f)) != EOF && c != '\n') {
      }
      continue;
    }
    if (c != '0' && c != '1') continue;
    if (n == cap) buf = (uint8_t *)realloc(buf, cap *= 2);
    buf[n++] = (uint8_t)(c - '0');
  }
  fclose(f);
  *chips = buf;
  *count = n;
  return 0;
}

/* binary string of 0 and 1, or 0x followed by hex digits taken MSB first */
static int parse_bits(const char *text, uint8_t **out, int *count) {
  int n = 0;
  size_t len = strlen(text);
  uint8_t *buf = (uint8_t *)malloc(len * 4 + 1);
  if (len > 2 && text[0] == '0' && (text[1] == 'x' || text[1] == 'X')) {
    for (size_t i = 2; i < len; i++) {
      int d;
      char ch = (char)tolower((unsigned char)text[i]);
      if (ch >= '0' && ch <= '9') d = ch - '0';
      else if (ch >= 'a' && ch <= 'f') d = ch - 'a' + 10;
      else { free(buf); return -1; }
      for (int b = 3; b >= 0; b--) buf[n++] = (uint8_t)((d >> b) & 1);
    }
  } else {
    for (size_t i = 0; i < len; i++) {
      if (text[i] != '0' && text[i] != '1') { free(buf); return -1; }
      buf[n++] = (uint8_t)(text[i] - '0');
    }
  }
  *out = buf;
  *count = n;
  return 0;
}

typedef struct {
  char key[32];
  char value[4096];
} kv_t;

/* split "a=1,b=2" into pairs; returns the number of pairs */
static int split_kv(const char *text, kv_t *kv, int max) {
  int n = 0;
  const char *p = text;
  while (*p && n < max) {
    const char *end = strchr(p, ',');
    size_t len = end ? (size_t)(end - p) : strlen(p);
    const char *eq = (const char *)memchr(p, '=', len);
    memset(&kv[n], 0, sizeof(kv[n]));
    if (eq) {
      size_t kl = (size_t)(eq - p);
      if (kl >= sizeof(kv[n].key)) kl = sizeof(kv[n].key) - 1;
      memcpy(kv[n].key, p, kl);
      size_t vl = len - kl - 1;
      if (vl >= sizeof(kv[n].value)) vl = sizeof(kv[n].value) - 1;
      memcpy(kv[n].value, eq + 1, vl);
    } else {
      size_t kl = len < sizeof(kv[n].key) ? len : sizeof(kv[n].key) - 1;
      memcpy(kv[n].key, p, kl);
    }
    n++;
    if (!end) break;
    p = end + 1;
  }
  return n;
}

static int parse_signal(nen_gen_cfg_t *cfg, int kind, const char *spec, char *err, size_t err_len) {
  if (cfg->signal_count >= NEN_GEN_MAX_SIGNALS) return fail(err, err_len, "too many signals");
  nen_gen_signal_t *sig = &cfg->signal[cfg->signal_count];
  nen_gen_signal_default(sig);
  sig->kind = kind;
  kv_t kv[24];
  int n = split_kv(spec, kv, 24);
  int random_bits = 0;
  for (int i = 0; i < n; i++) {
    const char *k = kv[i].key, *v = kv[i].value;
    if (!strcmp(k, "prn")) sig->prn = atoi(v);
    else if (!strcmp(k, "cn0")) sig->cn0_dbhz = atof(v);
    else if (!strcmp(k, "dopp")) sig->doppler_hz = atof(v);
    else if (!strcmp(k, "drate")) sig->doppler_rate = atof(v);
    else if (!strcmp(k, "jerk")) sig->doppler_jerk = atof(v);
    else if (!strcmp(k, "code")) sig->code_phase = atof(v);
    else if (!strcmp(k, "phase")) sig->carrier_phase = atof(v);
    else if (!strcmp(k, "chiprate")) sig->chip_rate = atof(v);
    else if (!strcmp(k, "carrier")) sig->carrier_hz = atof(v);
    else if (!strcmp(k, "ppb")) sig->periods_per_bit = atoi(v);
    else if (!strcmp(k, "len")) sig->length = atoi(v);
    else if (!strcmp(k, "sub")) {
      sig->subcarrier = (uint16_t)strtoul(v, NULL, 0);
      sig->use_subcarrier = 1;
    } else if (!strcmp(k, "bits")) {
      if (!strncmp(v, "random:", 7)) random_bits = atoi(v + 7);
      else if (parse_bits(v, &sig->bits, &sig->bit_count)) return fail(err, err_len, "bad bits '%s'", v);
    } else if (!strcmp(k, "sec")) {
      if (parse_bits(v, &sig->secondary, &sig->secondary_length))
        return fail(err, err_len, "bad secondary code '%s'", v);
    } else if (!strcmp(k, "chips")) {
      if (parse_bits(v, &sig->chips, &sig->length)) return fail(err, err_len, "bad chips");
    } else if (!strcmp(k, "file")) {
      if (nen_gen_load_chips(v, &sig->chips, &sig->length))
        return fail(err, err_len, "cannot read chip table '%s'", v);
    } else {
      return fail(err, err_len, "unknown signal key '%s'", k);
    }
  }
  if (random_bits > 0) {
    nen_rng_t r;
    nen_rng_seed(&r, cfg->seed ^ (0x5bd1e995ull * (uint64_t)(cfg->signal_count + 1)));
    sig->bits = (uint8_t *)malloc((size_t)random_bits);
    sig->bit_count = random_bits;
    for (int i = 0; i < random_bits; i++) sig->bits[i] = (uint8_t)(nen_rng_next(&r) >> 63);
  }
  if (kind == NEN_GEN_CODE_CA) {
    if (sig->prn < 1 || sig->prn > 32) return fail(err, err_len, "PRN %d out of 1..32", sig->prn);
    sig->length = NEN_GEN_CA_LENGTH;
  } else if (!sig->chips || sig->length <= 0) {
    return fail(err, err_len, "memory code needs chips= or file=");
  }
  if (sig->periods_per_bit <= 0) sig->periods_per_bit = 1;
  cfg->signal_count++;
  return 0;
}

static int parse_interferer(nen_gen_cfg_t *cfg, int pulsed, const char *spec, char *err, size_t err_len) {
  if (cfg->interferer_count >= NEN_GEN_MAX_INTERFERERS) return fail(err, err_len, "too many interferers");
  nen_gen_interferer_t *j = &cfg->interferer[cfg->interferer_count];
  memset(j, 0, sizeof(*j));
  j->pulsed = pulsed;
  kv_t kv[8];
  int n = split_kv(spec, kv, 8);
  for (int i = 0; i < n; i++) {
    const char *k = kv[i].key, *v = kv[i].value;
    if (!strcmp(k, "freq")) j->freq_hz = atof(v);
    else if (!strcmp(k, "jn")) j->power_db = atof(v);
    else if (!strcmp(k, "phase")) j->phase = atof(v);
    else if (!strcmp(k, "period")) j->period_s = atof(v);
    else if (!strcmp(k, "width")) j->width_s = atof(v);
    else if (!strcmp(k, "start")) j->start_s = atof(v);
    else return fail(err, err_len, "unknown interferer key '%s'", k);
  }
  if (pulsed && (j->period_s <= 0.0 || j->width_s <= 0.0))
    return fail(err, err_len, "pulse needs period and width");
  cfg->interferer_count++;
  return 0;
}

static int parse_agc(nen_gen_cfg_t *cfg, const char *spec, char *err, size_t err_len) {
  kv_t kv[8];
  int n = split_kv(spec, kv, 8);
  cfg->agc = 1;
  for (int i = 0; i < n; i++) {
    const char *k = kv[i].key, *v = kv[i].value;
    if (!strcmp(k, "target")) cfg->agc_target_rms = atof(v);
    else if (!strcmp(k, "block")) cfg->agc_block = atoi(v);
    else if (!strcmp(k, "alpha")) cfg->agc_alpha = atof(v);
    else return fail(err, err_len, "unknown agc key '%s'", k);
  }
  if (cfg->agc_block <= 0) return fail(err, err_len, "agc block must be positive");
  return 0;
}

int nen_gen_parse_args(nen_gen_cfg_t *cfg, int argc, char **argv, char *err, size_t err_len) {
  /* the seed goes first so random data bits follow it wherever it is given */
  for (int i = 0; i + 1 < argc; i++)
    if (!strcmp(argv[i], "--seed")) cfg->seed = strtoull(argv[i + 1], NULL, 0);

  for (int i = 0; i < argc; i++) {
    const char *a = argv[i];
    const char *v = (i + 1 < argc) ? argv[i + 1] : NULL;
    int r = 0;
    if (!strcmp(a, "--floor")) {
      cfg->quant_floor = 1;
      continue;
    }
    if (!strcmp(a, "--no-agc")) {
      cfg->agc = 0;
      continue;
    }
    if (!v) return fail(err, err_len, "option %s needs a value", a);
    if (!strcmp(a, "--seed")) ;
    else if (!strcmp(a, "--ppm")) cfg->ppm = atof(v);
    else if (!strcmp(a, "--if")) cfg->if_hz = atof(v);
    else if (!strcmp(a, "--rate")) cfg->sample_rate = atof(v);
    else if (!strcmp(a, "--sigma")) cfg->noise_sigma = atof(v);
    else if (!strcmp(a, "--gain")) {
      cfg->gain = atof(v);
      cfg->agc = 0;
    } else if (!strcmp(a, "--agc")) r = parse_agc(cfg, v, err, err_len);
    else if (!strcmp(a, "--ca")) r = parse_signal(cfg, NEN_GEN_CODE_CA, v, err, err_len);
    else if (!strcmp(a, "--mem")) r = parse_signal(cfg, NEN_GEN_CODE_MEMORY, v, err, err_len);
    else if (!strcmp(a, "--cw")) r = parse_interferer(cfg, 0, v, err, err_len);
    else if (!strcmp(a, "--pulse")) r = parse_interferer(cfg, 1, v, err, err_len);
    else return fail(err, err_len, "unknown option %s", a);
    if (r) return r;
    i++;
  }
  return 0;
}

int nen_gen_parse_string(nen_gen_cfg_t *cfg, const char *args, char *err, size_t err_len) {
  char *copy = strdup(args);
  char *argv[256];
  int argc = 0;
  for (char *tok = strtok(copy, " \t\n"); tok && argc < 256; tok = strtok(NULL, " \t\n")) argv[argc++] = tok;
  int r = nen_gen_parse_args(cfg, argc, argv, err, err_len);
  free(copy);
  return r;
}

/* ========================================================================== */
/* GENERATION                                                                  */
/* ========================================================================== */

nen_gen_t *nen_gen_new(const nen_gen_cfg_t *cfg) {
  nen_gen_t *g = (nen_gen_t *)calloc(1, sizeof(*g));
  g->cfg = *cfg;
  nen_rng_seed(&g->rng, cfg->seed);
  g->sample_rate = cfg->sample_rate * (1.0 + cfg->ppm * 1e-6);

  double sigma2 = cfg->noise_sigma * cfg->noise_sigma;
  double n0 = 2.0 * sigma2 / g->sample_rate;
  double power = 2.0 * sigma2;
  for (int s = 0; s < cfg->signal_count; s++) {
    const nen_gen_signal_t *sig = &cfg->signal[s];
    g->amplitude[s] = sqrt(pow(10.0, sig->cn0_dbhz / 10.0) * n0);
    power += g->amplitude[s] * g->amplitude[s];
    g->code_length[s] = sig->length;
    g->code[s] = (uint8_t *)malloc((size_t)sig->length);
    if (sig->kind == NEN_GEN_CODE_CA) nen_gen_ca_code(sig->prn, g->code[s]);
    else memcpy(g->code[s], sig->chips, (size_t)sig->length);
    /* the copy owns no pointers */
    g->cfg.signal[s].chips = NULL;
    g->cfg.signal[s].bits = NULL;
    g->cfg.signal[s].secondary = NULL;
    if (sig->bit_count) {
      g->cfg.signal[s].bits = (uint8_t *)malloc((size_t)sig->bit_count);
      memcpy(g->cfg.signal[s].bits, sig->bits, (size_t)sig->bit_count);
    }
    if (sig->secondary_length) {
      g->cfg.signal[s].secondary = (uint8_t *)malloc((size_t)sig->secondary_length);
      memcpy(g->cfg.signal[s].secondary, sig->secondary, (size_t)sig->secondary_length);
    }
  }
  for (int j = 0; j < cfg->interferer_count; j++) {
    const nen_gen_interferer_t *in = &cfg->interferer[j];
    double jam = 2.0 * sigma2 * pow(10.0, in->power_db / 10.0);
    g->jam_amplitude[j] = sqrt(jam);
    power += in->pulsed ? jam * in->width_s / in->period_s : jam;
  }

  if (cfg->gain > 0.0) g->gain = cfg->gain;
  else g->gain = cfg->agc_target_rms / sqrt(power / 2.0);
  return g;
}

void nen_gen_free(nen_gen_t *g) {
  if (!g) return;
  for (int s = 0; s < g->cfg.signal_count; s++) {
    free(g->code[s]);
    free(g->cfg.signal[s].bits);
    free(g->cfg.signal[s].secondary);
  }
  free(g);
}

uint64_t nen_gen_position(const nen_gen_t *g) { return g->position; }
double nen_gen_current_gain(const nen_gen_t *g) { return g->gain; }
double nen_gen_amplitude(const nen_gen_t *g, int s) { return g->amplitude[s]; }

double nen_gen_time(const nen_gen_t *g, uint64_t k) { return (double)k / g->sample_rate; }

static double code_doppler_scale(const nen_gen_signal_t *sig) {
  return sig->carrier_hz > 0.0 ? sig->chip_rate / sig->carrier_hz : 0.0;
}

/* Doppler integrated from sample 0, in cycles */
static double doppler_cycles(const nen_gen_signal_t *sig, double t) {
  return sig->doppler_hz * t + 0.5 * sig->doppler_rate * t * t + sig->doppler_jerk * t * t * t / 6.0;
}

double nen_gen_code_phase(const nen_gen_t *g, int s, uint64_t k) {
  const nen_gen_signal_t *sig = &g->cfg.signal[s];
  double t = nen_gen_time(g, k);
  return sig->code_phase + sig->chip_rate * t + code_doppler_scale(sig) * doppler_cycles(sig, t);
}

double nen_gen_carrier_phase(const nen_gen_t *g, int s, uint64_t k) {
  const nen_gen_signal_t *sig = &g->cfg.signal[s];
  double t = nen_gen_time(g, k);
  return sig->carrier_phase + g->cfg.if_hz * t + doppler_cycles(sig, t);
}

double nen_gen_carrier_freq(const nen_gen_t *g, int s, uint64_t k) {
  const nen_gen_signal_t *sig = &g->cfg.signal[s];
  double t = nen_gen_time(g, k);
  return g->cfg.if_hz + sig->doppler_hz + sig->doppler_rate * t + 0.5 * sig->doppler_jerk * t * t;
}

static double signal_sign(const nen_gen_t *g, int s, double chips) {
  const nen_gen_signal_t *sig = &g->cfg.signal[s];
  int length = g->code_length[s];
  double whole = floor(chips);
  int64_t c = (int64_t)whole;
  int64_t period = c >= 0 ? c / length : -((-c + length - 1) / length);
  int64_t chip = c - period * length;
  int v = g->code[s][chip];
  if (sig->bit_count) {
    int64_t b = period >= 0 ? period / sig->periods_per_bit : 0;
    v ^= sig->bits[b % sig->bit_count];
  }
  if (sig->secondary_length) {
    int64_t p = period % sig->secondary_length;
    if (p < 0) p += sig->secondary_length;
    v ^= sig->secondary[p];
  }
  if (sig->use_subcarrier) {
    int slot = (int)((chips - whole) * 16.0);
    if (slot > 15) slot = 15;
    v ^= (sig->subcarrier >> slot) & 1;
  }
  return v ? -1.0 : 1.0;
}

static int quantize(const nen_gen_t *g, double x) {
  double r = g->cfg.quant_floor ? floor(x) : floor(x + 0.5);
  if (r > 7.0) r = 7.0;
  if (r < -8.0) r = -8.0;
  return (int)r;
}

void nen_gen_run(nen_gen_t *g, uint8_t *out, size_t count, float *analog) {
  const nen_gen_cfg_t *cfg = &g->cfg;
  for (size_t n = 0; n < count; n++) {
    uint64_t k = g->position + n;
    double t = nen_gen_time(g, k);
    double re = cfg->noise_sigma * nen_rng_gauss(&g->rng);
    double im = cfg->noise_sigma * nen_rng_gauss(&g->rng);

    for (int s = 0; s < cfg->signal_count; s++) {
      double ph = nen_gen_carrier_phase(g, s, k);
      ph -= floor(ph);
      double a = g->amplitude[s] * signal_sign(g, s, nen_gen_code_phase(g, s, k));
      re += a * cos(2.0 * M_PI * ph);
      im += a * sin(2.0 * M_PI * ph);
    }

    for (int j = 0; j < cfg->interferer_count; j++) {
      const nen_gen_interferer_t *in = &cfg->interferer[j];
      if (in->pulsed) {
        double u = t - in->start_s;
        if (u < 0.0) continue;
        if (u - floor(u / in->period_s) * in->period_s >= in->width_s) continue;
      }
      double ph = in->phase + in->freq_hz * t;
      ph -= floor(ph);
      re += g->jam_amplitude[j] * cos(2.0 * M_PI * ph);
      im += g->jam_amplitude[j] * sin(2.0 * M_PI * ph);
    }

    double xi = g->gain * re, xq = g->gain * im;
    if (analog) {
      analog[2 * n] = (float)xi;
      analog[2 * n + 1] = (float)xq;
    }
    out[n] = nen_gen_pack(quantize(g, xi), quantize(g, xq));

    /* block AGC on the scaled input, before the quantizer clips it */
    if (cfg->agc) {
      g->agc_sum += xi * xi + xq * xq;
      if (++g->agc_count == cfg->agc_block) {
        double rms = sqrt(g->agc_sum / (2.0 * cfg->agc_block));
        if (rms > 0.0) g->gain *= exp(cfg->agc_alpha * log(cfg->agc_target_rms / rms));
        g->agc_sum = 0.0;
        g->agc_count = 0;
      }
    }
  }
  g->position += count;
}
