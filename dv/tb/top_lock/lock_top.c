/* The lock model of the lock unit testbench, with the channel status that the tracking registers show. */
#include <stdint.h>
#include <string.h>

#include "../lock_unit/lock_model.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  int generation;
  int locked, synced, estimate, windows, bit_phase;
  int cn0, pli;
  int loss, sync_seen, slip_seen; /* sticky */
} channel_status;

static channel_status status[LOCK_CHANNELS];
static uint64_t record[LOCK_RECORD_WORDS];

void lock_top_reset(void) {
  lock_model_reset();
  memset(status, 0, sizeof status);
}

void lock_top_cfg(int pli_threshold, int cn0_threshold, int sync_minimum, int sync_margin, int slip_shift,
                  int record_bits) {
  lock_cfg c;
  c.pli_threshold = (int16_t)pli_threshold;
  c.cn0_threshold = cn0_threshold & 0xffff;
  c.sync_minimum = sync_minimum & 0xff;
  c.sync_margin = sync_margin & 0xff;
  c.slip_shift = slip_shift & 3;
  c.record_bits = record_bits & 0x7f;
  lock_model_set_cfg(&c);
}

void lock_top_channel(int channel, int bit_period, int window) { lock_model_set_channel(channel, bit_period, window); }

/* flags: 0 valid, 1 gap, 2 overflow, 3 overrun, 4 blanked, 15:8 band generation. Returns 1 with a data-bit
   record, whose words lock_top_record_word gives. */
int lock_top_dump(int channel, int generation, long long index, int code_epoch, int flags, int prompt_i,
                  int prompt_q, int noise_i, int noise_q) {
  lock_dump d;
  lock_result r;
  channel_status *s = &status[channel % LOCK_CHANNELS];
  d.channel = channel;
  d.generation = generation & 0xff;
  d.index = (uint64_t)index;
  d.code_epoch = (uint32_t)code_epoch;
  d.valid = flags & 1;
  d.gap = (flags >> 1) & 1;
  d.overflow = (flags >> 2) & 1;
  d.overrun = (flags >> 3) & 1;
  d.blanked = (flags >> 4) & 1;
  d.band_gen = (flags >> 8) & 0xff;
  d.prompt_i = prompt_i;
  d.prompt_q = prompt_q;
  d.noise_i = noise_i;
  d.noise_q = noise_q;
  lock_model_process(&d, &r);

  if (r.restart) {
    s->generation = generation & 0xff;
    s->locked = s->synced = s->estimate = s->windows = s->bit_phase = 0;
    s->cn0 = s->pli = 0;
    return 0;
  }
  if (r.window_end) {
    if (s->locked && !r.lock) s->loss = 1;
    s->locked = r.lock;
    s->estimate = 1;
    s->windows = (s->windows + 1) & 0xff;
    s->cn0 = r.cn0;
    s->pli = r.pli;
  }
  if (r.sync) {
    s->synced = 1;
    s->sync_seen = 1;
  }
  s->bit_phase = r.bit_phase;
  if (r.slip) s->slip_seen = 1;
  if (r.record) memcpy(record, r.words, sizeof record);
  return r.record;
}

long long lock_top_record_word(int word) { return (long long)record[word % LOCK_RECORD_WORDS]; }

/* 0 estimate register, 1 status register, 2 locked, 3 loss, 4 sync seen, 5 slip seen */
int lock_top_status(int channel, int field) {
  const channel_status *s = &status[channel % LOCK_CHANNELS];
  switch (field) {
    case 0: return (int)(((uint32_t)(s->pli & 0xffff) << 16) | (uint32_t)(s->cn0 & 0xffff));
    case 1:
      return s->locked | s->synced << 1 | s->estimate << 2 | (s->bit_phase & 0x1f) << 3 | s->windows << 8 |
             s->generation << 16;
    case 2: return s->locked;
    case 3: return s->loss;
    case 4: return s->sync_seen;
    case 5: return s->slip_seen;
    default: return 0;
  }
}

void lock_top_clear_loss(int channel) { status[channel % LOCK_CHANNELS].loss = 0; }

#ifdef __cplusplus
}
#endif
