// Correlator-output model for the closed-loop jitter test, driven by the loop engine's updates.
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/nen_model_noise.h"
#include "../loop_unit/loop_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CHANNELS 72
#define COEF_VALUES 17
#define TWO_PI 6.283185307179586

typedef struct {
  // signal
  double doppler;       // Hz at t = 0
  double doppler_rate;  // Hz/s
  double phase0;        // cycles
  double code0;         // chips
  // local NCOs, phases in cycles and chips
  int32_t carr_base;    // 2^-32 cycle per sample
  int64_t code_base;    // 2^-48 chip per sample
  int32_t carr_correction;
  int64_t code_correction;
  double carr_float;    // corrections of the float loop, which may be fractional
  double code_float;
  double carr_phase;
  double code_phase;
  int bit;
  uint64_t rng;
} channel_model;

typedef struct {
  int channels;
  int dumps;
  double cn0_dbhz;
  double integration;
  double sample_rate;
  double chip_rate;
  double code_per_carrier;
  double sigma;
  int samples;  // per integration
  int coef[MAX_CHANNELS][COEF_VALUES];
  char output[1024];
  char updates[1024];
  channel_model ch[MAX_CHANNELS];
  int count[MAX_CHANNELS];
  int32_t last_acc[MAX_CHANNELS][6];
  int last_valid[MAX_CHANNELS];
  int last_mode[MAX_CHANNELS];
  int invalid_period[MAX_CHANNELS];  // every period-th dump is flagged invalid, 0 is none
  int hybrid_from[MAX_CHANNELS];     // dumps from..to-1 close in hybrid mode
  int hybrid_to[MAX_CHANNELS];
  double *phase_error;
  double *code_error;
  FILE *update_log;
} jitter_setup;

static jitter_setup setup;

static double triangle(double offset) {
  double a = fabs(offset);
  return a < 1.0 ? 1.0 - a : 0.0;
}

// Parameter file lines: "name value..." as written by test.py.
int jitter_open(const char *path) {
  FILE *f = fopen(path, "r");
  if (!f) return -1;
  memset(&setup, 0, sizeof(setup));
  char name[64];
  while (fscanf(f, "%63s", name) == 1) {
    if (!strcmp(name, "channels")) {
      if (fscanf(f, "%d", &setup.channels) != 1) return -2;
    } else if (!strcmp(name, "dumps")) {
      if (fscanf(f, "%d", &setup.dumps) != 1) return -2;
    } else if (!strcmp(name, "cn0_dbhz")) {
      if (fscanf(f, "%lf", &setup.cn0_dbhz) != 1) return -2;
    } else if (!strcmp(name, "integration")) {
      if (fscanf(f, "%lf", &setup.integration) != 1) return -2;
    } else if (!strcmp(name, "sample_rate")) {
      if (fscanf(f, "%lf", &setup.sample_rate) != 1) return -2;
    } else if (!strcmp(name, "chip_rate")) {
      if (fscanf(f, "%lf", &setup.chip_rate) != 1) return -2;
    } else if (!strcmp(name, "code_per_carrier")) {
      if (fscanf(f, "%lf", &setup.code_per_carrier) != 1) return -2;
    } else if (!strcmp(name, "sigma")) {
      if (fscanf(f, "%lf", &setup.sigma) != 1) return -2;
    } else if (!strcmp(name, "output")) {
      if (fscanf(f, "%1023s", setup.output) != 1) return -2;
    } else if (!strcmp(name, "updates")) {
      if (fscanf(f, "%1023s", setup.updates) != 1) return -2;
    } else if (!strcmp(name, "coef")) {
      for (int k = 0; k < COEF_VALUES; k++) {
        if (fscanf(f, "%d", &setup.coef[0][k]) != 1) return -2;
      }
      for (int c = 1; c < MAX_CHANNELS; c++) memcpy(setup.coef[c], setup.coef[0], sizeof(setup.coef[0]));
    } else if (!strcmp(name, "invalid")) {
      int c;
      if (fscanf(f, "%d", &c) != 1 || c < 0 || c >= MAX_CHANNELS) return -2;
      if (fscanf(f, "%d", &setup.invalid_period[c]) != 1) return -2;
    } else if (!strcmp(name, "hybrid")) {
      int c;
      if (fscanf(f, "%d", &c) != 1 || c < 0 || c >= MAX_CHANNELS) return -2;
      if (fscanf(f, "%d %d", &setup.hybrid_from[c], &setup.hybrid_to[c]) != 2) return -2;
    } else if (!strcmp(name, "channel_coef")) {
      int c;
      if (fscanf(f, "%d", &c) != 1 || c < 0 || c >= MAX_CHANNELS) return -2;
      for (int k = 0; k < COEF_VALUES; k++) {
        if (fscanf(f, "%d", &setup.coef[c][k]) != 1) return -2;
      }
    } else if (!strcmp(name, "channel")) {
      int c;
      double carr_error, code_error;
      unsigned long long seed;
      if (fscanf(f, "%d", &c) != 1 || c < 0 || c >= MAX_CHANNELS) return -2;
      channel_model *m = &setup.ch[c];
      if (fscanf(f, "%llu %lf %lf %lf %lf %lf %lf", &seed, &m->doppler, &m->doppler_rate, &m->phase0,
                 &m->code0, &carr_error, &code_error) != 7)
        return -2;
      m->rng = seed ? seed : 1;
      // the host base comes from acquisition, off by the given errors
      m->carr_base = (int32_t)llrint((m->doppler + carr_error) / setup.sample_rate * 4294967296.0);
      m->code_base = (int64_t)llrint((setup.chip_rate + setup.code_per_carrier * (m->doppler + carr_error)) /
                                     setup.sample_rate * 281474976710656.0);
      m->code_phase = m->code0 - code_error;
      m->carr_phase = 0.0;
      m->bit = 1;
    } else {
      return -3;
    }
  }
  fclose(f);
  if (setup.channels < 1 || setup.channels > MAX_CHANNELS || setup.dumps < 1) return -4;
  setup.samples = (int)llrint(setup.integration * setup.sample_rate);
  setup.phase_error = (double *)calloc((size_t)setup.channels * setup.dumps, sizeof(double));
  setup.code_error = (double *)calloc((size_t)setup.channels * setup.dumps, sizeof(double));
  if (setup.updates[0]) {
    setup.update_log = fopen(setup.updates, "w");
    if (!setup.update_log) return -5;
    fprintf(setup.update_log, "channel,dump,valid,mode,ie,qe,ip,qp,il,ql,carr,code,carr_freq,carr_rate,code_freq\n");
  }
  return 0;
}

int jitter_channels(void) { return setup.channels; }
int jitter_dumps(void) { return setup.dumps; }
int jitter_coef(int c, int k) { return setup.coef[c][k]; }

// valid bit and mode (loop model encoding) of the channel's next dump
int jitter_valid(int c) {
  int p = setup.invalid_period[c];
  return !(p > 0 && setup.count[c] % p == p - 1);
}

int jitter_mode(int c) {
  int k = setup.count[c];
  return (k >= setup.hybrid_from[c] && k < setup.hybrid_to[c]) ? LOOP_MODE_HYBRID : LOOP_MODE_SCALAR;
}

// Prompt, early and late of the next integration, with the NCO steps in force now.
void jitter_dump(int c, int *acc) {
  channel_model *m = &setup.ch[c];
  int k = setup.count[c];
  double T = setup.integration, fs = setup.sample_rate;
  double t = k * T;

  // signal phase and code at the start and averaged over the integration
  double freq = m->doppler + m->doppler_rate * t;
  double theta = m->phase0 + m->doppler * t + 0.5 * m->doppler_rate * t * t;
  double theta_mean = theta + freq * T / 2.0 + m->doppler_rate * T * T / 6.0;
  double code = m->code0 + setup.chip_rate * t +
                setup.code_per_carrier * (m->doppler * t + 0.5 * m->doppler_rate * t * t);
  double code_rate = setup.chip_rate + setup.code_per_carrier * freq;
  double code_mean =
      code + code_rate * T / 2.0 + setup.code_per_carrier * m->doppler_rate * T * T / 6.0;

  // local NCOs, stepping exactly
  int32_t carr_word = (int32_t)((uint32_t)m->carr_base + (uint32_t)m->carr_correction);
  double carr_step = (double)carr_word + m->carr_float;
  double code_step = (double)(m->code_base + m->code_correction) + m->code_float;
  double nco_freq = carr_step / 4294967296.0 * fs;
  double nco_rate = code_step / 281474976710656.0 * fs;
  double carr_advance = carr_step * setup.samples / 4294967296.0;
  double code_advance = code_step * setup.samples / 281474976710656.0;
  double phase_mean = m->carr_phase + carr_advance / 2.0;
  double replica_mean = m->code_phase + code_advance / 2.0;

  double phase_error = theta_mean - phase_mean;  // cycles
  double code_error = code_mean - replica_mean;   // chips
  double residual = freq + m->doppler_rate * T / 2.0 - nco_freq;
  (void)nco_rate;

  if (k % 2 == 0 && k > 0 && (nen_noise_next(&m->rng) & 1)) m->bit = -m->bit;

  // correlated noise on the three taps, spacing half a chip
  double amplitude = sqrt(2.0 * setup.sigma * setup.sigma * pow(10.0, setup.cn0_dbhz / 10.0) * T);
  double x = M_PI * residual * T;
  double loss = fabs(x) < 1e-12 ? 1.0 : sin(x) / x;
  double n[2][3];
  for (int r = 0; r < 2; r++) {
    double g0 = nen_noise_gaussian(&m->rng);
    double g1 = nen_noise_gaussian(&m->rng);
    double g2 = nen_noise_gaussian(&m->rng);
    n[r][0] = g0;
    n[r][1] = 0.5 * g0 + 0.8660254037844386 * g1;
    n[r][2] = 0.5773502691896258 * g1 + 0.816496580927726 * g2;
  }
  double offsets[3] = {-0.5, 0.0, 0.5};
  double wrapped = phase_error - floor(phase_error + 0.5);
  for (int tap = 0; tap < 3; tap++) {
    double level = m->bit * amplitude * loss * triangle(code_error + offsets[tap]);
    acc[2 * tap] = nen_noise_to_acc(level * cos(TWO_PI * wrapped) + setup.sigma * n[0][tap]);
    acc[2 * tap + 1] = nen_noise_to_acc(level * sin(TWO_PI * wrapped) + setup.sigma * n[1][tap]);
  }

  // Costas tracking is blind to half cycles, so the error is taken modulo one half.
  double folded = phase_error - 0.5 * floor(phase_error / 0.5 + 0.5);
  setup.phase_error[(size_t)c * setup.dumps + k] = TWO_PI * folded;
  setup.code_error[(size_t)c * setup.dumps + k] = code_error;

  m->carr_phase += carr_advance;
  m->code_phase += code_advance;
  setup.last_valid[c] = jitter_valid(c);
  setup.last_mode[c] = jitter_mode(c);
  setup.count[c] = k + 1;
  for (int j = 0; j < 6; j++) setup.last_acc[c][j] = acc[j];
}

// The loop model has taken the channel's last dump, so its state is the one the update was formed with.
void jitter_update(int c, int carr_correction, long long code_correction) {
  setup.ch[c].carr_correction = carr_correction;
  setup.ch[c].code_correction = code_correction;
  if (setup.update_log) {
    const loop_state *s = loop_model_state(c);
    const int32_t *a = setup.last_acc[c];
    fprintf(setup.update_log, "%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%lld,%lld,%lld,%lld\n", c, setup.count[c] - 1,
            setup.last_valid[c], setup.last_mode[c], a[0], a[1], a[2], a[3], a[4], a[5], carr_correction,
            code_correction, (long long)s->carr_freq, (long long)s->carr_rate, (long long)s->code_freq);
  }
}

// Corrections of a floating-point loop, in 2^-32 cycle and 2^-48 chip per sample
void jitter_steer(int c, double carr_correction, double code_correction) {
  setup.ch[c].carr_correction = 0;
  setup.ch[c].code_correction = 0;
  setup.ch[c].carr_float = carr_correction;
  setup.ch[c].code_float = code_correction;
}

// Phase (rad) and code (chip) errors of the channel's dumps so far, returns their number
int jitter_errors(int c, double *phase_error, double *code_error) {
  size_t first = (size_t)c * setup.dumps;
  memcpy(phase_error, setup.phase_error + first, (size_t)setup.count[c] * sizeof(double));
  memcpy(code_error, setup.code_error + first, (size_t)setup.count[c] * sizeof(double));
  return setup.count[c];
}

// Without an output line in the parameters nothing is written.
int jitter_close(void) {
  int status = 0;
  if (setup.output[0]) {
    FILE *f = fopen(setup.output, "w");
    if (f) {
      fprintf(f, "channel,dump,phase_error_rad,code_error_chip\n");
      for (int c = 0; c < setup.channels; c++) {
        for (int k = 0; k < setup.count[c]; k++) {
          size_t i = (size_t)c * setup.dumps + k;
          fprintf(f, "%d,%d,%.9e,%.9e\n", c, k, setup.phase_error[i], setup.code_error[i]);
        }
      }
      fclose(f);
    } else {
      status = -1;
    }
  }
  if (setup.update_log) fclose(setup.update_log);
  setup.update_log = NULL;
  free(setup.phase_error);
  free(setup.code_error);
  setup.phase_error = NULL;
  setup.code_error = NULL;
  return status;
}

#ifdef __cplusplus
}
#endif
