#ifndef LOCK_MODEL_H
#define LOCK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LOCK_CHANNELS 72
#define LOCK_BINS 20
#define LOCK_RECORD_WORDS 8 /* 64-bit words of a 64-byte record */

typedef struct {
  int pli_threshold; /* signed, 2^-15 */
  int cn0_threshold; /* 2^-8 dB-Hz */
  int sync_minimum;
  int sync_margin;
  int slip_shift;
  int record_bits;
} lock_cfg;

typedef struct {
  int channel;
  int generation;
  uint64_t index;
  uint32_t code_epoch;
  int valid, gap, overflow, overrun, blanked;
  int band_gen;
  int32_t prompt_i, prompt_q, noise_i, noise_q;
} lock_dump;

typedef struct {
  int restart;
  int window_end;
  int cn0;
  int pli;
  int lock;
  int sync;
  int bit_phase;
  int slip;
  int record;
  uint64_t words[LOCK_RECORD_WORDS];
} lock_result;

void lock_model_reset(void);
void lock_model_set_cfg(const lock_cfg *cfg);
void lock_model_set_channel(int channel, int bit_period, int window);
void lock_model_process(const lock_dump *dump, lock_result *result);

/* estimate helpers, also used by the testbench */
int lock_model_log2(uint64_t value); /* 2^-8, value above zero */

#ifdef __cplusplus
}
#endif

#endif
