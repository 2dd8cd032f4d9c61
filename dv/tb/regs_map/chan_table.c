/* Register table of the channel block header, read by the testbench through DPI. */
#include "../../../sw/nen_regs_chan.h"
#include "../../common/nen_reg_table.h"

#define ENTRY(n) {#n, NEN_CHAN_REG_##n, NEN_CHAN_REG_##n##_ACCESS, NEN_CHAN_REG_##n##_RESET, NEN_CHAN_REG_##n##_MASK},
#define INDEXED(n, name, ...) \
  {name, NEN_CHAN_REG_##n(__VA_ARGS__), NEN_CHAN_REG_##n##_ACCESS, NEN_CHAN_REG_##n##_RESET, NEN_CHAN_REG_##n##_MASK},
#define BAND0(n) INDEXED(n, #n "(0)", 0)
#define BAND1(n) INDEXED(n, #n "(1)", 1)
#define NOTCH(n, b, j) INDEXED(n, #n "(" #b "," #j ")", b, j)
#define BAND_NOTCHES(b) \
  NOTCH(FE_NOTCH, b, 0) NOTCH(FE_NOTCH, b, 1) NOTCH(FE_NOTCH_ZERO, b, 0) NOTCH(FE_NOTCH_ZERO, b, 1) \
  NOTCH(FE_NOTCH_WEIGHT_I, b, 0) NOTCH(FE_NOTCH_WEIGHT_I, b, 1) NOTCH(FE_NOTCH_WEIGHT_Q, b, 0) \
  NOTCH(FE_NOTCH_WEIGHT_Q, b, 1)
#define BIN(b, r, k) INDEXED(FE_AGC_BIN, "FE_AGC_BIN(" #b "," #r "," #k ")", b, r, k)
#define RAIL(b, r) BIN(b, r, 0) BIN(b, r, 1) BIN(b, r, 2) BIN(b, r, 3) BIN(b, r, 4) BIN(b, r, 5) BIN(b, r, 6) BIN(b, r, 7)

#ifdef __cplusplus
extern "C" {
#endif

static const nen_reg_entry_t table[] = {
    NEN_CHAN_REGISTERS(ENTRY)
    INDEXED(CH_TAPS, "CH_TAPS(0)", 0) INDEXED(CH_TAPS, "CH_TAPS(1)", 1) INDEXED(CH_TAPS, "CH_TAPS(2)", 2)
    INDEXED(LOOP_GAIN, "LOOP_GAIN(0)", 0) INDEXED(LOOP_GAIN, "LOOP_GAIN(1)", 1)
    INDEXED(LOOP_GAIN, "LOOP_GAIN(2)", 2) INDEXED(LOOP_GAIN, "LOOP_GAIN(3)", 3)
    INDEXED(LOOP_GAIN, "LOOP_GAIN(4)", 4) INDEXED(LOOP_GAIN, "LOOP_GAIN(5)", 5)
    INDEXED(LOOP_GAIN, "LOOP_GAIN(6)", 6) INDEXED(LOOP_GAIN, "LOOP_GAIN(7)", 7)
    NEN_CHAN_BAND_REGISTERS(BAND0) NEN_CHAN_BAND_REGISTERS(BAND1)
    BAND_NOTCHES(0) BAND_NOTCHES(1)
    RAIL(0, 0) RAIL(0, 1) RAIL(1, 0) RAIL(1, 1)};

int nen_chan_reg_count(void) { return (int)(sizeof table / sizeof table[0]); }
NEN_REG_TABLE_ACCESSORS(nen_chan_reg, table)
unsigned nen_chan_band_base(int b) { return NEN_CHAN_BAND(b); }
unsigned nen_chan_code_lo(int w) { return NEN_CHAN_CODE_LO(w); }
unsigned nen_chan_code_hi(int w) { return NEN_CHAN_CODE_HI(w); }
unsigned nen_chan_int_bit(int which, int band) {
  switch (which) {
    case 0: return NEN_CHAN_INT_TIME_LOST(band);
    case 1: return NEN_CHAN_INT_OVERRUN(band);
    case 2: return NEN_CHAN_INT_STALE;
    default: return NEN_CHAN_INT_COMMIT_DONE;
  }
}

#ifdef __cplusplus
}
#endif
