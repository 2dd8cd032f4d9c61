/* Every register of the four C headers at its address on the top's slave, read by the testbench through DPI. */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../../sw/nen_acq_regs.h"
#include "../../../sw/nen_regs.h"
#include "../../../sw/nen_regs_chan.h"
#include "../../../sw/nen_track_regs.h"

typedef struct {
  char name[40];
  uint32_t address;
  uint32_t access;
  uint32_t reset;
  uint32_t mask;
} map_entry_t;

#define MAP_SIZE 1024

static map_entry_t table[MAP_SIZE];
static int entries;

static void add(const char *name, uint32_t address, uint32_t access, uint32_t reset, uint32_t mask) {
  if (entries >= MAP_SIZE) return;
  snprintf(table[entries].name, sizeof table[entries].name, "%s", name);
  table[entries].address = address;
  table[entries].access = access;
  table[entries].reset = reset;
  table[entries].mask = mask;
  entries++;
}

static char label[40];

static const char *indexed(const char *block, const char *name, int a, int b, int c, int args) {
  if (args == 1) snprintf(label, sizeof label, "%s.%s(%d)", block, name, a);
  else if (args == 2) snprintf(label, sizeof label, "%s.%s(%d,%d)", block, name, a, b);
  else snprintf(label, sizeof label, "%s.%s(%d,%d,%d)", block, name, a, b, c);
  return label;
}

/* MAIN BLOCK */
#define MAIN(n) add("MAIN." #n, NEN_REG_##n, NEN_REG_##n##_ACCESS, NEN_REG_##n##_RESET, NEN_REG_##n##_MASK);
#define RING(n)                                                                                     \
  for (int r = 0; r < (int)NEN_RINGS; r++)                                                          \
    add(indexed("MAIN", #n, r, 0, 0, 1), NEN_REG_##n(r), NEN_REG_##n##_ACCESS, NEN_REG_##n##_RESET, \
        NEN_REG_##n##_MASK);

/* CHANNEL BLOCK */
#define CHAN(n)                                                                                       \
  add("CHAN." #n, NEN_CHAN_BASE + NEN_CHAN_REG_##n, NEN_CHAN_REG_##n##_ACCESS, NEN_CHAN_REG_##n##_RESET, \
      NEN_CHAN_REG_##n##_MASK);
#define CHAN_BAND(n)                                                                                     \
  for (int b = 0; b < (int)NEN_CHAN_BANDS; b++)                                                          \
    add(indexed("CHAN", #n, b, 0, 0, 1), NEN_CHAN_BASE + NEN_CHAN_REG_##n(b), NEN_CHAN_REG_##n##_ACCESS, \
        NEN_CHAN_REG_##n##_RESET, NEN_CHAN_REG_##n##_MASK);
#define CHAN_NOTCH(n)                                                                                \
  for (int b = 0; b < (int)NEN_CHAN_BANDS; b++)                                                      \
    for (int j = 0; j < 2; j++)                                                                      \
      add(indexed("CHAN", #n, b, j, 0, 2), NEN_CHAN_BASE + NEN_CHAN_REG_##n(b, j), NEN_CHAN_REG_##n##_ACCESS, \
          NEN_CHAN_REG_##n##_RESET, NEN_CHAN_REG_##n##_MASK);

/* ACQUISITION BLOCK */
#define ACQ(n)                                                                                               \
  add("ACQ." #n, NEN_ACQ_BASE + NEN_ACQ_REG_##n, NEN_ACQ_REG_##n##_ACCESS, NEN_ACQ_REG_##n##_RESET, \
      NEN_ACQ_REG_##n##_MASK);

/* TRACKING BLOCK */
#define TRACK(n)                                                                                     \
  add("TRACK." #n, NEN_TRACK_BASE + NEN_TRACK_REG_##n, NEN_TRACK_REG_##n##_ACCESS, NEN_TRACK_REG_##n##_RESET, \
      NEN_TRACK_REG_##n##_MASK);
#define TRACK_MAP(n)                                                                                          \
  for (unsigned w = 0; w < NEN_TRACK_MAP_WORDS; w++)                                                          \
    add(indexed("TRACK", #n, (int)w, 0, 0, 1), NEN_TRACK_BASE + NEN_TRACK_REG_##n(w), NEN_TRACK_REG_##n##_ACCESS, \
        NEN_TRACK_REG_##n##_RESET, NEN_TRACK_REG_##n##_MASK(w));
#define TRACK_CHANNEL(n)                                                                                      \
  for (int c = 0; c < (int)NEN_TRACK_CHANNELS; c++)                                                           \
    add(indexed("TRACK", #n, c, 0, 0, 1), NEN_TRACK_BASE + NEN_TRACK_REG_##n(c), NEN_TRACK_REG_##n##_ACCESS, \
        NEN_TRACK_REG_##n##_RESET, NEN_TRACK_REG_##n##_MASK);

static void build(void) {
  if (entries != 0) return;
  NEN_REGISTERS(MAIN)
  NEN_RING_REGISTERS(RING)

  NEN_CHAN_REGISTERS(CHAN)
  for (int p = 0; p < 3; p++)
    add(indexed("CHAN", "CH_TAPS", p, 0, 0, 1), NEN_CHAN_BASE + NEN_CHAN_REG_CH_TAPS(p), NEN_CHAN_REG_CH_TAPS_ACCESS,
        NEN_CHAN_REG_CH_TAPS_RESET, NEN_CHAN_REG_CH_TAPS_MASK);
  for (int g = 0; g < 8; g++)
    add(indexed("CHAN", "LOOP_GAIN", g, 0, 0, 1), NEN_CHAN_BASE + NEN_CHAN_REG_LOOP_GAIN(g),
        NEN_CHAN_REG_LOOP_GAIN_ACCESS, NEN_CHAN_REG_LOOP_GAIN_RESET, NEN_CHAN_REG_LOOP_GAIN_MASK);
  NEN_CHAN_BAND_REGISTERS(CHAN_BAND)
  CHAN_NOTCH(FE_NOTCH)
  CHAN_NOTCH(FE_NOTCH_ZERO)
  CHAN_NOTCH(FE_NOTCH_WEIGHT_I)
  CHAN_NOTCH(FE_NOTCH_WEIGHT_Q)
  for (int b = 0; b < (int)NEN_CHAN_BANDS; b++)
    for (int r = 0; r < (int)NEN_FE_AGC_RAILS; r++)
      for (int k = 0; k < (int)NEN_FE_AGC_BINS; k++)
        add(indexed("CHAN", "FE_AGC_BIN", b, r, k, 3), NEN_CHAN_BASE + NEN_CHAN_REG_FE_AGC_BIN(b, r, k),
            NEN_CHAN_REG_FE_AGC_BIN_ACCESS, NEN_CHAN_REG_FE_AGC_BIN_RESET, NEN_CHAN_REG_FE_AGC_BIN_MASK);

  NEN_ACQ_REGISTERS(ACQ)

  NEN_TRACK_REGISTERS(TRACK)
  NEN_TRACK_MAP_REGISTERS(TRACK_MAP)
  NEN_TRACK_CHANNEL_REGISTERS(TRACK_CHANNEL)
}

#ifdef __cplusplus
extern "C" {
#endif

int nen_map_count(void) {
  build();
  return entries < MAP_SIZE ? entries : -1;
}
const char *nen_map_name(int i) { return table[i].name; }
unsigned nen_map_address(int i) { return table[i].address; }
unsigned nen_map_access(int i) { return table[i].access; }
unsigned nen_map_reset(int i) { return table[i].reset; }
unsigned nen_map_mask(int i) { return table[i].mask; }

/* WINDOWS */
unsigned nen_map_window(int w) {
  switch (w) {
    case 0: return 0u;
    case 1: return NEN_CHAN_BASE;
    case 2: return NEN_ACQ_BASE;
    default: return NEN_TRACK_BASE;
  }
}
unsigned nen_map_code_lo(int w) { return NEN_CHAN_BASE + NEN_CHAN_CODE_LO(w); }
unsigned nen_map_code_hi(int w) { return NEN_CHAN_BASE + NEN_CHAN_CODE_HI(w); }

/* FIELDS, built with the header's macros so that a wrong shift fails here */
unsigned nen_map_cmd_ctrl(unsigned channel, unsigned tag) {
  return NEN_CMD_CTRL_CHANNEL(channel) | NEN_CMD_CTRL_TAG(tag);
}
unsigned nen_map_cmd_status(unsigned code, unsigned channel, unsigned tag) {
  return NEN_CMD_STATUS_VALID | (code << 4) | (channel << 8) | (tag << 16);
}
unsigned nen_map_cmd_level(unsigned queued, unsigned reserved, unsigned statuses) {
  unsigned v = queued | (reserved << 8) | (statuses << 16);
  return (NEN_CMD_LEVEL_QUEUED(v) == queued && NEN_CMD_LEVEL_RESERVED(v) == reserved &&
          NEN_CMD_LEVEL_STATUSES(v) == statuses)
             ? v
             : 0xffffffffu;
}
unsigned nen_map_cmd_bad_channel(void) { return NEN_CMD_BAD_CHANNEL; }
unsigned nen_map_int_cmd(void) { return NEN_INT_CMD_STATUS | NEN_INT_CMD_REJECT; }
unsigned nen_map_ch_commit(unsigned channel, unsigned action) { return NEN_CH_COMMIT(channel, action); }
unsigned nen_map_commit_stop(void) { return NEN_COMMIT_STOP; }
unsigned nen_map_chan_int_commit(void) { return NEN_CHAN_INT_COMMIT_DONE; }
unsigned nen_map_acq_job(unsigned tag, unsigned band, unsigned capture, unsigned log2_points, unsigned coherent,
                         unsigned noncoherent) {
  return NEN_ACQ_JOB_TAG(tag) | NEN_ACQ_JOB_BAND(band) | NEN_ACQ_JOB_CAPTURE(capture) |
         NEN_ACQ_JOB_LOG2_POINTS(log2_points) | NEN_ACQ_JOB_COHERENT(coherent) | NEN_ACQ_JOB_NONCOHERENT(noncoherent);
}
unsigned nen_map_acq_search(unsigned bins, unsigned threshold) {
  return NEN_ACQ_SEARCH_BINS(bins) | NEN_ACQ_SEARCH_THRESHOLD(threshold);
}
unsigned nen_map_acq_code_length(unsigned chips) { return NEN_ACQ_CODE_CHIPS(chips); }
unsigned nen_map_acq_status(unsigned queued, unsigned running, unsigned phase, unsigned tag) {
  return queued | (running ? NEN_ACQ_STATUS_RUNNING : 0u) | (phase << 4) | (tag << 8);
}
unsigned nen_map_acq_queue_depth(void) { return NEN_ACQ_QUEUE_DEPTH; }
unsigned nen_map_acq_waiting(void) { return NEN_ACQ_PHASE_WAITING; }
unsigned nen_map_acq_capture_named(void) { return NEN_ACQ_CAPTURE_NAMED; }

#ifdef __cplusplus
}
#endif
