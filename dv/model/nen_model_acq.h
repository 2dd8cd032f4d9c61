#ifndef NEN_MODEL_ACQ_H
#define NEN_MODEL_ACQ_H

#include <stdint.h>

#include "nen_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NEN_ACQ_MIN_LOG2 10
#define NEN_ACQ_MAX_LOG2 13
#define NEN_ACQ_MAX_POINTS 8192
#define NEN_ACQ_TWIDDLES 8192
#define NEN_ACQ_FFT_WIDTH 24  /* signed rail inside both transforms */

typedef struct {
  int32_t re, im;
} nen_acq_cpx_t;

/* ========================================================================== */
/* ROTATION                                                                    */
/* ========================================================================== */

/* table entry index = phase[31:24], 256 * cos and 256 * sin rounded */
int nen_acq_rot_cos(int index);
int nen_acq_rot_sin(int index);

/* 4-bit sample (xi, xq) times e^{-j 2 pi phase / 2^32}, result in quarter units */
void nen_acq_rotate(int xi, int xq, uint32_t phase, int *wi, int *wq);

/* ========================================================================== */
/* TRANSFORMS                                                                  */
/* ========================================================================== */

/* twiddle t = 0..8191: 16384 * cos and 16384 * sin of 2 pi t / 8192, rounded */
int32_t nen_acq_twiddle_cos(int t);
int32_t nen_acq_twiddle_sin(int t);

/* p with its low log2_points bits reversed */
unsigned nen_acq_bitrev(unsigned p, int log2_points);

/* Forward DIF_N: x[n] in natural order, X[k] written in natural order (index k, not stream position).
   log2_points 0..13. Returns the number of rail values that left the signed 24-bit range (each is wrapped to 24
   bits), or -1 for a bad size. x and X may not overlap. */
int nen_acq_dif(int log2_points, const nen_acq_cpx_t *x, nen_acq_cpx_t *X);

/* Inverse IDIT_N: Z[k] in natural order (index k), y[n] written in natural order. Same return as nen_acq_dif. */
int nen_acq_idit(int log2_points, const nen_acq_cpx_t *Z, nen_acq_cpx_t *y);

/* The same transforms in stream order, as a pipeline sees them. Forward: in[p] = x[p], out[p] = X[bitrev(p)].
   Inverse: in[p] = Z[bitrev(p)], out[p] = y[p]. */
int nen_acq_fft_stream(int inverse, int log2_points, const nen_acq_cpx_t *in, nen_acq_cpx_t *out);


/* ========================================================================== */
/* JOBS                                                                        */
/* ========================================================================== */

#define NEN_ACQ_SNAPSHOT_POINTS 32768
#define NEN_ACQ_MAX_BINS 64
#define NEN_ACQ_BINS_PER_RECORD 6
#define NEN_ACQ_MAX_RECORDS (NEN_ACQ_MAX_BINS / NEN_ACQ_BINS_PER_RECORD + 2)

enum nen_acq_capture_kind { NEN_ACQ_NAMED = 0, NEN_ACQ_NEXT = 1, NEN_ACQ_REUSE = 2 };
enum nen_acq_status { NEN_ACQ_DONE = 0, NEN_ACQ_LATE = 1, NEN_ACQ_BAND_RESET = 2, NEN_ACQ_NO_SNAPSHOT = 3 };

typedef struct {
  unsigned tag;
  unsigned band;
  unsigned capture;
  uint64_t block;          /* 55 bits */
  int32_t mix_step;        /* 2^-32 cycle per ring sample */
  uint32_t resample_step;  /* 2^-32 point per ring sample */
  unsigned requant_shift;
  unsigned log2_points;
  unsigned half;
  unsigned coherent;
  unsigned noncoherent;
  nen_code_cfg_t code;     /* secondary code and subcarrier fields unused */
  unsigned start_chip;
  uint32_t code_step;      /* 2^-32 chip per point */
  uint32_t doppler_start;  /* 2^-32 cycle per point */
  uint32_t doppler_step;
  unsigned bins;
  unsigned threshold;      /* 2^-8 */
} nen_acq_job_t;

/* 1 if the job may be pushed, 0 if the push gets SLVERR. max_points and snapshot_points are the configuration's
   fft_max_points and snapshot_samples. */
int nen_acq_job_legal(const nen_acq_job_t *job, unsigned max_points, unsigned snapshot_points);

/* Ncoh * Nnc * N */
unsigned nen_acq_job_points(const nen_acq_job_t *job);

/* Capture: ring samples {q[3:0], i[3:0]} from the first sample of the start block on, available count of them.
   Writes the job's points to points[] ({q[3:0], i[3:0]}). Returns the ring samples consumed, or -1 if count ran
   out first. */
long nen_acq_capture(const nen_acq_job_t *job, const uint8_t *samples, long count, uint8_t *points);

/* replica c[p] = +1, -1 or 0 (half mode), p = 0..N-1; code_ram may be NULL for an LFSR code */
int nen_acq_replica(const nen_acq_job_t *job, const uint64_t *code_ram, int8_t *replica);

/* Cs[k] in natural order k; returns the forward transform's rail wraps */
int nen_acq_code_spectrum(const nen_acq_job_t *job, const uint64_t *code_ram, nen_acq_cpx_t *spectrum);

typedef struct {
  uint64_t peak[NEN_ACQ_MAX_BINS];   /* 38 bits */
  unsigned phase[NEN_ACQ_MAX_BINS];
  uint64_t noise;
  uint64_t best, second;
  unsigned best_phase, best_bin, second_phase, second_bin;
  unsigned second_valid;
  unsigned detected;
  long fft_wraps;        /* rail values outside 24 bits in either transform */
  long coherent_wraps;   /* coherent sums outside 20 bits */
  long power_wraps;      /* non-coherent sums outside 38 bits */
  uint64_t bin_second[NEN_ACQ_MAX_BINS];        /* in-bin second of each bin */
  unsigned bin_second_phase[NEN_ACQ_MAX_BINS];
  unsigned bin_second_valid[NEN_ACQ_MAX_BINS];
} nen_acq_result_t;

/* Search of points[0..T-1]. table, if not NULL, receives A_b[n] at table[b * N + n] for the valid lags. */
int nen_acq_search(const nen_acq_job_t *job, const uint8_t *points, const uint64_t *code_ram,
                   nen_acq_result_t *result, uint64_t *table);

/* Peaks, in-bin second peaks, noise and decision from the A_b tables alone. The result's second peak is the best
   bin's own second: the top-ranked lag more than two lags from the best phase. */
void nen_acq_decide(const nen_acq_job_t *job, const uint64_t *table, nen_acq_result_t *result);

/* ========================================================================== */
/* RECORDS                                                                     */
/* ========================================================================== */

typedef struct {
  uint64_t word[4][2];  /* [beat][0 = bits 63:0, 1 = bits 127:64] */
} nen_acq_record_t;

/* what the header and the result record carry besides the search */
typedef struct {
  unsigned status;
  uint64_t index;
  unsigned gap, overflow, overrun, blanked;
  unsigned band;
  unsigned band_gen;
  unsigned captured;        /* a new snapshot was taken */
  unsigned points;          /* points captured */
  uint32_t search_cycles;   /* the model leaves 0, the testbench masks it */
} nen_acq_outcome_t;

/* Bin records then the result record; returns the count. result may be NULL for a job without a search. */
int nen_acq_records(const nen_acq_job_t *job, const nen_acq_outcome_t *outcome, const nen_acq_result_t *result,
                    nen_acq_record_t *records);

#ifdef __cplusplus
}
#endif

#endif
