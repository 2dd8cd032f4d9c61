#ifndef NEN_MODEL_EPOCH_H
#define NEN_MODEL_EPOCH_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NEN_EPOCH_CHANNELS 72 /* channels of the default configuration, the most a set holds */
#define NEN_EPOCH_RECORD_WORDS 8 /* 64-bit words of a 64-byte record, word 0 holds beat 0 bits 63:0 */

enum nen_epoch_entry {
  NEN_ENTRY_PRESENT = 0,
  NEN_ENTRY_DISABLED = 1,
  NEN_ENTRY_STOPPED = 2,
  NEN_ENTRY_NOT_STARTED = 3,
  NEN_ENTRY_BAND_LOST = 4,
  NEN_ENTRY_CUT = 5
};

/* one channel's entry as the lane hands it over, before band loss or a cut replaces it */
typedef struct {
  unsigned kind;
  unsigned locked;
  unsigned generation;
  unsigned mode;
  unsigned valid, gap, overflow, overrun, blanked;
  unsigned band_gen;
  uint64_t code_frac;
  uint16_t code_chip;
  uint32_t code_epoch;
  uint32_t carr_phase;
  int32_t carr_whole;
  uint32_t dump_count;
} nen_epoch_entry_t;

/* time base value, band-0 samples with a 32-bit fraction */
typedef struct {
  uint64_t whole;
  uint32_t frac;
} nen_epoch_time_t;

typedef struct {
  unsigned channels; /* channels of the configuration, band 1 holds the upper half */
  uint32_t number;
  uint32_t schedule; /* epoch commits before the cycle in which the epoch opened */
  uint64_t opened;   /* that cycle */
  uint64_t index[2];
  unsigned lost[2];     /* band reported absent */
  unsigned cut;
  unsigned measured[2]; /* entry time of the band known */
  unsigned damaged[2];  /* the epoch sample was a gap or an overflow fill */
  nen_epoch_time_t at[2];
  unsigned skew_known;
  int64_t skew;
  int have[NEN_EPOCH_CHANNELS];
  nen_epoch_entry_t entry[NEN_EPOCH_CHANNELS];
} nen_epoch_set_t;

/* a set of NEN_EPOCH_CHANNELS channels, nen_epoch_set_channels changes the count before any entry */
void nen_epoch_set_init(nen_epoch_set_t *set, uint32_t number, uint64_t band0_index, uint64_t band1_index);
void nen_epoch_set_channels(nen_epoch_set_t *set, unsigned channels);
int nen_epoch_band(const nen_epoch_set_t *set, unsigned channel);
void nen_epoch_set_entry(nen_epoch_set_t *set, unsigned channel, const nen_epoch_entry_t *entry);

/* Cycles, and schedules counted in epoch commits. nen_epoch_clock_step ends a cycle, with or without a commit. */
typedef struct {
  uint64_t cycle;
  uint32_t now;  /* commits before the current cycle */
  uint32_t last; /* commits before the previous cycle */
} nen_epoch_clock_t;

void nen_epoch_clock_step(nen_epoch_clock_t *clock, int commit);

/* the epoch opens in the current cycle */
void nen_epoch_set_open(nen_epoch_set_t *set, const nen_epoch_clock_t *clock);

/* strobes of the current cycle, taken only by an epoch of their own schedule and number, 1 when taken */
int nen_epoch_entry_strobe(nen_epoch_set_t *set, const nen_epoch_clock_t *clock, unsigned band, uint32_t number,
                           nen_epoch_time_t at, unsigned damaged);
int nen_epoch_skew_strobe(nen_epoch_set_t *set, const nen_epoch_clock_t *clock, uint32_t number, int64_t skew);

/* the entry that the record set carries for a channel, after band loss and cut */
void nen_epoch_final_entry(const nen_epoch_set_t *set, unsigned channel, nen_epoch_entry_t *out);

/* record k of the set: 0 is the epoch record, 1 + c the latch record of channel c, 1 + channels records in all */
void nen_epoch_pack(const nen_epoch_set_t *set, int k, uint64_t words[NEN_EPOCH_RECORD_WORDS]);

#ifdef __cplusplus
}
#endif

#endif
