#ifndef NEN_MODEL_LOCK_H
#define NEN_MODEL_LOCK_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NEN_LOCK_CHANNELS 72
#define NEN_LOCK_BAND_CHANNELS 36
#define NEN_LOCK_BINS 20
#define NEN_LOCK_RECORD_WORDS 4 /* 64-bit words of beats 0 and 1, word 0 holds beat 0 bits 63:0 */

/* unit-wide settings, register fields as written */
typedef struct {
  uint16_t cn0_threshold; /* Tc, 2^-8 dB-Hz */
  int16_t pli_threshold;  /* Tp, 2^-15 */
  unsigned sync_minimum;  /* Sm */
  unsigned sync_margin;   /* Sg */
  unsigned slip_shift;    /* h */
  unsigned record_bits;   /* R */
} nen_lock_settings_t;

typedef struct {
  unsigned channel;
  unsigned generation;
  uint64_t index; /* first sample of the next integration */
  uint32_t code_epoch;
  unsigned valid, gap, overflow, overrun, blanked;
  unsigned band_gen;
  int32_t prompt_i, prompt_q;
  int32_t noise_i, noise_q;
} nen_lock_dump_t;

typedef struct {
  int restart;
  int window_end;
  int estimate; /* the window gave an estimate */
  uint16_t cn0;
  int16_t pli;
  int locked;
  int loss;
  int sync;
  unsigned bit_phase;
  int slip;
  int record;
  uint64_t words[NEN_LOCK_RECORD_WORDS];
} nen_lock_outcome_t;

typedef struct nen_lock_model nen_lock_model_t;

nen_lock_model_t *nen_lock_new(void);
void nen_lock_free(nen_lock_model_t *m);
void nen_lock_reset(nen_lock_model_t *m);
void nen_lock_set(nen_lock_model_t *m, const nen_lock_settings_t *s);
void nen_lock_channel(nen_lock_model_t *m, unsigned channel, unsigned bit_period, unsigned window_log2);
void nen_lock_dump(nen_lock_model_t *m, const nen_lock_dump_t *d, nen_lock_outcome_t *out);

/* Register value as the tracking block shows it once every dump given is through, for the channel
   status, estimate and map registers (offsets from the block base). Returns -1 for other offsets. */
int64_t nen_lock_register(const nen_lock_model_t *m, uint32_t offset);
void nen_lock_write(nen_lock_model_t *m, uint32_t offset, uint32_t data);

/* arithmetic of the lock chapter, for tests of the model itself */
unsigned nen_lock_bitlen(uint64_t x);
int nen_lock_log(uint64_t x);
uint16_t nen_lock_cn0(int64_t power, uint64_t noise, uint32_t span, unsigned window_log2);
int16_t nen_lock_pli(int64_t difference, int64_t power);

#ifdef __cplusplus
}
#endif

#endif
