#include "nen_model_lock.h"

#include <stdlib.h>
#include <string.h>

/* LOG[f] = round(256 log2(1 + (f + 0.5) / 64)) */
static const uint8_t log_table[64] = {
    3,   9,   14,  20,  25,  30,  36,  41,  46,  51,  56,  61,  66,  71,  75,  80,  85,  89,  94,  98,  103, 107,
    111, 116, 120, 124, 128, 132, 136, 140, 144, 148, 152, 155, 159, 163, 167, 170, 174, 178, 181, 185, 188, 192,
    195, 198, 202, 205, 208, 212, 215, 218, 221, 224, 228, 231, 234, 237, 240, 243, 246, 249, 252, 255};

/* EXP[r] = round(2^15 2^(-r/64)), held to 32767 */
static const uint16_t exp_table[64] = {
    32767, 32415, 32066, 31720, 31379, 31041, 30706, 30376, 30048, 29725, 29405, 29088, 28774, 28464, 28158, 27855,
    27554, 27258, 26964, 26674, 26386, 26102, 25821, 25543, 25268, 24995, 24726, 24460, 24196, 23936, 23678, 23423,
    23170, 22921, 22674, 22430, 22188, 21949, 21713, 21479, 21247, 21019, 20792, 20568, 20347, 20127, 19911, 19696,
    19484, 19274, 19066, 18861, 18658, 18457, 18258, 18061, 17867, 17674, 17484, 17296, 17109, 16925, 16743, 16562};

#define LOG2_SAMPLE_RATE 6532 /* round(256 log2(48e6)) */
#define DB_PER_OCTAVE 12330   /* round(2^12 10 log10 2) */

typedef struct {
  int tracked;
  unsigned generation;
  unsigned phase;
  int last_neg, last_dom;

  /* window */
  uint64_t sum_power, sum_noise, sum_difference;
  uint32_t count;
  uint32_t window_start;

  /* bit sync */
  uint8_t bins[NEN_LOCK_BINS];
  unsigned leader, leader_count, runner_count;
  int synced;
  unsigned bit_phase;

  /* data bits */
  int bit_open;
  int32_t bit_sum;
  unsigned bit_count;
  uint64_t bits;
  uint64_t first_edge;
  uint32_t first_epoch;
  unsigned valid, gap, overflow, overrun, blanked;
} channel_state_t;

typedef struct {
  int locked;
  int synced;
  int estimate;
  unsigned windows;
  uint16_t cn0;
  int16_t pli;
} channel_status_t;

struct nen_lock_model {
  nen_lock_settings_t settings;
  unsigned bit_period[NEN_LOCK_CHANNELS];
  unsigned window_log2[NEN_LOCK_CHANNELS];
  channel_state_t state[NEN_LOCK_CHANNELS];
  channel_status_t status[NEN_LOCK_CHANNELS];
  uint32_t loss[3], loss_enable[3];
  uint32_t sync[3], sync_enable[3];
  uint32_t slip[3], slip_enable[3];
};

/* ARITHMETIC */
unsigned nen_lock_bitlen(uint64_t x) {
  unsigned n = 0;
  while (x) {
    n++;
    x >>= 1;
  }
  return n;
}

int nen_lock_log(uint64_t x) {
  unsigned e = nen_lock_bitlen(x) - 1;
  uint64_t top = (e >= 6) ? (x >> (e - 6)) : (x << (6 - e));
  return 256 * (int)e + log_table[(top - 64) & 63];
}

static int64_t shift_signed(int64_t v, int t) {
  if (t >= 0) return (int64_t)((uint64_t)v << t);
  return v >> -t;
}

static uint32_t magnitude(int32_t v) { return (uint32_t)(v ^ (v >> 31)); }

uint16_t nen_lock_cn0(int64_t power, uint64_t noise, uint32_t span, unsigned window_log2) {
  int64_t d = (int64_t)nen_lock_log((uint64_t)power) - nen_lock_log(noise) - nen_lock_log(span) +
              256 * (int64_t)window_log2 + LOG2_SAMPLE_RATE;
  int64_t cn0 = (d * DB_PER_OCTAVE) >> 12;
  if (cn0 < 0) return 0;
  if (cn0 > 65535) return 65535;
  return (uint16_t)cn0;
}

int16_t nen_lock_pli(int64_t difference, int64_t power) {
  uint64_t folded = (uint64_t)(difference ^ (difference >> 63));
  int g, r;
  int32_t value;
  if (folded == 0) return 0;
  g = nen_lock_log(folded) - nen_lock_log((uint64_t)power);
  if (g >= 0) {
    value = 32767;
  } else if (-g >= 4096) {
    value = 0;
  } else {
    r = -g;
    value = exp_table[(r >> 2) & 63] >> (r >> 8);
  }
  return (int16_t)(difference < 0 ? -value : value);
}

/* MODEL */
nen_lock_model_t *nen_lock_new(void) {
  nen_lock_model_t *m = (nen_lock_model_t *)calloc(1, sizeof *m);
  nen_lock_reset(m);
  return m;
}

void nen_lock_free(nen_lock_model_t *m) { free(m); }

void nen_lock_reset(nen_lock_model_t *m) {
  memset(m, 0, sizeof *m);
  m->settings.cn0_threshold = 0x1A00;
  m->settings.pli_threshold = 0x4000;
  m->settings.sync_minimum = 24;
  m->settings.sync_margin = 12;
  m->settings.slip_shift = 1;
  m->settings.record_bits = 32;
  for (int c = 0; c < NEN_LOCK_CHANNELS; c++) {
    m->bit_period[c] = 20;
    m->window_log2[c] = 12;
  }
}

void nen_lock_set(nen_lock_model_t *m, const nen_lock_settings_t *s) { m->settings = *s; }

void nen_lock_channel(nen_lock_model_t *m, unsigned channel, unsigned bit_period, unsigned window_log2) {
  m->bit_period[channel % NEN_LOCK_CHANNELS] = bit_period;
  m->window_log2[channel % NEN_LOCK_CHANNELS] = window_log2;
}

static void set_map(uint32_t *map, unsigned channel) { map[channel / 32] |= 1u << (channel % 32); }

static void restart(nen_lock_model_t *m, const nen_lock_dump_t *d, int neg, int dom) {
  channel_state_t *s = &m->state[d->channel];
  memset(s, 0, sizeof *s);
  s->tracked = 1;
  s->generation = d->generation & 0xff;
  s->window_start = (uint32_t)d->index;
  s->last_neg = neg;
  s->last_dom = dom;
  s->valid = 1;
  memset(&m->status[d->channel], 0, sizeof m->status[d->channel]);
}

static void send_record(const channel_state_t *s, const nen_lock_dump_t *d, unsigned P, nen_lock_outcome_t *out) {
  uint64_t head = 0x07;
  head |= (uint64_t)(d->channel & 0xff) << 8;
  head |= (uint64_t)(s->valid & 1) << 32;
  head |= (uint64_t)(s->gap & 1) << 33;
  head |= (uint64_t)(s->overflow & 1) << 34;
  head |= (uint64_t)(s->overrun & 1) << 35;
  head |= (uint64_t)(s->blanked & 1) << 36;
  head |= (uint64_t)(d->channel >= NEN_LOCK_BAND_CHANNELS) << 39;
  head |= (uint64_t)(d->band_gen & 0xff) << 40;
  head |= (uint64_t)(s->bit_count & 0xff) << 48;
  head |= (uint64_t)(s->generation & 0xff) << 56;
  out->record = 1;
  out->words[0] = head;
  out->words[1] = s->first_edge;
  out->words[2] = s->bits;
  out->words[3] = (uint64_t)s->first_epoch | (uint64_t)(P & 0x1f) << 32;
}

void nen_lock_dump(nen_lock_model_t *m, const nen_lock_dump_t *d, nen_lock_outcome_t *out) {
  const nen_lock_settings_t *cfg = &m->settings;
  unsigned c = d->channel % NEN_LOCK_CHANNELS;
  channel_state_t *s = &m->state[c];
  channel_status_t *st = &m->status[c];
  unsigned P = m->bit_period[c];
  unsigned k = m->window_log2[c];
  uint32_t mi = magnitude(d->prompt_i), mq = magnitude(d->prompt_q);
  uint32_t mag = mi | mq | magnitude(d->noise_i) | magnitude(d->noise_q);
  int shift = (int)nen_lock_bitlen(mag) - 15;
  int neg = d->prompt_i < 0;
  int dom = (uint64_t)mi >= ((uint64_t)mq << cfg->slip_shift);
  int32_t b = d->prompt_i >> 6;
  int64_t i, q, u, v, p, n, diff;
  int t;
  unsigned ph;
  int counted = 0;

  memset(out, 0, sizeof *out);
  if (shift < 0) shift = 0;

  /* RESTART */
  if (!s->tracked || s->generation != (d->generation & 0xff)) {
    restart(m, d, neg, dom);
    out->restart = 1;
    return;
  }

  /* TERMS */
  i = d->prompt_i >> shift;
  q = d->prompt_q >> shift;
  u = d->noise_i >> shift;
  v = d->noise_q >> shift;
  p = i * i + q * q;
  n = u * u + v * v;
  diff = i * i - q * q;
  t = 2 * shift - (int)k - 2;

  ph = (s->phase + 1 >= P) ? 0 : s->phase + 1;

  /* SLIP, from the state before the dump */
  if (s->synced && P != 0 && ph != s->bit_phase && neg != s->last_neg && dom && s->last_dom) {
    out->slip = 1;
    set_map(m->slip, c);
  }

  /* DATA BITS, from the state before the dump */
  if (s->synced) {
    unsigned closing = (s->bit_phase == 0) ? P - 1 : s->bit_phase - 1;
    if (ph == closing) {
      if (s->bit_open) {
        int32_t total = (int32_t)((uint32_t)s->bit_sum + (uint32_t)b);
        s->valid &= d->valid;
        s->gap |= d->gap;
        s->overflow |= d->overflow;
        s->overrun |= d->overrun;
        s->blanked |= d->blanked;
        if (total < 0) s->bits |= 1ull << (s->bit_count & 63);
        s->bit_count++;
        if (s->bit_count >= cfg->record_bits) {
          send_record(s, d, P, out);
          s->bit_count = 0;
          s->bits = 0;
        }
      }
      s->bit_open = 1;
      s->bit_sum = 0;
      if (s->bit_count == 0) {
        s->first_edge = d->index;
        s->first_epoch = d->code_epoch;
        s->valid = 1;
        s->gap = s->overflow = s->overrun = s->blanked = 0;
      }
    } else if (s->bit_open) {
      s->bit_sum = (int32_t)((uint32_t)s->bit_sum + (uint32_t)b);
      s->valid &= d->valid;
      s->gap |= d->gap;
      s->overflow |= d->overflow;
      s->overrun |= d->overrun;
      s->blanked |= d->blanked;
    }
  }

  /* HISTOGRAM */
  if (P != 0 && !s->synced && neg != s->last_neg && ph < NEN_LOCK_BINS && s->bins[ph] != 255) {
    unsigned value = ++s->bins[ph];
    counted = 1;
    if (ph == s->leader) {
      s->leader_count = value;
    } else if (value > s->leader_count) {
      s->runner_count = s->leader_count;
      s->leader = ph;
      s->leader_count = value;
    } else if (value > s->runner_count) {
      s->runner_count = value;
    }
  }
  if (counted && s->leader_count >= cfg->sync_minimum && s->leader_count >= s->runner_count + cfg->sync_margin) {
    s->synced = 1;
    s->bit_phase = s->leader;
    out->sync = 1;
    st->synced = 1;
    set_map(m->sync, c);
  }
  out->bit_phase = s->bit_phase;

  /* WINDOW */
  s->sum_power += (uint64_t)shift_signed(p, t);
  s->sum_noise += (uint64_t)shift_signed(n, t);
  s->sum_difference += (uint64_t)shift_signed(diff, t);
  if (s->count >= (1u << k) - 1) {
    int64_t power = (int64_t)(s->sum_power - s->sum_noise);
    uint32_t span = (uint32_t)d->index - s->window_start;
    int was_locked = st->locked;
    out->window_end = 1;
    if (power > 0 && s->sum_noise != 0 && span != 0) {
      out->estimate = 1;
      out->cn0 = nen_lock_cn0(power, s->sum_noise, span, k);
      out->pli = nen_lock_pli((int64_t)s->sum_difference, power);
    }
    out->locked = out->cn0 >= cfg->cn0_threshold && out->pli >= cfg->pli_threshold;
    out->loss = was_locked && !out->locked;
    st->locked = out->locked;
    st->estimate = 1;
    st->cn0 = out->cn0;
    st->pli = out->pli;
    st->windows = (st->windows + 1) & 0xff;
    if (out->loss) set_map(m->loss, c);
    s->sum_power = s->sum_noise = s->sum_difference = 0;
    s->count = 0;
    s->window_start = (uint32_t)d->index;
  } else {
    s->count++;
  }
  out->locked = st->locked;

  s->phase = ph;
  s->last_neg = neg;
  s->last_dom = dom;
}

/* REGISTERS */
static uint32_t map_word(const nen_lock_model_t *m, unsigned word, int field) {
  uint32_t value = 0;
  for (unsigned bit = 0; bit < 32; bit++) {
    unsigned c = 32 * word + bit;
    if (c >= NEN_LOCK_CHANNELS) break;
    if (field == 0 ? m->status[c].locked : m->status[c].synced) value |= 1u << bit;
  }
  return value;
}

static int any_pending(const uint32_t *status, const uint32_t *enable) {
  return ((status[0] & enable[0]) | (status[1] & enable[1]) | (status[2] & enable[2])) != 0;
}

int64_t nen_lock_register(const nen_lock_model_t *m, uint32_t offset) {
  unsigned w = (offset >> 2) & 3;
  if (offset == 0x018) {
    return any_pending(m->loss, m->loss_enable) << 1 | any_pending(m->sync, m->sync_enable) << 2 |
           any_pending(m->slip, m->slip_enable) << 3;
  }
  if (offset >= 0x020 && offset < 0x02C) return m->loss[w];
  if (offset >= 0x030 && offset < 0x03C) return m->loss_enable[w];
  if (offset >= 0x040 && offset < 0x04C) return m->sync[w];
  if (offset >= 0x050 && offset < 0x05C) return m->sync_enable[w];
  if (offset >= 0x060 && offset < 0x06C) return m->slip[w];
  if (offset >= 0x070 && offset < 0x07C) return m->slip_enable[w];
  if (offset >= 0x0A0 && offset < 0x0AC) return map_word(m, w, 0);
  if (offset >= 0x0B0 && offset < 0x0BC) return map_word(m, w, 1);
  if (offset >= 0x400 && offset < 0x400 + 4 * NEN_LOCK_CHANNELS) {
    const channel_status_t *st = &m->status[(offset - 0x400) / 4];
    return (uint32_t)(uint16_t)st->pli << 16 | st->cn0;
  }
  if (offset >= 0x600 && offset < 0x600 + 4 * NEN_LOCK_CHANNELS) {
    unsigned c = (offset - 0x600) / 4;
    const channel_status_t *st = &m->status[c];
    const channel_state_t *s = &m->state[c];
    return (uint32_t)st->locked | (uint32_t)st->synced << 1 | (uint32_t)st->estimate << 2 |
           (uint32_t)(s->bit_phase & 0x1f) << 3 | (uint32_t)st->windows << 8 | (uint32_t)(s->generation & 0xff) << 16;
  }
  return -1;
}

void nen_lock_write(nen_lock_model_t *m, uint32_t offset, uint32_t data) {
  unsigned w = (offset >> 2) & 3;
  uint32_t mask = (w < 2) ? 0xffffffffu : 0xffu;
  if (w > 2) return;
  if (offset >= 0x020 && offset < 0x02C) m->loss[w] &= ~data;
  if (offset >= 0x030 && offset < 0x03C) m->loss_enable[w] = data & mask;
  if (offset >= 0x040 && offset < 0x04C) m->sync[w] &= ~data;
  if (offset >= 0x050 && offset < 0x05C) m->sync_enable[w] = data & mask;
  if (offset >= 0x060 && offset < 0x06C) m->slip[w] &= ~data;
  if (offset >= 0x070 && offset < 0x07C) m->slip_enable[w] = data & mask;
}
