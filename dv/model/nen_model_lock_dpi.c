#include "nen_model_lock.h"

#ifdef __cplusplus
extern "C" {
#endif

void *nen_model_lock_new(void) { return nen_lock_new(); }

void nen_model_lock_reset(void *h) { nen_lock_reset((nen_lock_model_t *)h); }

void nen_model_lock_set(void *h, int cn0_threshold, int pli_threshold, int sync_minimum, int sync_margin,
                        int slip_shift, int record_bits) {
  nen_lock_settings_t s;
  s.cn0_threshold = (uint16_t)cn0_threshold;
  s.pli_threshold = (int16_t)pli_threshold;
  s.sync_minimum = (unsigned)sync_minimum & 0xff;
  s.sync_margin = (unsigned)sync_margin & 0xff;
  s.slip_shift = (unsigned)slip_shift & 3;
  s.record_bits = (unsigned)record_bits & 0x7f;
  nen_lock_set((nen_lock_model_t *)h, &s);
}

void nen_model_lock_channel(void *h, int channel, int bit_period, int window_log2) {
  nen_lock_channel((nen_lock_model_t *)h, (unsigned)channel, (unsigned)bit_period, (unsigned)window_log2);
}

/* flags: 0 valid, 1 gap, 2 overflow, 3 overrun, 4 blanked, 15:8 band generation. outcome: 0 restart, 1 window
   end, 2 estimate, 3 locked, 4 loss, 5 sync, 6 slip, 7 record, 15:8 bit phase, 31:16 cn0; pli goes to pli. */
int nen_model_lock_dump(void *h, int channel, int generation, long long index, int code_epoch, int flags,
                        int prompt_i, int prompt_q, int noise_i, int noise_q, int *pli, long long *word0,
                        long long *word1, long long *word2, long long *word3) {
  nen_lock_dump_t d;
  nen_lock_outcome_t o;
  d.channel = (unsigned)channel;
  d.generation = (unsigned)generation & 0xff;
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
  nen_lock_dump((nen_lock_model_t *)h, &d, &o);
  *pli = o.pli;
  *word0 = (long long)o.words[0];
  *word1 = (long long)o.words[1];
  *word2 = (long long)o.words[2];
  *word3 = (long long)o.words[3];
  return o.restart | o.window_end << 1 | o.estimate << 2 | o.locked << 3 | o.loss << 4 | o.sync << 5 |
         o.slip << 6 | o.record << 7 | (int)(o.bit_phase & 0xff) << 8 | (int)o.cn0 << 16;
}

/* register value, or -1 for an offset the model does not hold */
long long nen_model_lock_register(void *h, int offset) {
  return (long long)nen_lock_register((const nen_lock_model_t *)h, (uint32_t)offset);
}

void nen_model_lock_write(void *h, int offset, int data) {
  nen_lock_write((nen_lock_model_t *)h, (uint32_t)offset, (uint32_t)data);
}

#ifdef __cplusplus
}
#endif
