/* Reference model of the lock unit, written from the lock detection chapter. */
#include "lock_model.h"

#include <math.h>
#include <string.h>

#define BAND_CHANNELS 36
#define LOG_SAMPLE_RATE 6532 /* 2^8 log2(48e6) */
#define DECIBELS_PER_OCTAVE 12330

typedef struct {
  int known;
  int generation;
  int window_count;
  uint32_t window_start;
  uint64_t sum_prompt, sum_noise, sum_narrow; /* exact, modulo 2^64 */
  int phase;
  int last_negative, last_dominant;
  int histogram[LOCK_BINS];
  int leader, leader_count, runner_count;
  int synced, bit_phase, close_phase;
  int bit_open;
  int32_t bit_sum;
  uint64_t bits;
  int bit_count;
  uint64_t first_edge;
  uint32_t first_epoch;
  int rec_valid, rec_gap, rec_overflow, rec_overrun, rec_blanked;
} channel_state;

static lock_cfg cfg;
static int bit_period[LOCK_CHANNELS];
static int window_shift[LOCK_CHANNELS];
static channel_state state[LOCK_CHANNELS];
static int log_table[64];
static int exp_table[64];

static void build_tables(void) {
  for (int f = 0; f < 64; f++) {
    log_table[f] = (int)lround(256.0 * log2(1.0 + (f + 0.5) / 64.0));
    int e = (int)lround(32768.0 * pow(2.0, -f / 64.0));
    exp_table[f] = e > 32767 ? 32767 : e;
  }
}

void lock_model_reset(void) {
  build_tables();
  memset(state, 0, sizeof state);
  for (int c = 0; c < LOCK_CHANNELS; c++) {
    bit_period[c] = 20;
    window_shift[c] = 12;
  }
  cfg.pli_threshold = 0x4000;
  cfg.cn0_threshold = 0x1a00;
  cfg.sync_minimum = 24;
  cfg.sync_margin = 12;
  cfg.slip_shift = 1;
  cfg.record_bits = 32;
}

void lock_model_set_cfg(const lock_cfg *c) { cfg = *c; }

void lock_model_set_channel(int channel, int period, int window) {
  bit_period[channel] = period;
  window_shift[channel] = window;
}

static int bit_length(uint64_t v) {
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

int lock_model_log2(uint64_t value) {
  int e = bit_length(value) - 1;
  int f = (int)((value << (63 - e)) >> 57) & 63;
  return 256 * e + log_table[f];
}

static uint32_t magnitude(int32_t v) { return (uint32_t)(v ^ (v >> 31)); }

/* floor(v * 2^t) into 64 bits */
static uint64_t place(int64_t v, int t) {
  if (t >= 0) return (uint64_t)v << t;
  return (uint64_t)(v >> (-t));
}

static void estimates(const channel_state *s, uint64_t prompt, uint64_t noise, uint64_t narrow,
                      uint32_t span, int window, lock_result *r) {
  (void)s;
  int64_t excess = (int64_t)(prompt - noise);
  int estimate = excess > 0 && noise != 0 && span != 0;
  uint64_t narrow_mag = narrow ^ (uint64_t)((int64_t)narrow >> 63);
  int negative = (int64_t)narrow < 0;
  r->cn0 = 0;
  r->pli = 0;
  if (estimate) {
    int ratio = lock_model_log2((uint64_t)excess) - lock_model_log2(noise);
    int time = lock_model_log2(span) - 256 * window - LOG_SAMPLE_RATE;
    int density = ratio - time;
    int64_t decibels = ((int64_t)density * DECIBELS_PER_OCTAVE) >> 12;
    if (decibels < 0) decibels = 0;
    if (decibels > 65535) decibels = 65535;
    r->cn0 = (int)decibels;
    if (narrow_mag != 0) {
      int coherence = lock_model_log2(narrow_mag) - lock_model_log2((uint64_t)excess);
      int magnitude_q15;
      if (coherence >= 0) {
        magnitude_q15 = 32767;
      } else {
        int h = -coherence;
        if ((h >> 8) > 15)
          magnitude_q15 = 0;
        else
          magnitude_q15 = exp_table[(h >> 2) & 63] >> (h >> 8);
      }
      r->pli = negative ? -magnitude_q15 : magnitude_q15;
    }
  }
  r->lock = r->cn0 >= cfg.cn0_threshold && r->pli >= cfg.pli_threshold;
}

void lock_model_process(const lock_dump *d, lock_result *r) {
  channel_state *s = &state[d->channel];
  int period = bit_period[d->channel];
  int window = window_shift[d->channel];
  memset(r, 0, sizeof *r);

  /* terms */
  uint32_t combined =
      magnitude(d->prompt_i) | magnitude(d->prompt_q) | magnitude(d->noise_i) | magnitude(d->noise_q);
  int b = bit_length(combined);
  int shift = b > 15 ? b - 15 : 0;
  int32_t ip = d->prompt_i >> shift, qp = d->prompt_q >> shift;
  int32_t in = d->noise_i >> shift, qn = d->noise_q >> shift;
  int64_t p = (int64_t)ip * ip + (int64_t)qp * qp;
  int64_t n = (int64_t)in * in + (int64_t)qn * qn;
  int64_t nd = (int64_t)ip * ip - (int64_t)qp * qp;
  int t = 2 * shift - window - 2;
  uint64_t prompt_term = place(p, t), noise_term = place(n, t), narrow_term = place(nd, t);
  int negative = d->prompt_i < 0;
  int dominant = (uint64_t)magnitude(d->prompt_i) >= ((uint64_t)magnitude(d->prompt_q) << cfg.slip_shift);
  int32_t bit_term = d->prompt_i >> 6;

  int restart = !s->known || s->generation != d->generation;
  r->restart = restart;
  if (restart) {
    memset(s, 0, sizeof *s);
    s->known = 1;
    s->generation = d->generation;
    s->window_start = (uint32_t)d->index;
    s->last_negative = negative;
    s->last_dominant = dominant;
    s->rec_valid = 1;
    return;
  }

  int phase = (s->phase + 1 >= period) ? 0 : s->phase + 1;
  int flip = negative != s->last_negative;

  /* window */
  uint64_t sum_prompt = s->sum_prompt + prompt_term;
  uint64_t sum_noise = s->sum_noise + noise_term;
  uint64_t sum_narrow = s->sum_narrow + narrow_term;
  if (s->window_count >= (1 << window) - 1) {
    r->window_end = 1;
    estimates(s, sum_prompt, sum_noise, sum_narrow, (uint32_t)d->index - s->window_start, window, r);
    s->window_count = 0;
    s->window_start = (uint32_t)d->index;
    s->sum_prompt = s->sum_noise = s->sum_narrow = 0;
  } else {
    s->window_count++;
    s->sum_prompt = sum_prompt;
    s->sum_noise = sum_noise;
    s->sum_narrow = sum_narrow;
  }

  /* slip, from the state before this dump */
  r->slip = s->synced && period != 0 && phase != s->bit_phase && flip && dominant && s->last_dominant;

  /* bit extraction, from the state before this dump */
  int synced_before = s->synced;
  if (synced_before && period != 0 && phase == s->close_phase) {
    int32_t total = (int32_t)((uint32_t)s->bit_sum + (uint32_t)bit_term);
    int valid = s->rec_valid && d->valid;
    int gap = s->rec_gap || d->gap, overflow = s->rec_overflow || d->overflow;
    int overrun = s->rec_overrun || d->overrun, blanked = s->rec_blanked || d->blanked;
    int emitted = 0;
    if (s->bit_open) {
      uint64_t bits = s->bits | ((uint64_t)(total < 0) << s->bit_count);
      int count = s->bit_count + 1;
      if (count >= cfg.record_bits) {
        emitted = 1;
        r->record = 1;
        uint32_t flags = (uint32_t)valid | (uint32_t)gap << 1 | (uint32_t)overflow << 2 |
                         (uint32_t)overrun << 3 | (uint32_t)blanked << 4 |
                         (uint32_t)(d->channel >= BAND_CHANNELS) << 7 | (uint32_t)d->band_gen << 8 |
                         (uint32_t)count << 16 | (uint32_t)d->generation << 24;
        r->words[0] = 0x07u | (uint64_t)d->channel << 8 | (uint64_t)flags << 32;
        r->words[1] = s->first_edge;
        r->words[2] = bits;
        r->words[3] = (uint64_t)s->first_epoch | (uint64_t)period << 32;
      } else {
        s->bits = bits;
        s->bit_count = count;
        s->rec_valid = valid;
        s->rec_gap = gap;
        s->rec_overflow = overflow;
        s->rec_overrun = overrun;
        s->rec_blanked = blanked;
      }
    }
    if (!s->bit_open || emitted) {
      s->bits = 0;
      s->bit_count = 0;
      s->first_edge = d->index;
      s->first_epoch = d->code_epoch;
      s->rec_valid = 1;
      s->rec_gap = s->rec_overflow = s->rec_overrun = s->rec_blanked = 0;
    }
    s->bit_open = 1;
    s->bit_sum = 0;
  } else if (s->bit_open) {
    s->bit_sum = (int32_t)((uint32_t)s->bit_sum + (uint32_t)bit_term);
    s->rec_valid = s->rec_valid && d->valid;
    s->rec_gap |= d->gap;
    s->rec_overflow |= d->overflow;
    s->rec_overrun |= d->overrun;
    s->rec_blanked |= d->blanked;
  }

  /* histogram */
  if (period != 0 && !synced_before && flip && phase < LOCK_BINS && s->histogram[phase] != 255) {
    int value = ++s->histogram[phase];
    if (phase == s->leader) {
      s->leader_count = value;
    } else if (value > s->leader_count) {
      s->runner_count = s->leader_count;
      s->leader = phase;
      s->leader_count = value;
    } else if (value > s->runner_count) {
      s->runner_count = value;
    }
    if (s->leader_count >= cfg.sync_minimum && s->leader_count >= s->runner_count + cfg.sync_margin) {
      s->synced = 1;
      s->bit_phase = s->leader;
      s->close_phase = s->leader == 0 ? period - 1 : s->leader - 1;
      r->sync = 1;
    }
  }
  r->bit_phase = s->bit_phase;

  s->phase = phase;
  s->last_negative = negative;
  s->last_dominant = dominant;
}
