#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <unistd.h>
#include <string.h>

#include "nen_model_acq.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ========================================================================== */
/* TRANSFORMS                                                                  */
/* ========================================================================== */

static nen_acq_cpx_t fft_in[NEN_ACQ_MAX_POINTS], fft_out[NEN_ACQ_MAX_POINTS];

void nen_acq_dpi_fft_put(int position, int re, int im) {
  fft_in[position & (NEN_ACQ_MAX_POINTS - 1)].re = re;
  fft_in[position & (NEN_ACQ_MAX_POINTS - 1)].im = im;
}

int nen_acq_dpi_fft_run(int inverse, int log2_points) {
  return nen_acq_fft_stream(inverse, log2_points, fft_in, fft_out);
}

void nen_acq_dpi_fft_get(int position, int *re, int *im) {
  *re = fft_out[position & (NEN_ACQ_MAX_POINTS - 1)].re;
  *im = fft_out[position & (NEN_ACQ_MAX_POINTS - 1)].im;
}

int nen_acq_dpi_bitrev(int position, int log2_points) {
  return (int)nen_acq_bitrev((unsigned)position, log2_points);
}

int nen_acq_dpi_twiddle_cos(int t) { return nen_acq_twiddle_cos(t); }
int nen_acq_dpi_twiddle_sin(int t) { return nen_acq_twiddle_sin(t); }

/* ========================================================================== */
/* ROTATION                                                                    */
/* ========================================================================== */

void nen_acq_dpi_rotate(int i, int q, int phase, int *wi, int *wq) { nen_acq_rotate(i, q, (uint32_t)phase, wi, wq); }


/* ========================================================================== */
/* RING STORE                                                                  */
/* ========================================================================== */

#define STORE_BLOCKS 8192  /* per band, direct mapped, so a capture may span this many blocks */

typedef struct {
  int used;
  uint64_t block;
  uint8_t sample[512];
  unsigned gap, overflow, overrun, blanked, band_gen;
} store_block_t;

static store_block_t store[2][STORE_BLOCKS];

static store_block_t *store_find(int band, uint64_t block, int create) {
  store_block_t *b = &store[band & 1][block % STORE_BLOCKS];
  if (b->used && b->block == block) return b;
  if (!create) return NULL;
  memset(b, 0, sizeof(*b));
  b->used = 1;
  b->block = block;
  return b;
}

void nen_acq_dpi_ring_clear(void) { memset(store, 0, sizeof(store)); }

void nen_acq_dpi_ring_write(int band, long long index, int sample) {
  store_block_t *b = store_find(band, (uint64_t)index / 512, 1);
  if (b) b->sample[(uint64_t)index % 512] = (uint8_t)sample;
}

void nen_acq_dpi_ring_flags(int band, long long block, int gap, int overflow, int overrun, int blanked,
                            int band_gen) {
  store_block_t *b = store_find(band, (uint64_t)block, 1);
  if (!b) return;
  b->gap = (unsigned)gap;
  b->overflow = (unsigned)overflow;
  b->overrun = (unsigned)overrun;
  b->blanked = (unsigned)blanked;
  b->band_gen = (unsigned)band_gen & 0xffu;
}

/* Testbenches without the lane model do not link nen_model_lane.c, so its ring reader is weak here. */
#pragma weak nen_ring_read

/* Copies blocks first to last (inclusive) of a lane ring model, samples and flags, into the store of band.
   Returns -1 if the ring no longer holds one of them. */
int nen_acq_dpi_ring_copy(int band, void *ring, long long first, long long last) {
  if (!nen_ring_read) return -1;
  for (uint64_t block = (uint64_t)first; block <= (uint64_t)last; block++) {
    store_block_t *b = store_find(band, block, 1);
    nen_block_flags_t flags;
    for (unsigned k = 0; k < NEN_BLOCK_SAMPLES; k++) {
      if (nen_ring_read((const nen_ring_t *)ring, block * NEN_BLOCK_SAMPLES + k, &b->sample[k], &flags)) return -1;
    }
    b->gap = flags.gap;
    b->overflow = flags.overflow;
    b->overrun = flags.overrun;
    b->blanked = flags.blanked;
    b->band_gen = flags.band_gen & 0xffu;
  }
  return 0;
}

/* ========================================================================== */
/* JOBS                                                                        */
/* ========================================================================== */

enum {
  FIELD_TAG, FIELD_BAND, FIELD_CAPTURE, FIELD_BLOCK, FIELD_MIX_STEP, FIELD_RESAMPLE_STEP, FIELD_REQUANT_SHIFT,
  FIELD_LOG2_POINTS, FIELD_HALF, FIELD_COHERENT, FIELD_NONCOHERENT, FIELD_SOURCE, FIELD_G1_FEEDBACK,
  FIELD_G1_OUTPUT, FIELD_G1_INIT, FIELD_G1_RESTART, FIELD_G2_FEEDBACK, FIELD_G2_OUTPUT, FIELD_G2_INIT,
  FIELD_G2_RESTART, FIELD_LENGTH, FIELD_MEMORY_BASE, FIELD_START_CHIP, FIELD_CODE_STEP, FIELD_DOPPLER_START,
  FIELD_DOPPLER_STEP, FIELD_BINS, FIELD_THRESHOLD
};

static nen_acq_job_t job;
static uint64_t code_ram[NEN_CODE_RAM_WORDS];
static uint8_t snapshot[NEN_ACQ_SNAPSHOT_POINTS];
static struct {
  int valid;
  unsigned points;
  nen_acq_outcome_t outcome;
} last;
static nen_acq_result_t result;
static uint64_t result_table[NEN_ACQ_MAX_BINS * NEN_ACQ_MAX_POINTS];
static nen_acq_outcome_t outcome;
static nen_acq_record_t records[NEN_ACQ_MAX_RECORDS];
static int record_count;
static long capture_used;

void nen_acq_dpi_code_ram_write(int addr, long long data) {
  code_ram[addr & (NEN_CODE_RAM_WORDS - 1)] = (uint64_t)data;
}

void nen_acq_dpi_job_clear(void) { memset(&job, 0, sizeof(job)); }

void nen_acq_dpi_job_field(int field, long long value) {
  uint64_t v = (uint64_t)value;
  switch (field) {
    case FIELD_TAG: job.tag = (unsigned)v & 0xffu; break;
    case FIELD_BAND: job.band = (unsigned)v & 1u; break;
    case FIELD_CAPTURE: job.capture = (unsigned)v & 3u; break;
    case FIELD_BLOCK: job.block = v & ((1ull << 55) - 1); break;
    case FIELD_MIX_STEP: job.mix_step = (int32_t)(uint32_t)v; break;
    case FIELD_RESAMPLE_STEP: job.resample_step = (uint32_t)v; break;
    case FIELD_REQUANT_SHIFT: job.requant_shift = (unsigned)v & 15u; break;
    case FIELD_LOG2_POINTS: job.log2_points = (unsigned)v & 15u; break;
    case FIELD_HALF: job.half = (unsigned)v & 1u; break;
    case FIELD_COHERENT: job.coherent = (unsigned)v & 63u; break;
    case FIELD_NONCOHERENT: job.noncoherent = (unsigned)v & 63u; break;
    case FIELD_SOURCE: job.code.source = (unsigned)v & 1u; break;
    case FIELD_G1_FEEDBACK: job.code.g1_feedback = (uint16_t)(v & 0x3fff); break;
    case FIELD_G1_OUTPUT: job.code.g1_output = (uint16_t)(v & 0x3fff); break;
    case FIELD_G1_INIT: job.code.g1_init = (uint16_t)(v & 0x3fff); break;
    case FIELD_G1_RESTART: job.code.g1_restart = (uint16_t)v; break;
    case FIELD_G2_FEEDBACK: job.code.g2_feedback = (uint16_t)(v & 0x3fff); break;
    case FIELD_G2_OUTPUT: job.code.g2_output = (uint16_t)(v & 0x3fff); break;
    case FIELD_G2_INIT: job.code.g2_init = (uint16_t)(v & 0x3fff); break;
    case FIELD_G2_RESTART: job.code.g2_restart = (uint16_t)v; break;
    case FIELD_LENGTH: job.code.length = (uint16_t)v; break;
    case FIELD_MEMORY_BASE: job.code.memory_base = (uint16_t)(v & 0xfff); break;
    case FIELD_START_CHIP: job.start_chip = (unsigned)v & 0xffffu; break;
    case FIELD_CODE_STEP: job.code_step = (uint32_t)v; break;
    case FIELD_DOPPLER_START: job.doppler_start = (uint32_t)v; break;
    case FIELD_DOPPLER_STEP: job.doppler_step = (uint32_t)v; break;
    case FIELD_BINS: job.bins = (unsigned)v & 127u; break;
    case FIELD_THRESHOLD: job.threshold = (unsigned)v & 0xffffu; break;
    default: break;
  }
}

/* the configuration of the unit under test, the largest one until set */
static unsigned limit_points = NEN_ACQ_MAX_POINTS, limit_snapshot = NEN_ACQ_SNAPSHOT_POINTS;

void nen_acq_dpi_limits(int max_points, int snapshot_points) {
  limit_points = (unsigned)max_points;
  limit_snapshot = (unsigned)snapshot_points;
}

int nen_acq_dpi_job_legal(void) { return nen_acq_job_legal(&job, limit_points, limit_snapshot); }

int nen_acq_dpi_job_points(void) { return (int)nen_acq_job_points(&job); }

/* Core reset: no snapshot is left. */
void nen_acq_dpi_reset(void) { memset(&last, 0, sizeof(last)); }

/* Ring samples from block start_block on, as the capture reads them; -1 if the store runs out. */
static long capture_from_store(uint64_t start_block, nen_acq_outcome_t *o) {
  long have = 0, cap = 512;
  uint8_t *samples = (uint8_t *)malloc((size_t)cap);
  long used = -1;
  for (uint64_t block = start_block;; block++) {
    store_block_t *b = store_find((int)job.band, block, 0);
    if (!b) break;
    if (have + 512 > cap) {
      cap *= 2;
      samples = (uint8_t *)realloc(samples, (size_t)cap);
    }
    memcpy(samples + have, b->sample, 512);
    have += 512;
    used = nen_acq_capture(&job, samples, have, snapshot);
    if (used >= 0) break;
  }
  free(samples);
  if (used < 0) return -1;
  for (uint64_t block = start_block; block <= start_block + (uint64_t)(used - 1) / 512; block++) {
    store_block_t *b = store_find((int)job.band, block, 0);
    if (block == start_block) o->band_gen = b->band_gen;
    o->gap |= b->gap;
    o->overflow |= b->overflow;
    o->overrun |= b->overrun;
    o->blanked |= b->blanked;
  }
  return used;
}

/* Expected records of the current job. status is the outcome the testbench expects from the timing it made;
   start_block is the block captured (or named). Returns the record count, or -1 if the store lacks samples. */
int nen_acq_dpi_expect(int status, long long start_block) {
  memset(&outcome, 0, sizeof(outcome));
  memset(&result, 0, sizeof(result));
  outcome.status = (unsigned)status;
  outcome.band = job.band;
  outcome.index = (uint64_t)start_block * 512;
  capture_used = 0;

  if (job.capture == NEN_ACQ_REUSE) {
    if (last.valid && last.points >= nen_acq_job_points(&job)) {
      outcome = last.outcome;
      outcome.status = NEN_ACQ_DONE;
      outcome.captured = 0;
      outcome.points = 0;
    } else {
      outcome.status = NEN_ACQ_NO_SNAPSHOT;
      outcome.index = 0;
    }
  } else if (outcome.status == NEN_ACQ_DONE) {
    capture_used = capture_from_store((uint64_t)start_block, &outcome);
    if (capture_used < 0) return -1;
    outcome.captured = 1;
    outcome.points = nen_acq_job_points(&job);
    last.valid = 1;
    last.points = outcome.points;
    last.outcome = outcome;
  } else if (outcome.status == NEN_ACQ_LATE) {
    store_block_t *b = store_find((int)job.band, (uint64_t)start_block, 0);
    outcome.overrun = 1;
    outcome.band_gen = b ? b->band_gen : 0;
  }

  if (outcome.status == NEN_ACQ_DONE) nen_acq_search(&job, snapshot, code_ram, &result, result_table);
  record_count = nen_acq_records(&job, &outcome, outcome.status == NEN_ACQ_DONE ? &result : NULL, records);
  return record_count;
}

/* A band reset that ended a running capture leaves no snapshot. */
void nen_acq_dpi_drop_snapshot(void) { last.valid = 0; }

long long nen_acq_dpi_capture_used(void) { return capture_used; }

long long nen_acq_dpi_record_word(int record, int beat, int half) {
  if (record < 0 || record >= record_count) return 0;
  return (long long)records[record].word[beat & 3][half & 1];
}

enum {
  RESULT_DETECTED, RESULT_BEST, RESULT_BEST_BIN, RESULT_BEST_PHASE, RESULT_SECOND_VALID, RESULT_NOISE,
  RESULT_FFT_WRAPS, RESULT_COHERENT_WRAPS, RESULT_POWER_WRAPS, RESULT_STATUS, RESULT_SECOND, RESULT_SECOND_BIN,
  RESULT_SECOND_PHASE
};

long long nen_acq_dpi_result(int field) {
  switch (field) {
    case RESULT_DETECTED: return result.detected;
    case RESULT_BEST: return (long long)result.best;
    case RESULT_BEST_BIN: return result.best_bin;
    case RESULT_BEST_PHASE: return result.best_phase;
    case RESULT_SECOND_VALID: return result.second_valid;
    case RESULT_NOISE: return (long long)result.noise;
    case RESULT_FFT_WRAPS: return result.fft_wraps;
    case RESULT_COHERENT_WRAPS: return result.coherent_wraps;
    case RESULT_POWER_WRAPS: return result.power_wraps;
    case RESULT_STATUS: return outcome.status;
    case RESULT_SECOND: return (long long)result.second;
    case RESULT_SECOND_BIN: return result.second_bin;
    case RESULT_SECOND_PHASE: return result.second_phase;
    default: return 0;
  }
}

/* A_b[n] of the last searched job, 0 outside its bins and valid lags */
long long nen_acq_dpi_table(int bin, int lag) {
  unsigned n_points = 1u << job.log2_points;
  unsigned lags = job.half ? n_points / 2 : n_points;
  if (outcome.status != NEN_ACQ_DONE || bin < 0 || (unsigned)bin >= job.bins || lag < 0 || (unsigned)lag >= lags)
    return 0;
  return (long long)result_table[(size_t)bin * n_points + (unsigned)lag];
}

static int8_t replica_cache[NEN_ACQ_MAX_POINTS];

/* replica value of the current job at point p; p = 0 recomputes it */
int nen_acq_dpi_replica_value(int p) {
  if (p == 0) nen_acq_replica(&job, code_ram, replica_cache);
  return replica_cache[p & (NEN_ACQ_MAX_POINTS - 1)];
}

/* Chip table of a memory code in the code RAM, written to a temporary file for the IF generator. */
const char *nen_acq_dpi_chips_file(int base, int length) {
  static char path[512];
  const char *dir = getenv("TMPDIR");
  snprintf(path, sizeof path, "%s/nen_acq_chips_XXXXXX", dir && *dir ? dir : "/tmp");
  int fd = mkstemp(path);
  if (fd < 0) return "";
  FILE *f = fdopen(fd, "w");
  for (int c = 0; c < length; c++) {
    uint64_t word = code_ram[(unsigned)(base + c / 64) % NEN_CODE_RAM_WORDS];
    fputc((int)('0' + ((word >> (c % 64)) & 1u)), f);
  }
  fputc('\n', f);
  fclose(f);
  return path;
}

void nen_acq_dpi_remove_file(const char *path) { remove(path); }

/* snapshot points of the last job, for the float search */
int nen_acq_dpi_snapshot_save(const char *path) {
  FILE *f = fopen(path, "wb");
  if (!f) return -1;
  size_t n = nen_acq_job_points(&job);
  size_t written = fwrite(snapshot, 1, n, f);
  fclose(f);
  return written == n ? 0 : -1;
}

#ifdef __cplusplus
}
#endif
