#include <stdint.h>
#include <stdlib.h>

#include "nen_model_epoch.h"

#ifdef __cplusplus
extern "C" {
#endif

void *nen_model_epoch_new(int number, long long band0_index, long long band1_index) {
  nen_epoch_set_t *set = (nen_epoch_set_t *)malloc(sizeof(*set));
  nen_epoch_set_init(set, (uint32_t)number, (uint64_t)band0_index, (uint64_t)band1_index);
  return set;
}

void nen_model_epoch_free(void *h) { free(h); }

void nen_model_epoch_channels(void *h, int channels) { nen_epoch_set_channels((nen_epoch_set_t *)h, (unsigned)channels); }

/* flags: 0 valid, 1 gap, 2 overflow, 3 overrun, 4 blanked, 15:8 band generation */
void nen_model_epoch_entry(void *h, int channel, int kind, int locked, int generation, int mode, int flags,
                           long long code_frac, int code_chip, int code_epoch, int carr_phase, int carr_whole,
                           int dump_count) {
  nen_epoch_entry_t e;
  e.kind = (unsigned)kind;
  e.locked = (unsigned)locked & 1u;
  e.generation = (unsigned)generation & 0xffu;
  e.mode = (unsigned)mode & 3u;
  e.valid = (unsigned)flags & 1u;
  e.gap = ((unsigned)flags >> 1) & 1u;
  e.overflow = ((unsigned)flags >> 2) & 1u;
  e.overrun = ((unsigned)flags >> 3) & 1u;
  e.blanked = ((unsigned)flags >> 4) & 1u;
  e.band_gen = ((unsigned)flags >> 8) & 0xffu;
  e.code_frac = (uint64_t)code_frac;
  e.code_chip = (uint16_t)code_chip;
  e.code_epoch = (uint32_t)code_epoch;
  e.carr_phase = (uint32_t)carr_phase;
  e.carr_whole = (int32_t)carr_whole;
  e.dump_count = (uint32_t)dump_count;
  nen_epoch_set_entry((nen_epoch_set_t *)h, (unsigned)channel, &e);
}

void nen_model_epoch_absence(void *h, int lost0, int lost1, int cut) {
  nen_epoch_set_t *set = (nen_epoch_set_t *)h;
  set->lost[0] = (unsigned)lost0 & 1u;
  set->lost[1] = (unsigned)lost1 & 1u;
  set->cut = (unsigned)cut & 1u;
}

/* band b entry time and damage, and the skew */
void nen_model_epoch_time(void *h, int band, int measured, int damaged, long long whole, int frac) {
  nen_epoch_set_t *set = (nen_epoch_set_t *)h;
  set->measured[band & 1] = (unsigned)measured & 1u;
  set->damaged[band & 1] = (unsigned)damaged & 1u;
  set->at[band & 1].whole = (uint64_t)whole;
  set->at[band & 1].frac = (uint32_t)frac;
}

void nen_model_epoch_skew(void *h, int known, long long skew) {
  nen_epoch_set_t *set = (nen_epoch_set_t *)h;
  set->skew_known = (unsigned)known & 1u;
  set->skew = (int64_t)skew;
}

void *nen_model_epoch_clock_new(void) {
  nen_epoch_clock_t *clock = (nen_epoch_clock_t *)calloc(1, sizeof(*clock));
  return clock;
}

void nen_model_epoch_clock_free(void *clock) { free(clock); }

void nen_model_epoch_clock_step(void *clock, int commit) { nen_epoch_clock_step((nen_epoch_clock_t *)clock, commit); }

void nen_model_epoch_open(void *h, void *clock) {
  nen_epoch_set_open((nen_epoch_set_t *)h, (const nen_epoch_clock_t *)clock);
}

int nen_model_epoch_entry_strobe(void *h, void *clock, int band, int number, int damaged, long long whole, int frac) {
  nen_epoch_time_t at;
  at.whole = (uint64_t)whole;
  at.frac = (uint32_t)frac;
  return nen_epoch_entry_strobe((nen_epoch_set_t *)h, (const nen_epoch_clock_t *)clock, (unsigned)band,
                                (uint32_t)number, at, (unsigned)damaged & 1u);
}

int nen_model_epoch_skew_strobe(void *h, void *clock, int number, long long skew) {
  return nen_epoch_skew_strobe((nen_epoch_set_t *)h, (const nen_epoch_clock_t *)clock, (uint32_t)number,
                               (int64_t)skew);
}

/* the entry kind the record set carries for a channel */
int nen_model_epoch_final_kind(void *h, int channel) {
  nen_epoch_entry_t e;
  nen_epoch_final_entry((const nen_epoch_set_t *)h, (unsigned)channel, &e);
  return (int)e.kind;
}

long long nen_model_epoch_word(void *h, int record, int word) {
  uint64_t w[NEN_EPOCH_RECORD_WORDS];
  nen_epoch_pack((const nen_epoch_set_t *)h, record, w);
  return (long long)w[word & (NEN_EPOCH_RECORD_WORDS - 1)];
}

#ifdef __cplusplus
}
#endif
