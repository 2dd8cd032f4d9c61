#ifndef NEN_MODEL_H
#define NEN_MODEL_H

#include <stddef.h>
#include <stdint.h>

#include "nen_model_fe.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NEN_TAPS 6
#define NEN_BLOCK_SAMPLES 512
#define NEN_CODE_RAM_WORDS 4096
#define NEN_MAX_COMMANDS 64
#define NEN_MAX_LATCHES 16

enum nen_mode { NEN_MODE_SCALAR = 0, NEN_MODE_VECTOR = 1, NEN_MODE_HYBRID = 2 };
enum nen_code_source { NEN_CODE_LFSR = 0, NEN_CODE_MEMORY = 1 };
enum nen_tap { NEN_TAP_VERY_EARLY, NEN_TAP_EARLY, NEN_TAP_PROMPT, NEN_TAP_LATE, NEN_TAP_VERY_LATE, NEN_TAP_NOISE };

enum nen_cmd_status {
  NEN_CMD_APPLIED = 0,
  NEN_CMD_LATE = 1,
  NEN_CMD_NOT_AFTER_PREVIOUS = 2,
  NEN_CMD_ADJUST_RANGE = 3,
  NEN_CMD_BAD_CHANNEL = 4,
  NEN_CMD_STOPPED = 5,
  NEN_CMD_FLUSHED = 6
};

enum nen_latch_kind { NEN_LATCH_PRESENT = 0, NEN_LATCH_DISABLED = 1, NEN_LATCH_STOPPED = 2, NEN_LATCH_NOT_STARTED = 3 };

/* ========================================================================== */
/* CODES                                                                       */
/* ========================================================================== */

typedef struct {
  unsigned source;
  uint16_t g1_feedback, g1_output, g1_init, g1_restart;
  uint16_t g2_feedback, g2_output, g2_init, g2_restart;
  uint16_t length;
  uint16_t memory_base;
  uint16_t secondary_base;
  uint16_t secondary_length;
  uint16_t subcarrier;
} nen_code_cfg_t;

/* generator state at the leading edge of a chip window */
typedef struct {
  uint16_t g1_state, g2_state;
  uint16_t g1_count, g2_count;
  uint16_t chip;
  uint16_t secondary_index;
} nen_code_state_t;

typedef struct {
  uint64_t word[NEN_CODE_RAM_WORDS];
} nen_code_ram_t;

void nen_code_ca_cfg(int prn, nen_code_cfg_t *cfg);
int nen_code_primary(const nen_code_cfg_t *cfg, const nen_code_ram_t *ram, uint8_t *chips);
int nen_code_secondary(const nen_code_cfg_t *cfg, const nen_code_ram_t *ram, uint8_t *chips);
void nen_code_state_at(const nen_code_cfg_t *cfg, int chip, int secondary_index, nen_code_state_t *state);
int nen_code_fill(const nen_code_cfg_t *cfg, const nen_code_ram_t *ram, nen_code_state_t *state, int count,
                  uint8_t *chips);

/* ========================================================================== */
/* LANE ARITHMETIC                                                             */
/* ========================================================================== */

typedef struct {
  unsigned gap, overflow, overrun, blanked;
  unsigned band_gen;
} nen_block_flags_t;

typedef struct {
  nen_code_cfg_t code;
  int16_t tap_offset[NEN_TAPS];  /* 1/64 chip */
  unsigned mode;
  unsigned int_periods;
  uint32_t first_dump_epoch;
  int32_t carr_step;
  uint32_t carr_phase;
  uint64_t code_step;
  uint64_t code_frac;
  uint16_t code_chip;
  uint16_t secondary_index;
  uint64_t start_block;
} nen_chan_cfg_t;

typedef struct {
  uint64_t index;
  unsigned tag;
  int set_carr_step;
  int32_t carr_step;
  int set_code_step;
  uint64_t code_step;
  int32_t carr_adjust;   /* 2^-32 cycle */
  int64_t code_adjust;   /* 2^-48 chip, signed 51 */
  int set_mode;
  unsigned mode;
} nen_cmd_t;

typedef struct {
  unsigned valid, gap, overflow, overrun, blanked;
  unsigned band_gen;
} nen_dump_flags_t;

typedef struct {
  unsigned channel;
  unsigned generation;
  unsigned mode;
  uint64_t index;
  uint32_t code_epoch;
  uint32_t dump_count;
  nen_dump_flags_t flags;
  int32_t acc[NEN_TAPS][2];  /* [tap][0 = I, 1 = Q] */
} nen_dump_t;

typedef struct {
  unsigned channel;
  unsigned kind;
  uint32_t epoch;
  uint64_t index;
  uint64_t code_frac;
  uint16_t code_chip;
  uint32_t code_epoch;
  uint32_t carr_phase;
  int32_t carr_whole;
  uint32_t dump_count;
  nen_dump_flags_t flags;
} nen_latch_t;

/* channel state at a sample index, before the events of that sample */
typedef struct {
  uint64_t n;
  uint32_t P;
  int32_t W;
  int32_t Bc, Cc;
  uint64_t F;
  uint16_t K;
  uint32_t E;
  uint16_t X;
  uint64_t Bk;
  int64_t Ck;
  uint32_t D;
  unsigned N;
  int32_t acc[NEN_TAPS][2];
  nen_block_flags_t G;
  uint32_t dump_count;
  unsigned mode;
} nen_chan_state_t;

typedef struct nen_chan nen_chan_t;

/* final outcome of a command that reached a shadow slot */
typedef struct {
  unsigned tag;
  unsigned status;
  uint64_t index;
} nen_outcome_t;

enum nen_stop_reason { NEN_STOP_COMMIT = 0, NEN_STOP_TIME_LOST = 1, NEN_STOP_OVERRUN = 2 };

typedef struct {
  uint64_t index;
  uint32_t number;
} nen_epoch_t;

enum nen_run_result { NEN_RUN_DONE = 0, NEN_RUN_WAIT = 1, NEN_RUN_IDLE = 2 };

nen_chan_t *nen_chan_new(unsigned channel);
void nen_chan_free(nen_chan_t *ch);
void nen_chan_set_code_ram(nen_chan_t *ch, const nen_code_ram_t *ram);
int nen_chan_start(nen_chan_t *ch, const nen_chan_cfg_t *cfg);
int nen_chan_start_table(nen_chan_t *ch, const nen_chan_cfg_t *cfg, const uint8_t *primary,
                         const uint8_t *secondary);
void nen_chan_stop(nen_chan_t *ch);
void nen_chan_halt(nen_chan_t *ch, unsigned reason);
unsigned nen_chan_stop_kind(const nen_chan_t *ch);
void nen_chan_commit_update(nen_chan_t *ch, const int16_t *tap_offset, unsigned int_periods);
int nen_chan_window(const nen_chan_t *ch);
int nen_chan_outcome(nen_chan_t *ch, nen_outcome_t *out);
int nen_cmd_not_after_previous(const nen_chan_t *ch, const nen_cmd_t *cmd);
int64_t nen_chan_epoch_sample(const nen_chan_t *ch, uint32_t epoch, uint64_t limit);
void nen_chan_set_generation(nen_chan_t *ch, unsigned generation);
unsigned nen_chan_generation(const nen_chan_t *ch);
int nen_chan_enabled(const nen_chan_t *ch);
int nen_chan_waiting(const nen_chan_t *ch);
const nen_chan_state_t *nen_chan_state(const nen_chan_t *ch);

/* command bookkeeping */
unsigned nen_cmd_check(const nen_chan_t *ch, const nen_cmd_t *cmd);
int nen_chan_command(nen_chan_t *ch, const nen_cmd_t *cmd);
int nen_chan_epoch(nen_chan_t *ch, const nen_epoch_t *epoch);

/* per sample: events (steps 1 and 2), an optional update, then steps 3 to 5 */
int nen_chan_events(nen_chan_t *ch, nen_dump_t *dump);
int nen_chan_update(nen_chan_t *ch, unsigned generation, int32_t carr_correction, int64_t code_correction);
int nen_chan_accumulate(nen_chan_t *ch, uint8_t sample, const nen_block_flags_t *flags, nen_latch_t *latch);

/* whole ranges from a ring */
typedef struct nen_ring nen_ring_t;
nen_ring_t *nen_ring_new(void);
void nen_ring_free(nen_ring_t *ring);
void nen_ring_write(nen_ring_t *ring, uint64_t index, uint8_t sample);
void nen_ring_set_flags(nen_ring_t *ring, uint64_t block, const nen_block_flags_t *flags);
int nen_ring_read(const nen_ring_t *ring, uint64_t index, uint8_t *sample, nen_block_flags_t *flags);

typedef void (*nen_dump_fn)(void *user, const nen_dump_t *dump);
typedef void (*nen_latch_fn)(void *user, const nen_latch_t *latch);

int nen_chan_run(nen_chan_t *ch, const nen_ring_t *ring, uint64_t end, nen_dump_fn on_dump, nen_latch_fn on_latch,
                 void *user);

/* ========================================================================== */
/* LOOP ENGINE                                                                 */
/* ========================================================================== */

#define NEN_LOOP_CHANNELS 72

typedef struct {
  int32_t mant;    /* signed 16 */
  unsigned shift;  /* 6 bits */
} nen_loop_gain_t;

typedef struct {
  unsigned fll_four_quadrant;
  nen_loop_gain_t pll_prop, pll_vel, pll_acc;
  nen_loop_gain_t fll_vel, fll_acc;
  nen_loop_gain_t dll_prop, dll_vel;
  nen_loop_gain_t code_aid;
} nen_loop_coef_t;

typedef struct {
  unsigned generation;
  unsigned mode;
  unsigned prompt_valid;
  int16_t prompt_i, prompt_q;
  int64_t carr_freq, carr_rate, code_freq;  /* 2^-64 per sample */
} nen_loop_state_t;

typedef struct {
  nen_loop_state_t state[NEN_LOOP_CHANNELS];
  nen_loop_coef_t coef[NEN_LOOP_CHANNELS];
} nen_loop_t;

typedef struct {
  int16_t prompt_i, prompt_q;
  int ep, ef, ec;
} nen_loop_disc_t;

typedef struct {
  unsigned channel;
  unsigned generation;
  int32_t carr_correction;
  int64_t code_correction;  /* signed 48 */
} nen_loop_update_t;

void nen_loop_init(nen_loop_t *loop);
void nen_loop_commit(nen_loop_t *loop, unsigned channel, unsigned generation);
void nen_loop_set_coef(nen_loop_t *loop, unsigned channel, const nen_loop_coef_t *coef);
int nen_loop_dump(nen_loop_t *loop, const nen_dump_t *dump, nen_loop_update_t *update);
void nen_loop_discriminators(const nen_loop_state_t *s, const nen_loop_coef_t *k, const nen_dump_t *d,
                             nen_loop_disc_t *out);
void nen_loop_normalize(const int64_t *v, int n, int width, int16_t *out);
void nen_loop_cordic(int op, int64_t x, int64_t y, int64_t *x16, int *z16);
int nen_loop_cordic_angle(int i);

/* carrier table and single steps, exposed for tests */
int nen_carrier_cos(int k);
int nen_carrier_sin(int k);
int32_t nen_sc(const nen_chan_state_t *s);
uint64_t nen_sk(const nen_chan_state_t *s);

#ifdef __cplusplus
}
#endif

#endif
