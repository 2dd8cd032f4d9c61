/* DPI entry points of the lock model and a dump synthesizer at a set C/N0 with 50 bit/s data. */
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../model/nen_model_noise.h"
#include "lock_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SAMPLE_RATE 48000.0
#define SAMPLES_PER_MS 48000
#define MS_PER_BIT 20
#define WIPED_RMS 20.0 /* one wiped sample, per rail */
#define TWO_PI 6.283185307179586

/* REFERENCE MODEL */

void lock_dpi_reset(void) { lock_model_reset(); }

/* pli_threshold, cn0_threshold, sync_minimum, sync_margin, slip_shift, record_bits */
void lock_dpi_cfg(const int *values) {
  lock_cfg c;
  c.pli_threshold = (int16_t)values[0];
  c.cn0_threshold = values[1] & 0xffff;
  c.sync_minimum = values[2] & 0xff;
  c.sync_margin = values[3] & 0xff;
  c.slip_shift = values[4] & 3;
  c.record_bits = values[5] & 0x7f;
  lock_model_set_cfg(&c);
}

void lock_dpi_channel(int channel, int period, int window) { lock_model_set_channel(channel, period, window); }

/* flags: 0 valid, 1 gap, 2 overflow, 3 overrun, 4 blanked, 15:8 band generation
 * result: restart, window_end, cn0, pli, lock, sync, bit_phase, slip, record */
void lock_dpi_process(int channel, int generation, long long index, int code_epoch, int flags,
                      const int *acc, int *result, long long *words) {
  lock_dump d;
  lock_result r;
  d.channel = channel;
  d.generation = generation;
  d.index = (uint64_t)index;
  d.code_epoch = (uint32_t)code_epoch;
  d.valid = flags & 1;
  d.gap = (flags >> 1) & 1;
  d.overflow = (flags >> 2) & 1;
  d.overrun = (flags >> 3) & 1;
  d.blanked = (flags >> 4) & 1;
  d.band_gen = (flags >> 8) & 0xff;
  d.prompt_i = acc[0];
  d.prompt_q = acc[1];
  d.noise_i = acc[2];
  d.noise_q = acc[3];
  lock_model_process(&d, &r);
  result[0] = r.restart;
  result[1] = r.window_end;
  result[2] = r.cn0;
  result[3] = r.pli;
  result[4] = r.lock;
  result[5] = r.sync;
  result[6] = r.bit_phase;
  result[7] = r.slip;
  result[8] = r.record;
  for (int w = 0; w < LOCK_RECORD_WORDS; w++) words[w] = (long long)r.words[w];
}

/* DUMP SYNTHESIZER
 * Prompt I and Q carry the data bit at amplitude A with a small phase error, and every tap carries
 * independent Gaussian noise of standard deviation sigma per rail. With T the integration time,
 * C/N0 = A^2 / (2 sigma^2 T). */

typedef struct {
  double cn0_dbhz;
  int ms;              /* integration */
  int signal;          /* 0 removes the signal */
  int data;            /* 0 is a pilot */
  double sigma;
  double amplitude;
  double phase;        /* mean phase error, rad */
  double phase_jitter; /* rad */
  uint64_t origin;     /* sample index of a data-bit edge */
  uint64_t next_index; /* first sample of the next integration */
  uint32_t code_epoch;
  uint64_t seed;
  uint64_t rng;
  int32_t last[4];
} synth_channel;

static synth_channel synth[LOCK_CHANNELS];

static int data_bit(const synth_channel *s, int64_t bit) {
  uint64_t h = s->seed * 0x9E3779B97F4A7C15ull + (uint64_t)bit * 0xBF58476D1CE4E5B9ull;
  h ^= h >> 31;
  h *= 0x94D049BB133111EBull;
  h ^= h >> 29;
  return (int)(h & 1);
}

/* start is the first sample of the first integration, bit_offset the dumps from the last bit edge */
void synth_setup(int channel, double cn0_dbhz, int ms, int data, long long start, int bit_offset,
                 double phase, long long seed) {
  synth_channel *s = &synth[channel];
  memset(s, 0, sizeof *s);
  s->cn0_dbhz = cn0_dbhz;
  s->ms = ms;
  s->signal = 1;
  s->data = data;
  s->sigma = WIPED_RMS * sqrt((double)SAMPLES_PER_MS * ms);
  s->amplitude = sqrt(2.0 * s->sigma * s->sigma * pow(10.0, cn0_dbhz / 10.0) * ms * 1e-3);
  s->phase = phase;
  s->phase_jitter = 0.05;
  s->next_index = (uint64_t)start;
  s->origin = (uint64_t)start - (uint64_t)bit_offset * SAMPLES_PER_MS * ms;
  s->code_epoch = 1000;
  s->seed = (uint64_t)seed;
  s->rng = (uint64_t)seed * 0x2545F4914F6CDD1Dull + 7;
  if (s->rng == 0) s->rng = 1;
}

void synth_signal(int channel, int on) { synth[channel].signal = on; }

/* a half-cycle slip of the carrier phase */
void synth_slip(int channel) { synth[channel].phase += TWO_PI / 2.0; }

/* acc: prompt I, prompt Q, noise I, noise Q; index: first sample of the next integration */
void synth_next(int channel, int *acc, long long *index, int *code_epoch) {
  synth_channel *s = &synth[channel];
  uint64_t first = s->next_index;
  int64_t bit = (int64_t)((first - s->origin) / ((uint64_t)SAMPLES_PER_MS * MS_PER_BIT));
  double sign = (s->data && data_bit(s, bit)) ? -1.0 : 1.0;
  double level = s->signal ? sign * s->amplitude : 0.0;
  double phi = s->phase + s->phase_jitter * nen_noise_gaussian(&s->rng);
  acc[0] = nen_noise_to_acc(level * cos(phi) + s->sigma * nen_noise_gaussian(&s->rng));
  acc[1] = nen_noise_to_acc(level * sin(phi) + s->sigma * nen_noise_gaussian(&s->rng));
  acc[2] = nen_noise_to_acc(s->sigma * nen_noise_gaussian(&s->rng));
  acc[3] = nen_noise_to_acc(s->sigma * nen_noise_gaussian(&s->rng));
  s->next_index = first + (uint64_t)SAMPLES_PER_MS * s->ms;
  s->code_epoch += (uint32_t)s->ms;
  *index = (long long)s->next_index;
  *code_epoch = (int)s->code_epoch;
}

/* the generated bit that starts at edge, or -1 when edge is not a bit edge */
int synth_bit(int channel, long long edge) {
  const synth_channel *s = &synth[channel];
  uint64_t span = (uint64_t)SAMPLES_PER_MS * MS_PER_BIT;
  uint64_t offset = (uint64_t)edge - s->origin;
  if (offset % span != 0) return -1;
  return data_bit(s, (int64_t)(offset / span));
}

int synth_samples(int channel) { return SAMPLES_PER_MS * synth[channel].ms; }

#ifdef __cplusplus
}
#endif
