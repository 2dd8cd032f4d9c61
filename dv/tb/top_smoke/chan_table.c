#include <stdint.h>

#include "../../../sw/nen_regs_chan.h"

typedef struct {
  const char *name;
  uint32_t offset;
  uint32_t access;
  uint32_t reset;
  uint32_t mask;
} reg_entry_t;

#define ENTRY(n) {#n, NEN_CHAN_REG_##n, NEN_CHAN_REG_##n##_ACCESS, NEN_CHAN_REG_##n##_RESET, NEN_CHAN_REG_##n##_MASK},
#define INDEXED(n, name, ...) \
  {name, NEN_CHAN_REG_##n(__VA_ARGS__), NEN_CHAN_REG_##n##_ACCESS, NEN_CHAN_REG_##n##_RESET, NEN_CHAN_REG_##n##_MASK},
#define BAND0(n) INDEXED(n, #n "(0)", 0)
#define BAND1(n) INDEXED(n, #n "(1)", 1)
#define BAND_PAIRS(b) \
  INDEXED(FE_NOTCH, "FE_NOTCH(" #b ", 0)", b, 0) INDEXED(FE_NOTCH, "FE_NOTCH(" #b ", 1)", b, 1) \
  INDEXED(FE_NOTCH_ZERO, "FE_NOTCH_ZERO(" #b ", 0)", b, 0) INDEXED(FE_NOTCH_ZERO, "FE_NOTCH_ZERO(" #b ", 1)", b, 1)
#define AGC_RAIL(b, r) \
  INDEXED(FE_AGC_BIN, "FE_AGC_BIN", b, r, 0) INDEXED(FE_AGC_BIN, "FE_AGC_BIN", b, r, 1) \
  INDEXED(FE_AGC_BIN, "FE_AGC_BIN", b, r, 2) INDEXED(FE_AGC_BIN, "FE_AGC_BIN", b, r, 3) \
  INDEXED(FE_AGC_BIN, "FE_AGC_BIN", b, r, 4) INDEXED(FE_AGC_BIN, "FE_AGC_BIN", b, r, 5) \
  INDEXED(FE_AGC_BIN, "FE_AGC_BIN", b, r, 6) INDEXED(FE_AGC_BIN, "FE_AGC_BIN", b, r, 7)

#ifdef __cplusplus
extern "C" {
#endif

static const reg_entry_t table[] = {
    NEN_CHAN_REGISTERS(ENTRY)
    INDEXED(CH_TAPS, "CH_TAPS(0)", 0) INDEXED(CH_TAPS, "CH_TAPS(1)", 1) INDEXED(CH_TAPS, "CH_TAPS(2)", 2)
    INDEXED(LOOP_GAIN, "LOOP_GAIN(0)", 0) INDEXED(LOOP_GAIN, "LOOP_GAIN(1)", 1)
    INDEXED(LOOP_GAIN, "LOOP_GAIN(2)", 2) INDEXED(LOOP_GAIN, "LOOP_GAIN(3)", 3)
    INDEXED(LOOP_GAIN, "LOOP_GAIN(4)", 4) INDEXED(LOOP_GAIN, "LOOP_GAIN(5)", 5)
    INDEXED(LOOP_GAIN, "LOOP_GAIN(6)", 6) INDEXED(LOOP_GAIN, "LOOP_GAIN(7)", 7)
    NEN_CHAN_BAND_REGISTERS(BAND0) NEN_CHAN_BAND_REGISTERS(BAND1)
    BAND_PAIRS(0) BAND_PAIRS(1)
    AGC_RAIL(0, 0) AGC_RAIL(0, 1) AGC_RAIL(1, 0) AGC_RAIL(1, 1)};

int nen_chan_reg_count(void) { return (int)(sizeof table / sizeof table[0]); }
const char *nen_chan_reg_name(int i) { return table[i].name; }
unsigned nen_chan_reg_offset(int i) { return table[i].offset; }
unsigned nen_chan_reg_access(int i) { return table[i].access; }
unsigned nen_chan_reg_reset(int i) { return table[i].reset; }
unsigned nen_chan_reg_mask(int i) { return table[i].mask; }

#ifdef __cplusplus
}
#endif
