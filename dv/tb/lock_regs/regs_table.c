/* Register table of the tracking header, read by the testbench through DPI. */
#include <stdint.h>
#include <stdio.h>

#include "../../../sw/nen_track_regs.h"
#include "../../common/nen_reg_table.h"

typedef struct {
  char name[32];
  uint32_t offset;
  uint32_t access;
  uint32_t reset;
  uint32_t mask;
} reg_entry_t;

#define MAX_ENTRIES 512

static reg_entry_t table[MAX_ENTRIES];
static int count;

static void add(const char *name, int index, uint32_t offset, uint32_t access, uint32_t reset,
                uint32_t mask) {
  reg_entry_t *e = &table[count++];
  if (index < 0)
    snprintf(e->name, sizeof e->name, "%s", name);
  else
    snprintf(e->name, sizeof e->name, "%s(%d)", name, index);
  e->offset = offset;
  e->access = access;
  e->reset = reset;
  e->mask = mask;
}

#define SINGLE(n) \
  add(#n, -1, NEN_TRACK_REG_##n, NEN_TRACK_REG_##n##_ACCESS, NEN_TRACK_REG_##n##_RESET, \
      NEN_TRACK_REG_##n##_MASK);
#define MAP(n)                                                                            \
  for (unsigned w = 0; w < NEN_TRACK_MAP_WORDS; w++)                                      \
    add(#n, (int)w, NEN_TRACK_REG_##n(w), NEN_TRACK_REG_##n##_ACCESS, NEN_TRACK_REG_##n##_RESET, \
        NEN_TRACK_REG_##n##_MASK(w));
#define CHANNEL(n)                                                                        \
  for (unsigned c = 0; c < NEN_TRACK_CHANNELS; c++)                                       \
    add(#n, (int)c, NEN_TRACK_REG_##n(c), NEN_TRACK_REG_##n##_ACCESS, NEN_TRACK_REG_##n##_RESET, \
        NEN_TRACK_REG_##n##_MASK);

#ifdef __cplusplus
extern "C" {
#endif

int track_reg_count(void) {
  if (count == 0) {
    NEN_TRACK_REGISTERS(SINGLE)
    NEN_TRACK_MAP_REGISTERS(MAP)
    NEN_TRACK_CHANNEL_REGISTERS(CHANNEL)
  }
  return count;
}
NEN_REG_TABLE_ACCESSORS(track_reg, table)
unsigned track_base(void) { return NEN_TRACK_BASE; }
unsigned track_limit(int which) {
  switch (which) {
    case 0: return NEN_TRACK_RECORD_BITS_MIN;
    case 1: return NEN_TRACK_RECORD_BITS_MAX;
    case 2: return NEN_TRACK_BIT_PERIOD_MAX;
    default: return NEN_TRACK_WINDOW_MAX;
  }
}
unsigned track_int_bit(int which) {
  switch (which) {
    case 0: return NEN_TRACK_INT_EPOCH_DROP;
    case 1: return NEN_TRACK_INT_LOSS;
    case 2: return NEN_TRACK_INT_SYNC;
    default: return NEN_TRACK_INT_SLIP;
  }
}

#ifdef __cplusplus
}
#endif
