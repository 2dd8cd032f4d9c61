/* Register table of the C header, read by the testbench through DPI. */
#include "../../../sw/nen_regs.h"
#include "../../common/nen_reg_table.h"

#define ENTRY(n) {#n, NEN_REG_##n, NEN_REG_##n##_ACCESS, NEN_REG_##n##_RESET, NEN_REG_##n##_MASK},
#define RING_ENTRY_FOR(n, r) \
  {#n "(" #r ")", NEN_REG_##n(r), NEN_REG_##n##_ACCESS, NEN_REG_##n##_RESET, NEN_REG_##n##_MASK},
#define RING_ENTRY(n) RING_ENTRY_FOR(n, 0) RING_ENTRY_FOR(n, 1) RING_ENTRY_FOR(n, 2) RING_ENTRY_FOR(n, 3)

#ifdef __cplusplus
extern "C" {
#endif

static const nen_reg_entry_t table[] = {NEN_REGISTERS(ENTRY) NEN_RING_REGISTERS(RING_ENTRY)};

int nen_reg_count(void) { return (int)(sizeof table / sizeof table[0]); }
NEN_REG_TABLE_ACCESSORS(nen_reg, table)
unsigned nen_int_bit(int which, int ring) {
  switch (which) {
    case 0: return NEN_INT_PPS;
    case 1: return NEN_INT_EVENT;
    case 2: return NEN_INT_EVENT_DROP;
    case 3: return NEN_INT_RING_WRITTEN(ring);
    case 4: return NEN_INT_RING_DROP(ring);
    case 5: return NEN_INT_RING_HALT(ring);
    case 6: return NEN_INT_CMD_STATUS;
    default: return NEN_INT_CMD_REJECT;
  }
}

#ifdef __cplusplus
}
#endif
