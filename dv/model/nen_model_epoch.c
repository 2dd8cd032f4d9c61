#include "nen_model_epoch.h"

#include <string.h>

#define MASK48 0xffffffffffffull

void nen_epoch_set_init(nen_epoch_set_t *set, uint32_t number, uint64_t band0_index, uint64_t band1_index) {
  memset(set, 0, sizeof(*set));
  set->channels = NEN_EPOCH_CHANNELS;
  set->number = number;
  set->index[0] = band0_index;
  set->index[1] = band1_index;
}

void nen_epoch_set_channels(nen_epoch_set_t *set, unsigned channels) {
  set->channels = channels > NEN_EPOCH_CHANNELS ? NEN_EPOCH_CHANNELS : channels;
}

int nen_epoch_band(const nen_epoch_set_t *set, unsigned channel) { return channel >= set->channels / 2; }

void nen_epoch_set_entry(nen_epoch_set_t *set, unsigned channel, const nen_epoch_entry_t *entry) {
  if (channel >= set->channels) return;
  set->entry[channel] = *entry;
  set->have[channel] = 1;
}

void nen_epoch_clock_step(nen_epoch_clock_t *clock, int commit) {
  clock->cycle++;
  clock->last = clock->now;
  if (commit) clock->now++;
}

/* An epoch that opens in a commit's cycle belongs to the schedule before the commit. */
void nen_epoch_set_open(nen_epoch_set_t *set, const nen_epoch_clock_t *clock) {
  set->schedule = clock->now;
  set->opened = clock->cycle;
}

/* An entry strobe reports a sample presented in the cycle before it, and the time base reports no sample that is
   presented together with a commit, so the strobe belongs to the commits before its own cycle. A skew strobe
   follows the second entry of its epoch by a cycle and belongs to the commits before the previous cycle. Either
   reaches only an epoch that opened before the strobe's cycle, so an epoch that opens in a commit's cycle takes
   no entry time and at most the skew of the cycle after. */
int nen_epoch_entry_strobe(nen_epoch_set_t *set, const nen_epoch_clock_t *clock, unsigned band, uint32_t number,
                           nen_epoch_time_t at, unsigned damaged) {
  if (band > 1 || set->schedule != clock->now || set->number != number) return 0;
  if (clock->cycle < set->opened + 1) return 0;
  set->measured[band] = 1;
  set->damaged[band] = damaged ? 1 : 0;
  set->at[band] = at;
  return 1;
}

int nen_epoch_skew_strobe(nen_epoch_set_t *set, const nen_epoch_clock_t *clock, uint32_t number, int64_t skew) {
  if (set->schedule != clock->last || set->number != number) return 0;
  if (clock->cycle < set->opened + 1) return 0;
  set->skew_known = 1;
  set->skew = skew;
  return 1;
}

/* An entry that arrived before the band loss or the cut stays. Every missing one takes the reason, band loss
   first, since a lost band is reported in every epoch it touches. */
void nen_epoch_final_entry(const nen_epoch_set_t *set, unsigned channel, nen_epoch_entry_t *out) {
  memset(out, 0, sizeof(*out));
  if (channel >= set->channels) return;
  if (set->have[channel]) {
    *out = set->entry[channel];
    if (out->kind != NEN_ENTRY_PRESENT) {
      unsigned kind = out->kind, locked = out->locked;
      memset(out, 0, sizeof(*out));
      out->kind = kind;
      out->locked = locked;
    }
    return;
  }
  out->kind = set->lost[nen_epoch_band(set, channel)] ? NEN_ENTRY_BAND_LOST : NEN_ENTRY_CUT;
}

static int damaged(const nen_epoch_entry_t *e) { return e->gap || e->overflow || e->overrun; }

static void pack_epoch(const nen_epoch_set_t *set, uint64_t *w) {
  unsigned present = 0, invalid = 0, flags = 0;
  for (unsigned c = 0; c < set->channels; c++) {
    nen_epoch_entry_t e;
    nen_epoch_final_entry(set, c, &e);
    if (e.kind != NEN_ENTRY_PRESENT) continue;
    present++;
    if (damaged(&e)) invalid++;
    flags |= (e.gap ? 1u : 0u) | (e.overflow ? 2u : 0u) | (e.overrun ? 4u : 0u) | (e.blanked ? 8u : 0u);
  }
  int valid = !set->lost[0] && !set->lost[1] && !set->cut && invalid == 0;

  /* beat 0 */
  w[0] = 0x02ull;
  w[0] |= (uint64_t)(valid ? 1 : 0) << 32;
  w[0] |= (uint64_t)flags << 33;
  w[0] |= (uint64_t)(set->lost[0] ? 1 : 0) << 48;
  w[0] |= (uint64_t)(set->lost[1] ? 1 : 0) << 49;
  w[0] |= (uint64_t)(set->measured[0] ? 1 : 0) << 50;
  w[0] |= (uint64_t)(set->measured[1] ? 1 : 0) << 51;
  w[0] |= (uint64_t)(set->skew_known ? 1 : 0) << 52;
  w[0] |= (uint64_t)(set->damaged[0] ? 1 : 0) << 53;
  w[0] |= (uint64_t)(set->damaged[1] ? 1 : 0) << 54;
  w[0] |= (uint64_t)(set->cut ? 1 : 0) << 55;
  w[1] = set->index[0];

  /* beat 1 */
  w[2] = set->index[1];
  w[3] = (uint64_t)set->skew;

  /* beats 2 and 3, 96-bit times */
  w[4] = (set->at[0].whole << 32) | set->at[0].frac;
  w[5] = (set->at[0].whole >> 32) | ((uint64_t)set->number << 32);
  w[6] = (set->at[1].whole << 32) | set->at[1].frac;
  w[7] = (set->at[1].whole >> 32) | ((uint64_t)(present & 0xff) << 32) | ((uint64_t)(invalid & 0xff) << 40);
}

static void pack_latch(const nen_epoch_set_t *set, unsigned channel, uint64_t *w) {
  nen_epoch_entry_t e;
  nen_epoch_final_entry(set, channel, &e);
  int band = nen_epoch_band(set, channel);
  int present = e.kind == NEN_ENTRY_PRESENT;

  /* beat 0 */
  w[0] = 0x03ull | ((uint64_t)channel << 8);
  w[0] |= (uint64_t)band << 39;
  w[0] |= (uint64_t)(e.kind & 7) << 48;
  if (e.kind <= NEN_ENTRY_NOT_STARTED) w[0] |= (uint64_t)(e.locked ? 1 : 0) << 51;
  if (present) {
    unsigned flags = (e.gap ? 1u : 0u) | (e.overflow ? 2u : 0u) | (e.overrun ? 4u : 0u) | (e.blanked ? 8u : 0u);
    w[0] |= (uint64_t)(damaged(&e) ? 0 : 1) << 32;
    w[0] |= (uint64_t)flags << 33;
    w[0] |= (uint64_t)(e.mode & 3) << 37;
    w[0] |= (uint64_t)(e.band_gen & 0xff) << 40;
    w[0] |= (uint64_t)(e.generation & 0xff) << 56;
  }
  w[1] = set->index[band];

  /* beats 1 and 2 */
  if (present) {
    w[2] = (e.code_frac & MASK48) | ((uint64_t)e.code_chip << 48);
    w[3] = (uint64_t)e.code_epoch;
    w[4] = (uint64_t)e.carr_phase | ((uint64_t)(uint32_t)e.carr_whole << 32);
    w[5] = (uint64_t)e.dump_count;
  }
  w[3] |= (uint64_t)set->number << 32;
}

void nen_epoch_pack(const nen_epoch_set_t *set, int k, uint64_t words[NEN_EPOCH_RECORD_WORDS]) {
  memset(words, 0, sizeof(uint64_t) * NEN_EPOCH_RECORD_WORDS);
  if (k == 0) pack_epoch(set, words);
  else if (k > 0 && (unsigned)k <= set->channels) pack_latch(set, (unsigned)(k - 1), words);
}
