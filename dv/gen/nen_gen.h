#ifndef NEN_GEN_H
#define NEN_GEN_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NEN_GEN_MAX_SIGNALS 16
#define NEN_GEN_MAX_INTERFERERS 8
#define NEN_GEN_CA_LENGTH 1023
#define NEN_GEN_SAMPLE_RATE 48.0e6
#define NEN_GEN_L1_HZ 1575.42e6

enum nen_gen_code_kind { NEN_GEN_CODE_CA = 0, NEN_GEN_CODE_MEMORY = 1 };

typedef struct {
  int kind;
  int prn;                     /* C/A PRN 1 to 32 */
  uint8_t *chips;              /* memory code, one chip (0 or 1) per byte */
  int length;                  /* chips per primary period */
  double chip_rate;            /* chips per second at zero Doppler */
  double carrier_hz;           /* RF carrier, scales the code Doppler; 0 disables it */
  double cn0_dbhz;
  double doppler_hz;
  double doppler_rate;         /* Hz per second */
  double doppler_jerk;         /* Hz per second squared */
  double code_phase;           /* chips since a data-aligned code epoch at sample 0 */
  double carrier_phase;        /* cycles at sample 0 */
  uint8_t *bits;               /* data bits, 1 inverts */
  int bit_count;               /* 0 is no data */
  int periods_per_bit;         /* primary periods per data bit */
  uint8_t *secondary;          /* secondary chips, one per primary period */
  int secondary_length;        /* 0 is none */
  uint16_t subcarrier;         /* 16 slots per chip, bit s set inverts slot s */
  int use_subcarrier;
} nen_gen_signal_t;

typedef struct {
  double freq_hz;              /* offset from the band centre */
  double power_db;             /* interference to total noise power */
  double phase;                /* cycles at sample 0 */
  int pulsed;
  double period_s;
  double width_s;
  double start_s;
} nen_gen_interferer_t;

typedef struct {
  double sample_rate;          /* nominal, 48 MS/s */
  double ppm;                  /* sample clock offset, positive is fast */
  double if_hz;                /* common offset of every signal */
  double noise_sigma;          /* per rail before scaling */
  int agc;                     /* 1 adapts the gain per block */
  double agc_target_rms;       /* per rail, in quantizer steps */
  int agc_block;
  double agc_alpha;            /* fraction of the log error removed per block */
  double gain;                 /* fixed gain, or the starting gain with agc */
  int quant_floor;             /* 1 truncates toward minus infinity instead of rounding */
  uint64_t seed;
  int signal_count;
  nen_gen_signal_t signal[NEN_GEN_MAX_SIGNALS];
  int interferer_count;
  nen_gen_interferer_t interferer[NEN_GEN_MAX_INTERFERERS];
} nen_gen_cfg_t;

typedef struct nen_gen nen_gen_t;

/* configuration */
void nen_gen_cfg_default(nen_gen_cfg_t *cfg);
void nen_gen_signal_default(nen_gen_signal_t *sig);
int nen_gen_parse_args(nen_gen_cfg_t *cfg, int argc, char **argv, char *err, size_t err_len);
int nen_gen_parse_string(nen_gen_cfg_t *cfg, const char *args, char *err, size_t err_len);
void nen_gen_cfg_free(nen_gen_cfg_t *cfg);
int nen_gen_load_chips(const char *path, uint8_t **chips, int *count);

/* generation */
nen_gen_t *nen_gen_new(const nen_gen_cfg_t *cfg);
void nen_gen_free(nen_gen_t *gen);
void nen_gen_run(nen_gen_t *gen, uint8_t *out, size_t count, float *analog);
uint64_t nen_gen_position(const nen_gen_t *gen);
double nen_gen_current_gain(const nen_gen_t *gen);

/* truth at sample k */
double nen_gen_time(const nen_gen_t *gen, uint64_t k);
double nen_gen_code_phase(const nen_gen_t *gen, int s, uint64_t k);
double nen_gen_carrier_phase(const nen_gen_t *gen, int s, uint64_t k);
double nen_gen_carrier_freq(const nen_gen_t *gen, int s, uint64_t k);
double nen_gen_amplitude(const nen_gen_t *gen, int s);

/* codes */
void nen_gen_ca_code(int prn, uint8_t chips[NEN_GEN_CA_LENGTH]);
int nen_gen_ca_octal_head(int prn);

/* sample byte, I in bits 3:0 and Q in bits 7:4 */
static inline int nen_gen_sample_i(uint8_t s) { return (int)((int8_t)(s << 4) >> 4); }
static inline int nen_gen_sample_q(uint8_t s) { return (int)((int8_t)s >> 4); }
static inline uint8_t nen_gen_pack(int i, int q) { return (uint8_t)(((q & 0xf) << 4) | (i & 0xf)); }

/* deterministic random numbers */
typedef struct {
  uint64_t s[4];
  int have_spare;
  double spare;
} nen_rng_t;

void nen_rng_seed(nen_rng_t *rng, uint64_t seed);
uint64_t nen_rng_next(nen_rng_t *rng);
double nen_rng_uniform(nen_rng_t *rng);
double nen_rng_gauss(nen_rng_t *rng);

#ifdef __cplusplus
}
#endif

#endif
